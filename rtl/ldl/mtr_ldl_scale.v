// Pivot index beside the reciprocal, and the pivot row times the reciprocal.

module mtr_ldl_scale #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    scale_k,
    scale_rcp_valid,
    scale_rcp_mant,
    scale_rcp_exp,
    scale_mat,
    scale_rcp_k,
    scale_w_valid,
    scale_w_k,
    scale_w_shift,
    scale_w_prod_re,
    scale_w_prod_im
);

  // Each module reads only some of the shared sizes and codes.
  // verilator lint_off UNUSEDPARAM
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENT_W = GR_ENT_W;
  localparam CPX_E = GR_ENT_C;
  localparam DEXP_W = LDL_DEXP_W;
  localparam WPROD_W = 2 * ENT_W + 1;  // A times mantissa
  localparam [31:0] LAST_K32 = LAY - 1;
  localparam [LAY_IDX_W-1:0] LAST_K = LAST_K32[LAY_IDX_W-1:0];
  localparam RECIP_LAT = 6;  // mtr_recip in_valid to out_valid

  input wire clk;
  input wire rst_n;

  // PIVOT TOKEN
  input wire [LAY_IDX_W-1:0] scale_k;

  // RECIPROCAL FROM MTR_LDL_PIVOT
  // The mantissa and the matrix come straight from flip-flops and go through
  // a multiplier here, so a layout run of this block needs a short input
  // budget on them instead of the half period.
  input wire scale_rcp_valid;
  input wire [ENT_W-1:0] scale_rcp_mant;
  input wire [DEXP_W-1:0] scale_rcp_exp;

  // MATRIX STORE
  input wire [LAY*LAY*CPX_E-1:0] scale_mat;  // entry row*LAY+col, CPX_E bits each

  // PIVOT INDEX OF THE RECIPROCAL
  output wire [LAY_IDX_W-1:0] scale_rcp_k;

  // PIVOT ROW PRODUCTS
  output wire scale_w_valid;
  output wire [LAY_IDX_W-1:0] scale_w_k;
  output wire [DEXP_W:0] scale_w_shift;
  output wire [LAY*WPROD_W-1:0] scale_w_prod_re;
  output wire [LAY*WPROD_W-1:0] scale_w_prod_im;

  // MATRIX ENTRIES
  wire [CPX_E-1:0] mat[0:LAY*LAY-1];

  genvar entry_g;
  generate
    for (entry_g = 0; entry_g < LAY * LAY; entry_g = entry_g + 1) begin : g_entry
      assign mat[entry_g] = scale_mat[entry_g*CPX_E+:CPX_E];
    end
  endgenerate

  // PIVOT INDEX PIPE
  reg  [LAY_IDX_W-1:0] rcp_k_pipe                  [0:RECIP_LAT];
  wire [LAY_IDX_W-1:0] rk = rcp_k_pipe[RECIP_LAT];
  wire                 rcp_out_v = scale_rcp_valid;
  wire [    ENT_W-1:0] rcp_mant = scale_rcp_mant;
  wire [   DEXP_W-1:0] rcp_exp = scale_rcp_exp;

  always @(posedge clk) begin : index_pipe
    integer stage;
    rcp_k_pipe[0] <= scale_k;
    for (stage = 1; stage <= RECIP_LAT; stage = stage + 1) begin
      rcp_k_pipe[stage] <= rcp_k_pipe[stage-1];
    end
  end

  assign scale_rcp_k = rk;

  // PIVOT ROW TIMES RECIPROCAL
  reg                        w_v_s1;
  reg        [LAY_IDX_W-1:0] w_k_s1;
  reg        [     DEXP_W:0] w_shift_s1;
  reg signed [  WPROD_W-1:0] w_prod_re_s1                          [0:LAY-1];
  reg signed [  WPROD_W-1:0] w_prod_im_s1                          [0:LAY-1];
  wire                       w_start = rcp_out_v && (rk != LAST_K);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_v_s1 <= 1'b0;
    end else begin
      w_v_s1 <= w_start;
    end
  end

  always @(posedge clk) begin : w_products
    integer lane;
    w_k_s1     <= rk;
    w_shift_s1 <= {1'b0, rcp_exp} + 6'd4;
    for (lane = 0; lane < LAY; lane = lane + 1) begin
      w_prod_re_s1[lane] <= $signed(mat[rk*LAY+lane][ENT_W-1:0]) * $signed({1'b0, rcp_mant});
      w_prod_im_s1[lane] <= $signed(mat[rk*LAY+lane][CPX_E-1:ENT_W]) * $signed({1'b0, rcp_mant});
    end
  end

  assign scale_w_valid = w_v_s1;
  assign scale_w_k     = w_k_s1;
  assign scale_w_shift = w_shift_s1;

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LAY; lane_g = lane_g + 1) begin : g_lane
      assign scale_w_prod_re[lane_g*WPROD_W+:WPROD_W] = w_prod_re_s1[lane_g];
      assign scale_w_prod_im[lane_g*WPROD_W+:WPROD_W] = w_prod_im_s1[lane_g];
    end
  endgenerate

endmodule
