// Completion queue of one tenant, entries reserved at admission and retired in order.

module mtr_sched_cq (
    input wire clk,
    input wire rst_n,
    input wire ten_rst,

    // RESERVATION
    input  wire       alloc,
    input  wire [7:0] alloc_tag,
    input  wire [1:0] alloc_type,
    output wire [3:0] alloc_jid,
    output wire [4:0] alloc_count, // reserved and not yet popped

    // POSTS
    input wire       post_a_valid,
    input wire [3:0] post_a_jid,
    input wire [3:0] post_a_status,
    input wire       post_b_valid,
    input wire [3:0] post_b_jid,
    input wire [3:0] post_b_status,
    input wire [7:0] post_b_info,
    input wire       post_c_valid,
    input wire [3:0] post_c_jid,
    input wire [3:0] post_c_status,
    input wire       post_d_valid,
    input wire [3:0] post_d_jid,
    input wire [3:0] post_d_status,

    // SOFTWARE SIDE
    input  wire        pop,
    output wire [31:0] head,
    output wire [ 4:0] count,

    // EVENTS AND COUNTERS
    output wire       ev_req,
    output wire [3:0] ev_code,
    output wire [7:0] ev_tag,
    output wire [5:0] ev_info,
    input  wire       ev_gnt,
    output reg        cnt_done,
    output reg        cnt_abort,

    output wire [4:0] pending  // reserved and not yet retired
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 16;

  reg [7:0] entry_tag[0:DEPTH-1];
  reg [1:0] entry_type[0:DEPTH-1];
  reg [3:0] entry_status[0:DEPTH-1];
  reg [7:0] entry_info[0:DEPTH-1];
  reg [DEPTH-1:0] entry_done;

  reg [4:0] ptr_alloc;
  reg [4:0] ptr_retire;
  reg [4:0] ptr_head;

  wire [3:0] retire_index = ptr_retire[3:0];
  wire [3:0] head_index = ptr_head[3:0];
  wire can_retire = (ptr_retire != ptr_alloc) && entry_done[retire_index];
  wire retire_ok = (entry_status[retire_index] == ST_OK);
  wire retire = can_retire && (retire_ok || ev_gnt);
  wire head_valid = (ptr_head != ptr_retire);

  integer i;
  reg [3:0] offset[0:DEPTH-1];

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      offset[i] = i[3:0] - ptr_retire[3:0];
    end
  end

  assign alloc_jid = ptr_alloc[3:0];
  assign alloc_count = ptr_alloc - ptr_head;
  assign pending = ptr_alloc - ptr_retire;
  assign count = ptr_retire - ptr_head;

  assign ev_req = can_retire && !retire_ok;
  assign ev_code = entry_status[retire_index];
  assign ev_tag = entry_tag[retire_index];
  assign ev_info = {entry_type[retire_index], retire_index};

  assign head = head_valid ? {1'b1, 7'd0, entry_info[head_index], 2'd0, entry_type[head_index],
                              entry_status[head_index], entry_tag[head_index]} : 32'd0;

  // POINTERS AND COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_alloc  <= 5'd0;
      ptr_retire <= 5'd0;
      ptr_head   <= 5'd0;
      cnt_done   <= 1'b0;
      cnt_abort  <= 1'b0;
    end else begin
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
        entry_tag[i]    <= 8'd0;
        entry_type[i]   <= 2'd0;
        entry_status[i] <= 4'd0;
        entry_info[i]   <= 8'd0;
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (alloc && (ptr_alloc[3:0] == i[3:0])) begin
          entry_tag[i]  <= alloc_tag;
          entry_type[i] <= alloc_type;
          entry_info[i] <= 8'd0;
          entry_done[i] <= 1'b0;
        end else if (ten_rst) begin
          // Every reserved entry still open ends with RESET, in place, so the order holds.
          if (({1'b0, offset[i]} < pending) && !entry_done[i]) begin
            entry_status[i] <= ST_RESET;
            entry_done[i]   <= 1'b1;
          end
        end else if (!entry_done[i]) begin
          if (post_a_valid && (post_a_jid == i[3:0])) begin
            entry_status[i] <= post_a_status;
            entry_done[i]   <= 1'b1;
          end else if (post_b_valid && (post_b_jid == i[3:0])) begin
            entry_status[i] <= post_b_status;
            entry_info[i]   <= post_b_info;
            entry_done[i]   <= 1'b1;
          end else if (post_c_valid && (post_c_jid == i[3:0])) begin
            entry_status[i] <= post_c_status;
            entry_done[i]   <= 1'b1;
          end else if (post_d_valid && (post_d_jid == i[3:0])) begin
            entry_status[i] <= post_d_status;
            entry_done[i]   <= 1'b1;
          end
        end
      end
    end
  end

endmodule
