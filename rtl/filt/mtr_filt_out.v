// Record output of the filter: coefficient quantization, packing and cmem writes.

module mtr_filt_out #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    out_start,
    out_busy,
    out_half,
    out_flen,
    out_tenant,
    out_jid,
    out_group,
    out_lastg,
    out_layers,
    out_base,
    out_floor,
    out_coef_exp,
    out_vexp,
    out_gain,
    out_free,
    out_rd_en,
    out_rd_addr,
    out_rd_data,
    flt_cm_wr_valid,
    flt_cm_wr_ready,
    flt_cm_wr_tenant,
    flt_cm_wr_addr,
    flt_cm_wr_data,
    cm_flt_fault,
    cm_flt_fault_tenant,
    flt_sch_est_done,
    flt_sch_est_tenant,
    flt_sch_est_jid,
    flt_sch_est_nfloor,
    flt_sch_est_fault
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;
  localparam QUADS = ANT / 4;
  localparam PROD_W = ENT_W + SMP_W + 1;
  localparam F_W = PROD_W + 4;
  localparam FWORD_W = 4 * 2 * F_W;
  localparam FBUF_DEPTH = 2 * LAY * QUADS;
  localparam FBUF_AW = $clog2(FBUF_DEPTH);
  localparam HALF_AW = FBUF_AW - 1;
  localparam READS = LAY * QUADS;
  localparam FLEN_W = 6;
  localparam EXP_W = 8;
  localparam CHUNK_W = 4 * COEF_CPX_W;  // 96 bits per read
  localparam FILL_SLOTS = CMEM_W / 32;  // packing position in 32-bit units
  localparam FILL_W = $clog2(FILL_SLOTS);
  localparam ACC_W = CMEM_W + 64;
  localparam CWORD_W = $clog2(REC_WORDS + 1);
  localparam WQ_DEPTH = 4;
  localparam WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam WQ_W = CMEM_W + CMEM_AW + TEN_W + 4 + 4;  // plus jid and word flags
  localparam [F_W+12:0] ONE_Q = 1;
  localparam [F_W+12:0] MAX_Q = 2047;
  localparam [F_W+12:0] MIN_Q = {{(F_W + 2) {1'b1}}, 11'd0};
  localparam integer READ_LAST_I = READS - 1;
  localparam [HALF_AW:0] READ_LAST = READ_LAST_I[HALF_AW:0];
  localparam [FILL_W:0] CHUNK_SLOTS = 3;
  localparam integer FILL_END_I = FILL_SLOTS;
  localparam [FILL_W:0] FILL_END = FILL_END_I[FILL_W:0];
  localparam integer LAST_CWORD_I = REC_CWORDS;
  localparam [CWORD_W-1:0] LAST_CWORD = LAST_CWORD_I[CWORD_W-1:0];
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_HEAD = 2'd1;
  localparam [1:0] ST_READ = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  input wire clk;
  input wire rst_n;

  // GROUP
  input wire out_start;
  output wire out_busy;
  input wire out_half;
  input wire [FLEN_W-1:0] out_flen;
  input wire [TEN_W-1:0] out_tenant;
  input wire [3:0] out_jid;
  input wire [GROUP_W-1:0] out_group;
  input wire out_lastg;
  input wire [LAY_W-1:0] out_layers;
  input wire [CMEM_AW-1:0] out_base;
  input wire out_floor;
  input wire [EXP_W-1:0] out_coef_exp;
  input wire [EXP_W-1:0] out_vexp;
  input wire [LAY*32-1:0] out_gain;
  output reg out_free;

  // PRODUCT BUFFER READ
  output wire out_rd_en;
  output wire [FBUF_AW-1:0] out_rd_addr;
  input wire [FWORD_W-1:0] out_rd_data;

  // CMEM WRITE
  output wire flt_cm_wr_valid;
  input wire flt_cm_wr_ready;
  output wire [TEN_W-1:0] flt_cm_wr_tenant;
  output wire [CMEM_AW-1:0] flt_cm_wr_addr;
  output wire [CMEM_W-1:0] flt_cm_wr_data;
  input wire cm_flt_fault;
  input wire [TEN_W-1:0] cm_flt_fault_tenant;

  // EST JOB DONE
  output reg flt_sch_est_done;
  output reg [TEN_W-1:0] flt_sch_est_tenant;
  output reg [3:0] flt_sch_est_jid;
  output reg [7:0] flt_sch_est_nfloor;
  output reg flt_sch_est_fault;

  integer n;

  // GROUP REGISTERS
  reg [1:0] state;
  reg half;
  reg [TEN_W-1:0] tenant;
  reg [3:0] jid;
  reg first_group;
  reg lastg;
  reg [CMEM_AW-1:0] rec_base;
  reg signed [6:0] coef_shift;  // z, -46 to 12
  reg [CMEM_W-1:0] header;
  reg [HALF_AW:0] read_count;
  reg [CWORD_W-1:0] word_count;

  // SHIFT AND Z
  wire signed [EXP_W+1:0] coef_exp = {{2{out_coef_exp[EXP_W-1]}}, out_coef_exp};
  wire signed [EXP_W+1:0] shift_raw = 10'sd11 - $signed({4'd0, out_flen}) - coef_exp;
  wire signed [EXP_W+1:0] shift_clamp = (shift_raw < 0) ? 10'sd0 :
      (shift_raw > 10'sd63) ? 10'sd63 : shift_raw;
  wire signed [EXP_W+1:0] z_raw = shift_clamp + coef_exp;
  // verilator lint_off UNUSEDSIGNAL
  // z is clamped to [-46, 12], so seven bits hold it. The record offset wraps
  // with the address, like the sum it feeds.
  wire signed [EXP_W+1:0] z_clamp = (z_raw < -10'sd46) ? -10'sd46 :
      (z_raw > 10'sd12) ? 10'sd12 : z_raw;
  wire signed [6:0] z_short = z_clamp[6:0];
  wire [31:0] group_offset_full = {{(32 - GROUP_W) {1'b0}}, out_group} * REC_WORDS;
  wire [CMEM_AW-1:0] group_offset = group_offset_full[CMEM_AW-1:0];
  // verilator lint_on UNUSEDSIGNAL

  // HEADER WORD
  reg [CMEM_W-1:0] header_next;
  always @(*) begin
    header_next = {CMEM_W{1'b0}};
    header_next[HD_KIND_LSB+:2] = KIND_MMSE;
    header_next[HD_SHIFT_LSB+:6] = shift_clamp[5:0];
    header_next[HD_LAY_LSB+:LAY_W] = out_layers;
    header_next[HD_FLOOR_BIT] = out_floor;
    header_next[HD_VEXP_LSB+:8] = out_vexp;
    header_next[HD_LAYER_LSB+:LAY*HD_LAYER_W] = out_gain;
  end

  // WRITE QUEUE
  wire wq_in_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Room is checked before a read is issued, and the bound checker asserts it.
  wire wq_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [WQ_W-1:0] wq_in_data;
  wire wq_out_valid;
  wire [WQ_W-1:0] wq_out_data;
  wire [WQ_CNT_W-1:0] wq_count;
  wire wq_room = (wq_count <= 1);

  // CHUNK PIPE
  reg read_valid;
  reg chunk_valid;
  reg [CHUNK_W-1:0] chunk;
  reg [ACC_W-1:0] acc;
  reg [FILL_W:0] fill;

  assign out_busy = (state != ST_IDLE);
  assign out_rd_en = (state == ST_READ) && wq_room;
  assign out_rd_addr = {half, read_count[HALF_AW-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      half <= 1'b0;
      tenant <= {TEN_W{1'b0}};
      jid <= 4'd0;
      first_group <= 1'b0;
      lastg <= 1'b0;
      rec_base <= {CMEM_AW{1'b0}};
      coef_shift <= 7'sd0;
      read_count <= {(HALF_AW + 1) {1'b0}};
      out_free <= 1'b0;
      read_valid <= 1'b0;
    end else begin
      out_free <= 1'b0;
      read_valid <= out_rd_en;
      case (state)
        ST_IDLE: begin
          if (out_start) begin
            state <= ST_HEAD;
            half <= out_half;
            tenant <= out_tenant;
            jid <= out_jid;
            first_group <= (out_group == {GROUP_W{1'b0}});
            lastg <= out_lastg;
            rec_base <= out_base + group_offset;
            coef_shift <= z_short;
            read_count <= {(HALF_AW + 1) {1'b0}};
          end
        end
        ST_HEAD: begin
          if (wq_room) begin
            state <= ST_READ;
          end
        end
        ST_READ: begin
          if (wq_room) begin
            read_count <= read_count + 1'b1;
            if (read_count == READ_LAST) begin
              state <= ST_DRAIN;
              out_free <= 1'b1;
            end
          end
        end
        default: begin
          if (!read_valid && !chunk_valid) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state == ST_IDLE && out_start) begin
      header <= header_next;
    end
  end

  // QUANTIZATION
  function [COEF_W-1:0] quantize;
    input [F_W-1:0] value;
    input signed [6:0] z;
    reg signed [F_W+12:0] wide;
    reg signed [6:0] right;
    begin
      if (z >= 0) begin
        wide = $signed({{13{value[F_W-1]}}, value}) <<< z;
      end else begin
        right = -z;
        wide = ($signed({{13{value[F_W-1]}}, value}) + $signed(ONE_Q << (right - 7'sd1))) >>>
            right;
      end
      if (wide > $signed(MAX_Q)) begin
        quantize = 12'h7ff;
      end else if (wide < $signed(MIN_Q)) begin
        quantize = 12'h800;
      end else begin
        quantize = wide[COEF_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else begin
      chunk_valid <= read_valid;
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 4; n = n + 1) begin
      chunk[n*COEF_CPX_W+:COEF_W] <= quantize(out_rd_data[n*2*F_W+:F_W], coef_shift);
      chunk[n*COEF_CPX_W+COEF_W+:COEF_W] <= quantize(out_rd_data[n*2*F_W+F_W+:F_W], coef_shift);
    end
  end

  // PACKING
  wire [ACC_W-1:0] acc_next = acc | ({{(ACC_W - CHUNK_W) {1'b0}}, chunk} << (fill * 32));
  wire word_full = (fill + CHUNK_SLOTS) >= FILL_END;
  wire head_push = (state == ST_HEAD) && wq_room;
  wire word_push = chunk_valid && word_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= {ACC_W{1'b0}};
      fill <= {(FILL_W + 1) {1'b0}};
      word_count <= {CWORD_W{1'b0}};
    end else begin
      if (head_push) begin
        acc <= {ACC_W{1'b0}};
        fill <= {(FILL_W + 1) {1'b0}};
        word_count <= {{(CWORD_W - 1) {1'b0}}, 1'b1};
      end else if (chunk_valid) begin
        if (word_full) begin
          acc <= acc_next >> CMEM_W;
          fill <= fill + CHUNK_SLOTS - FILL_END;
          word_count <= word_count + 1'b1;
        end else begin
          acc  <= acc_next;
          fill <= fill + CHUNK_SLOTS;
        end
      end
    end
  end

  // Entry flags: {last word of job, last word of group, header, header of group 0}.
  wire last_word = (word_count == LAST_CWORD);
  wire [3:0] push_flags = head_push ? {1'b0, 1'b0, 1'b1, first_group} :
      {lastg && last_word, last_word, 1'b0, 1'b0};
  wire [CMEM_AW-1:0] word_addr = rec_base + {{(CMEM_AW - CWORD_W) {1'b0}}, head_push ? {CWORD_W{1'b0}} : word_count};
  assign wq_in_valid = head_push || word_push;
  assign wq_in_data = {
    push_flags,
    jid,
    tenant,
    word_addr,
    head_push ? header : acc_next[CMEM_W-1:0]
  };

  mtr_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(wq_in_valid),
      .in_ready(wq_in_ready),
      .in_data(wq_in_data),
      .out_valid(wq_out_valid),
      .out_ready(flt_cm_wr_ready),
      .out_data(wq_out_data),
      .count(wq_count)
  );

  assign flt_cm_wr_valid = wq_out_valid;
  assign flt_cm_wr_data = wq_out_data[CMEM_W-1:0];
  assign flt_cm_wr_addr = wq_out_data[CMEM_W+:CMEM_AW];
  assign flt_cm_wr_tenant = wq_out_data[CMEM_W+CMEM_AW+:TEN_W];

  // JOB COMPLETION
  // A write fault shows two cycles after the write is taken, so the word's flags
  // are delayed to meet it.
  wire accept = wq_out_valid && flt_cm_wr_ready;
  reg [1:0] acc_valid;
  reg [3:0] acc_flags[0:1];  // flags_now drops the last-word-of-group bit
  reg [3:0] acc_jid[0:1];
  reg [TEN_W-1:0] acc_tenant[0:1];
  reg acc_floor[0:1];
  reg [7:0] nfloor[0:TEN-1];
  reg [TEN-1:0] fault;
  wire last_of_job = acc_flags[1][3];
  wire [1:0] flags_now = acc_flags[1][1:0];
  wire [TEN_W-1:0] ten_now = acc_tenant[1];
  wire fault_now = cm_flt_fault && (cm_flt_fault_tenant == ten_now);
  wire [7:0] nfloor_now = flags_now[0] ? {7'd0, acc_floor[1]} :
      nfloor[ten_now] + {7'd0, (flags_now[1] && acc_floor[1] && (nfloor[ten_now] != 8'hff))};
  wire fault_total = flags_now[0] ? fault_now : (fault[ten_now] || fault_now);

  // The floor bit sits in the header word of the entry.
  always @(posedge clk) begin
    acc_flags[0] <= wq_out_data[WQ_W-1-:4];
    acc_jid[0] <= wq_out_data[WQ_W-5-:4];
    acc_tenant[0] <= wq_out_data[CMEM_W+CMEM_AW+:TEN_W];
    acc_floor[0] <= wq_out_data[HD_FLOOR_BIT];
    acc_flags[1] <= acc_flags[0];
    acc_jid[1] <= acc_jid[0];
    acc_tenant[1] <= acc_tenant[0];
    acc_floor[1] <= acc_floor[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 2'd0;
      fault <= {TEN{1'b0}};
      for (n = 0; n < TEN; n = n + 1) begin
        nfloor[n] <= 8'd0;
      end
      flt_sch_est_done <= 1'b0;
      flt_sch_est_tenant <= {TEN_W{1'b0}};
      flt_sch_est_jid <= 4'd0;
      flt_sch_est_nfloor <= 8'd0;
      flt_sch_est_fault <= 1'b0;
    end else begin
      acc_valid <= {acc_valid[0], accept};
      flt_sch_est_done <= 1'b0;
      if (acc_valid[1]) begin
        nfloor[ten_now] <= nfloor_now;
        fault[ten_now]  <= fault_total;
        if (last_of_job) begin
          flt_sch_est_done <= 1'b1;
          flt_sch_est_tenant <= ten_now;
          flt_sch_est_jid <= acc_jid[1];
          flt_sch_est_nfloor <= nfloor_now;
          flt_sch_est_fault <= fault_total;
        end
      end
    end
  end

endmodule
