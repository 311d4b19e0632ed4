// Filter product F = U H^H on four antennas per cycle.

module mtr_filt_prod #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    prod_start,
    prod_hslot,
    prod_half,
    prod_busy,
    prod_u_row,
    prod_u_rowdata,
    prod_u_read,
    prod_u_free,
    prod_done,
    prod_flen,
    prod_zf,
    prod_norm_shift,
    prod_norm,
    flt_gr_hb_re,
    flt_gr_hb_raddr,
    gr_flt_hb_rdata,
    flt_gr_hb_free,
    flt_gr_hb_free_slot,
    prod_wr_en,
    prod_wr_addr,
    prod_wr_data
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;
  localparam ENT_C = 2 * ENT_W;
  localparam QUADS = ANT / 4;
  localparam QUAD_W = $clog2(QUADS + 1);
  localparam STEPS = (LAY > 6) ? LAY : 6;  // a quad load needs six cycles
  localparam STEP_W = $clog2(STEPS);
  localparam PROD_W = ENT_W + SMP_W + 1;
  localparam F_W = PROD_W + 4;  // 45 bits at full size
  localparam FWORD_W = 4 * 2 * F_W;
  localparam FBUF_DEPTH = 2 * LAY * QUADS;
  localparam FBUF_AW = $clog2(FBUF_DEPTH);
  localparam HALF_AW = FBUF_AW - 1;
  localparam FLEN_W = 6;
  localparam IDX_W = LAY_IDX_W;
  localparam integer STEP_LAST_I = STEPS - 1;
  localparam [STEP_W-1:0] STEP_LAST = STEP_LAST_I[STEP_W-1:0];
  localparam integer QUAD_MUL_I = QUADS;
  localparam [IDX_W+QUAD_W-1:0] QUAD_MUL = QUAD_MUL_I[IDX_W+QUAD_W-1:0];
  localparam integer QUAD_END_I = QUADS;
  localparam [QUAD_W-1:0] QUAD_END = QUAD_END_I[QUAD_W-1:0];
  localparam integer LAY_END_I = LAY;
  localparam [STEP_W:0] LAY_END = LAY_END_I[STEP_W:0];
  localparam [STEP_W:0] LOAD_END = 4;
  localparam NSH_W = 6;  // norm shift sN
  localparam FN_W = 22;  // part of F after the norm shift
  localparam FN_WIDE_W = 66;  // room for any sN
  localparam FN_SQ_W = 2 * FN_W - 1;  // at most 2^42
  localparam FN_SUM_W = FN_SQ_W + 3;
  localparam NF_W = 54;
  localparam [FN_WIDE_W-1:0] FN_ONE = 1;

  input wire clk;
  input wire rst_n;

  // CONTROL
  input wire prod_start;
  input wire [1:0] prod_hslot;
  input wire prod_half;
  output reg prod_busy;
  output wire [IDX_W-1:0] prod_u_row;
  input wire [LAY*ENT_C-1:0] prod_u_rowdata;
  output wire prod_u_read;  // row prod_u_row is taken in this cycle
  output reg prod_u_free;
  output reg prod_done;
  output wire [FLEN_W-1:0] prod_flen;

  // ZF NORM
  input wire prod_zf;
  input wire [NSH_W-1:0] prod_norm_shift;
  output reg [NF_W-1:0] prod_norm;

  // H BUFFER
  output reg flt_gr_hb_re;
  output reg [HBUF_AW-1:0] flt_gr_hb_raddr;
  input wire [LVEC_W-1:0] gr_flt_hb_rdata;
  output reg flt_gr_hb_free;
  output reg [1:0] flt_gr_hb_free_slot;

  // PRODUCT BUFFER WRITE
  output wire prod_wr_en;
  output wire [FBUF_AW-1:0] prod_wr_addr;
  output wire [FWORD_W-1:0] prod_wr_data;

  integer n;
  genvar gl;
  genvar gj;

  // SEQUENCE
  reg [QUAD_W-1:0] quad;
  reg [STEP_W-1:0] step;
  reg [1:0] hslot;
  reg half;
  reg run;
  reg [LVEC_W-1:0] h_quad[0:7];  // two quads of four rows
  reg load_valid;
  reg [2:0] load_entry;
  reg [2:0] load_entry_d;
  reg [F_W-1:0] flen_or;
  reg norm_on;
  reg [NSH_W-1:0] norm_shift;

  wire last_step = (step == STEP_LAST);
  wire last_quad = (quad == QUAD_END);
  wire compute = run && (quad != {QUAD_W{1'b0}}) && ({1'b0, step} < LAY_END);
  wire load = run && (quad != QUAD_END) && ({1'b0, step} < LOAD_END);
  wire [QUAD_W-1:0] quad_prev = quad - 1'b1;

  // verilator lint_off UNUSEDSIGNAL
  // A row index inside the slot never reaches the top bits.
  wire [QUAD_W+STEP_W+1:0] row_in_slot = {{STEP_W{1'b0}}, quad, 2'b00} + {{(QUAD_W + 2) {1'b0}}, step};
  // verilator lint_on UNUSEDSIGNAL

  assign prod_u_row = step[IDX_W-1:0];
  assign prod_u_read = compute;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
      prod_busy <= 1'b0;
      quad <= {QUAD_W{1'b0}};
      step <= {STEP_W{1'b0}};
      hslot <= 2'd0;
      half <= 1'b0;
      prod_u_free <= 1'b0;
      flt_gr_hb_free <= 1'b0;
      flt_gr_hb_free_slot <= 2'd0;
      flt_gr_hb_re <= 1'b0;
      flt_gr_hb_raddr <= {HBUF_AW{1'b0}};
      load_valid <= 1'b0;
      load_entry <= 3'd0;
      load_entry_d <= 3'd0;
      norm_on <= 1'b0;
      norm_shift <= {NSH_W{1'b0}};
    end else begin
      prod_u_free <= 1'b0;
      flt_gr_hb_free <= 1'b0;
      flt_gr_hb_re <= load;
      load_valid <= flt_gr_hb_re;
      load_entry_d <= load_entry;
      if (load) begin
        flt_gr_hb_raddr <= {hslot, row_in_slot[ANT_IDX_W-1:0]};
        load_entry <= {quad[0], step[1:0]};
      end
      if (prod_start && !prod_busy) begin
        run <= 1'b1;
        prod_busy <= 1'b1;
        quad <= {QUAD_W{1'b0}};
        step <= {STEP_W{1'b0}};
        hslot <= prod_hslot;
        half <= prod_half;
        norm_on <= prod_zf;
        norm_shift <= prod_norm_shift;
      end else if (run) begin
        if (last_step) begin
          step <= {STEP_W{1'b0}};
          if (last_quad) begin
            run <= 1'b0;
            prod_u_free <= 1'b1;
            flt_gr_hb_free <= 1'b1;
            flt_gr_hb_free_slot <= hslot;
          end else begin
            quad <= quad + 1'b1;
          end
        end else begin
          step <= step + 1'b1;
        end
      end
      if (prod_done) begin
        prod_busy <= 1'b0;
      end
    end
  end

  // H ROWS
  always @(posedge clk) begin
    if (load_valid) begin
      h_quad[load_entry_d] <= gr_flt_hb_rdata;
    end
  end

  // OPERANDS
  reg issue_valid;
  reg [IDX_W-1:0] issue_k;
  reg [QUAD_W-1:0] issue_quad;
  reg [ENT_W-1:0] op_u_re[0:LAY-1];
  reg [ENT_W-1:0] op_u_im[0:LAY-1];
  reg [SMP_W-1:0] op_h_re[0:4*LAY-1];
  reg [SMP_W-1:0] op_h_im[0:4*LAY-1];

  always @(posedge clk) begin
    for (n = 0; n < LAY; n = n + 1) begin
      op_u_re[n] <= prod_u_rowdata[n*ENT_C+:ENT_W];
      op_u_im[n] <= prod_u_rowdata[n*ENT_C+ENT_W+:ENT_W];
    end
    for (n = 0; n < 4 * LAY; n = n + 1) begin
      op_h_re[n] <= h_quad[quad_prev[0]*4+n/LAY][(n%LAY)*CPX_W+:SMP_W];
      op_h_im[n] <= h_quad[quad_prev[0]*4+n/LAY][(n%LAY)*CPX_W+SMP_W+:SMP_W];
    end
    issue_k <= step[IDX_W-1:0];
    issue_quad <= quad_prev;
  end

  // MULTIPLIERS, lane l is antenna 4 q + l
  wire [PROD_W-1:0] prod_re[0:4*LAY-1];
  wire [PROD_W-1:0] prod_im[0:4*LAY-1];

  generate
    for (gl = 0; gl < 4; gl = gl + 1) begin : g_lane
      for (gj = 0; gj < LAY; gj = gj + 1) begin : g_mul
        mtr_cmul #(
            .AW(ENT_W),
            .BW(SMP_W)
        ) u_cmul (
            .clk(clk),
            .en(1'b1),
            .conj_b(1'b1),
            .a_re(op_u_re[gj]),
            .a_im(op_u_im[gj]),
            .b_re(op_h_re[gl*LAY+gj]),
            .b_im(op_h_im[gl*LAY+gj]),
            .p_re(prod_re[gl*LAY+gj]),
            .p_im(prod_im[gl*LAY+gj])
        );
      end
    end
  endgenerate

  // ADDER TREE
  localparam PARTS = (LAY + 3) / 4;
  reg [F_W-1:0] part_re_c[0:4*PARTS-1];
  reg [F_W-1:0] part_im_c[0:4*PARTS-1];
  reg [F_W-1:0] part_re[0:4*PARTS-1];
  reg [F_W-1:0] part_im[0:4*PARTS-1];
  reg [F_W-1:0] lane_re_c[0:3];
  reg [F_W-1:0] lane_im_c[0:3];
  reg [F_W-1:0] lane_re[0:3];
  reg [F_W-1:0] lane_im[0:3];
  reg [3:0] pipe_valid;
  reg [IDX_W-1:0] pipe_k[0:3];
  reg [QUAD_W-1:0] pipe_quad[0:3];
  integer p;

  function [F_W-1:0] sext;
    input [PROD_W-1:0] value;
    begin
      sext = {{(F_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  always @(*) begin
    for (n = 0; n < 4 * PARTS; n = n + 1) begin
      part_re_c[n] = {F_W{1'b0}};
      part_im_c[n] = {F_W{1'b0}};
    end
    for (n = 0; n < 4 * LAY; n = n + 1) begin
      part_re_c[(n/LAY)*PARTS+(n%LAY)/4] = part_re_c[(n/LAY)*PARTS+(n%LAY)/4] + sext(prod_re[n]);
      part_im_c[(n/LAY)*PARTS+(n%LAY)/4] = part_im_c[(n/LAY)*PARTS+(n%LAY)/4] + sext(prod_im[n]);
    end
    for (n = 0; n < 4; n = n + 1) begin
      lane_re_c[n] = {F_W{1'b0}};
      lane_im_c[n] = {F_W{1'b0}};
      for (p = 0; p < PARTS; p = p + 1) begin
        lane_re_c[n] = lane_re_c[n] + part_re[n*PARTS+p];
        lane_im_c[n] = lane_im_c[n] + part_im[n*PARTS+p];
      end
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 4 * PARTS; n = n + 1) begin
      part_re[n] <= part_re_c[n];
      part_im[n] <= part_im_c[n];
    end
    for (n = 0; n < 4; n = n + 1) begin
      lane_re[n] <= lane_re_c[n];
      lane_im[n] <= lane_im_c[n];
    end
    pipe_k[0] <= issue_k;
    pipe_quad[0] <= issue_quad;
    for (n = 1; n < 4; n = n + 1) begin
      pipe_k[n] <= pipe_k[n-1];
      pipe_quad[n] <= pipe_quad[n-1];
    end
  end

  // PRODUCT BUFFER WRITE
  genvar gw;
  generate
    for (gw = 0; gw < 4; gw = gw + 1) begin : g_word
      assign prod_wr_data[gw*2*F_W+:2*F_W] = {lane_im[gw], lane_re[gw]};
    end
  endgenerate

  assign prod_wr_en = pipe_valid[3];
  // verilator lint_off UNUSEDSIGNAL
  // The row index of one half never reaches the top bit.
  wire [IDX_W+QUAD_W-1:0] wr_row = pipe_k[3] * QUAD_MUL + {{IDX_W{1'b0}}, pipe_quad[3]};
  // verilator lint_on UNUSEDSIGNAL
  assign prod_wr_addr = {half, wr_row[HALF_AW-1:0]};

  // LARGEST PART
  function [F_W-1:0] magnitude;
    input [F_W-1:0] value;
    begin
      magnitude = value[F_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  reg [F_W-1:0] mag_or;
  always @(*) begin
    mag_or = {F_W{1'b0}};
    for (n = 0; n < 4; n = n + 1) begin
      mag_or = mag_or | magnitude(lane_re[n]) | magnitude(lane_im[n]);
    end
  end

  function [FLEN_W-1:0] bit_length;
    input [F_W-1:0] value;
    integer b;
    begin
      bit_length = {FLEN_W{1'b0}};
      for (b = 0; b < F_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[FLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  assign prod_flen = bit_length(flen_or);

  // ZF NORM OF F
  // Every part is rounded by sN and saturated to 22 bits before it is squared.
  function [FN_W-1:0] norm_part;
    input [F_W-1:0] value;
    input [NSH_W-1:0] shift;
    reg [FN_WIDE_W-1:0] wide;
    reg signed [FN_WIDE_W-1:0] moved;
    begin
      wide = {{(FN_WIDE_W - F_W) {value[F_W-1]}}, value};
      if (shift != {NSH_W{1'b0}}) begin
        wide = wide + (FN_ONE << (shift - 1'b1));
      end
      moved = $signed(wide) >>> shift;
      if (moved > $signed({{(FN_WIDE_W - FN_W + 1) {1'b0}}, {(FN_W - 1) {1'b1}}})) begin
        norm_part = {1'b0, {(FN_W - 1) {1'b1}}};
      end else if (moved < $signed({{(FN_WIDE_W - FN_W + 1) {1'b1}}, {(FN_W - 1) {1'b0}}})) begin
        norm_part = {1'b1, {(FN_W - 1) {1'b0}}};
      end else begin
        norm_part = moved[FN_W-1:0];
      end
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The square of a 22-bit part is at most 2^42.
  function [FN_SQ_W-1:0] norm_square;
    input [FN_W-1:0] value;
    reg signed [2*FN_W-1:0] full;
    begin
      full = $signed(value) * $signed(value);
      norm_square = full[FN_SQ_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  reg [2:0] norm_valid;
  reg [FN_W-1:0] fn_part[0:7];
  reg [FN_SQ_W-1:0] fn_square[0:7];
  reg [FN_SUM_W-1:0] fn_sum;
  reg [FN_SUM_W-1:0] fn_sum_c;

  always @(*) begin
    fn_sum_c = {FN_SUM_W{1'b0}};
    for (n = 0; n < 8; n = n + 1) begin
      fn_sum_c = fn_sum_c + {3'b000, fn_square[n]};
    end
  end

  always @(posedge clk) begin
    if (pipe_valid[3] && norm_on) begin
      for (n = 0; n < 4; n = n + 1) begin
        fn_part[2*n] <= norm_part(lane_re[n], norm_shift);
        fn_part[2*n+1] <= norm_part(lane_im[n], norm_shift);
      end
    end
    if (norm_valid[0]) begin
      for (n = 0; n < 8; n = n + 1) begin
        fn_square[n] <= norm_square(fn_part[n]);
      end
    end
    if (norm_valid[1]) begin
      fn_sum <= fn_sum_c;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= 3'd0;
      prod_norm  <= {NF_W{1'b0}};
    end else begin
      norm_valid <= {norm_valid[1:0], pipe_valid[3] && norm_on};
      if (prod_start && !prod_busy) begin
        prod_norm <= {NF_W{1'b0}};
      end else if (norm_valid[2]) begin
        prod_norm <= prod_norm + {{(NF_W - FN_SUM_W) {1'b0}}, fn_sum};
      end
    end
  end

  // COMPLETION
  reg done_pending;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      pipe_valid <= 4'd0;
      flen_or <= {F_W{1'b0}};
      done_pending <= 1'b0;
      prod_done <= 1'b0;
    end else begin
      issue_valid <= compute;
      pipe_valid  <= {pipe_valid[2:0], issue_valid};
      prod_done   <= 1'b0;
      if (prod_start && !prod_busy) begin
        flen_or <= {F_W{1'b0}};
      end else if (pipe_valid[3]) begin
        flen_or <= flen_or | mag_or;
      end
      if (run && last_step && last_quad) begin
        done_pending <= 1'b1;
      end else if (done_pending && !issue_valid && (pipe_valid == 4'd0) && (norm_valid == 3'd0)) begin
        done_pending <= 1'b0;
        prod_done <= 1'b1;
      end
    end
  end

endmodule
