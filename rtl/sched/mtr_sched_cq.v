// Completion queue of one tenant, entries reserved at admission and retired in order.

module mtr_sched_cq #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    parameter DEPTH = 16  // entries, a power of two
) (
    clk,
    rst_n,
    ten_rst,
    alloc,
    alloc_tag,
    alloc_type,
    alloc_jid,
    alloc_count,
    post_a_valid,
    post_a_jid,
    post_a_status,
    post_b_valid,
    post_b_jid,
    post_b_status,
    post_b_info,
    post_c_valid,
    post_c_jid,
    post_c_status,
    post_d_valid,
    post_d_jid,
    post_d_status,
    pop,
    head,
    count,
    ev_req,
    ev_code,
    ev_tag,
    ev_info,
    ev_gnt,
    cnt_done,
    cnt_abort,
    pending
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ten_rst;

  // RESERVATION
  input wire alloc;
  input wire [D0_TAG_W-1:0] alloc_tag;
  input wire [1:0] alloc_type;
  output wire [TAG_JID_W-1:0] alloc_jid;
  output wire [CPLQ_CNT_W-1:0] alloc_count;  // reserved and not yet popped

  // POSTS
  input wire post_a_valid;
  input wire [TAG_JID_W-1:0] post_a_jid;
  input wire [ST_CODE_W-1:0] post_a_status;
  input wire post_b_valid;
  input wire [TAG_JID_W-1:0] post_b_jid;
  input wire [ST_CODE_W-1:0] post_b_status;
  input wire [CQ_INFO_W-1:0] post_b_info;
  input wire post_c_valid;
  input wire [TAG_JID_W-1:0] post_c_jid;
  input wire [ST_CODE_W-1:0] post_c_status;
  input wire post_d_valid;
  input wire [TAG_JID_W-1:0] post_d_jid;
  input wire [ST_CODE_W-1:0] post_d_status;

  // SOFTWARE SIDE
  input wire pop;
  output wire [CQ_ENTRY_W-1:0] head;
  output wire [CPLQ_CNT_W-1:0] count;

  // EVENTS AND COUNTERS
  output wire ev_req;
  output wire [ST_CODE_W-1:0] ev_code;
  output wire [D0_TAG_W-1:0] ev_tag;
  output wire [D0_TYPE_W+TAG_JID_W-1:0] ev_info;
  input wire ev_gnt;
  output reg cnt_done;
  output reg cnt_abort;

  output wire [CPLQ_CNT_W-1:0] pending;  // reserved and not yet retired

  localparam PTR_W = TAG_JID_W + 1;  // index and wrap bit
  localparam MASK_INT = DEPTH - 1;
  localparam [TAG_JID_W-1:0] INDEX_MASK = MASK_INT[TAG_JID_W-1:0];
  localparam [3:0] HOLD_CYCLES = 4'd8;  // DL close reports in flight leave mtr_io within 5 cycles

  reg [D0_TAG_W-1:0] entry_tag[0:DEPTH-1];
  reg [1:0] entry_type[0:DEPTH-1];
  reg [ST_CODE_W-1:0] entry_status[0:DEPTH-1];
  reg [CQ_INFO_W-1:0] entry_info[0:DEPTH-1];
  reg [DEPTH-1:0] entry_done;

  reg [PTR_W-1:0] ptr_alloc;
  reg [PTR_W-1:0] ptr_retire;
  reg [PTR_W-1:0] ptr_head;
  reg [3:0] hold_timer;  // DL entries wait for their close reports after a soft reset
  wire hold_end = (hold_timer == 4'd1);

  wire [TAG_JID_W-1:0] retire_index = ptr_retire[TAG_JID_W-1:0] & INDEX_MASK;
  wire [TAG_JID_W-1:0] head_index = ptr_head[TAG_JID_W-1:0] & INDEX_MASK;
  wire can_retire = (ptr_retire != ptr_alloc) && entry_done[retire_index];
  wire retire_ok = (entry_status[retire_index] == ST_OK);
  wire retire = can_retire && (retire_ok || ev_gnt);
  wire head_valid = (ptr_head != ptr_retire);

  integer i;
  reg [TAG_JID_W-1:0] offset[0:DEPTH-1];

  reg [DEPTH-1:0] close_c;  // close posts, which land also in the first reset cycle
  reg [DEPTH-1:0] close_d;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      offset[i]  = (i[TAG_JID_W-1:0] - ptr_retire[TAG_JID_W-1:0]) & INDEX_MASK;
      close_c[i] = post_c_valid && (post_c_jid == i[TAG_JID_W-1:0]);
      close_d[i] = post_d_valid && (post_d_jid == i[TAG_JID_W-1:0]);
    end
  end

  assign alloc_jid = ptr_alloc[TAG_JID_W-1:0] & INDEX_MASK;
  assign alloc_count = ptr_alloc - ptr_head;
  assign pending = ptr_alloc - ptr_retire;
  assign count = ptr_retire - ptr_head;

  assign ev_req = can_retire && !retire_ok;
  assign ev_code = entry_status[retire_index];
  assign ev_tag = entry_tag[retire_index];
  assign ev_info = {entry_type[retire_index], retire_index};

  assign head = head_valid ? {1'b1, {(CQ_VALID_BIT - CQ_INFO_LSB - CQ_INFO_W) {1'b0}}, entry_info[head_index],
 {(CQ_INFO_LSB - CQ_TYPE_LSB - D0_TYPE_W) {1'b0}}, entry_type[head_index],
                              entry_status[head_index], entry_tag[head_index]} : {CQ_ENTRY_W{1'b0}};

  // POINTERS AND COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_alloc  <= {PTR_W{1'b0}};
      ptr_retire <= {PTR_W{1'b0}};
      ptr_head   <= {PTR_W{1'b0}};
      cnt_done   <= 1'b0;
      cnt_abort  <= 1'b0;
      hold_timer <= 4'd0;
    end else begin
      if (ten_rst) begin
        hold_timer <= HOLD_CYCLES;
      end else if (hold_timer != 4'd0) begin
        hold_timer <= hold_timer - 4'd1;
      end
      if (alloc) begin
        ptr_alloc <= ptr_alloc + 1'b1;
      end
      if (retire) begin
        ptr_retire <= ptr_retire + 1'b1;
      end
      if (pop && head_valid) begin
        ptr_head <= ptr_head + 1'b1;
      end
      cnt_done  <= retire && retire_ok;
      cnt_abort <= retire && !retire_ok;
    end
  end

  // ENTRIES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_done <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        entry_tag[i]    <= {D0_TAG_W{1'b0}};
        entry_type[i]   <= 2'd0;
        entry_status[i] <= {ST_CODE_W{1'b0}};
        entry_info[i]   <= {CQ_INFO_W{1'b0}};
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (alloc && (alloc_jid == i[TAG_JID_W-1:0])) begin
          entry_tag[i]  <= alloc_tag;
          entry_type[i] <= alloc_type;
          entry_info[i] <= {CQ_INFO_W{1'b0}};
          entry_done[i] <= 1'b0;
        end else if (ten_rst) begin
          // Every reserved entry still open ends with RESET, in place, so the order holds. A close
          // reported before the reset still posts its own status, and a DL entry waits for the
          // report of a TLAST entry that the reset found in the DL FIFO. The reset selects last,
          // so it stays one mux from these registers.
          if (!entry_done[i]) begin
            if (close_c[i]) begin
              entry_status[i] <= post_c_status;
              entry_done[i]   <= 1'b1;
            end else if (close_d[i]) begin
              entry_status[i] <= post_d_status;
              entry_done[i]   <= 1'b1;
            end else if (({1'b0, offset[i]} < pending) && (entry_type[i] != JOB_DL)) begin
              entry_status[i] <= ST_RESET;
              entry_done[i]   <= 1'b1;
            end
          end
        end else if (!entry_done[i]) begin
          if (close_c[i]) begin
            entry_status[i] <= post_c_status;
            entry_done[i]   <= 1'b1;
          end else if (close_d[i]) begin
            entry_status[i] <= post_d_status;
            entry_done[i]   <= 1'b1;
          end else if (hold_end) begin
            if ({1'b0, offset[i]} < pending) begin
              entry_status[i] <= ST_RESET;
              entry_done[i]   <= 1'b1;
            end
          end else if (post_a_valid && (post_a_jid == i[TAG_JID_W-1:0])) begin
            entry_status[i] <= post_a_status;
            entry_done[i]   <= 1'b1;
          end else if (post_b_valid && (post_b_jid == i[TAG_JID_W-1:0])) begin
            entry_status[i] <= post_b_status;
            entry_info[i]   <= post_b_info;
            entry_done[i]   <= 1'b1;
          end
        end
      end
    end
  end

endmodule
