// Matrix store, pivot reciprocal and the pivot row times the reciprocal.

module mtr_ldl_scale #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    scale_load,
    scale_gram,
    scale_rho,
    scale_wb_valid,
    scale_wb_row,
    scale_wb_en,
    scale_wb_data,
    scale_mat,
    scale_k,
    scale_rcp_in_valid,
    scale_rcp_in_x,
    scale_rcp_valid,
    scale_rcp_k,
    scale_rcp_mant,
    scale_rcp_exp,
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
  localparam DIFF_W = ENT_W + 8;
  localparam WPROD_W = 2 * ENT_W + 1;  // A times mantissa
  localparam [ENT_W-1:0] ENT_MAX = 24'h7fffff;
  localparam [ENT_W-1:0] ENT_MIN = 24'h800000;
  localparam [31:0] LAST_K32 = LAY - 1;
  localparam [LAY_IDX_W-1:0] LAST_K = LAST_K32[LAY_IDX_W-1:0];
  localparam RECIP_LAT = 6;  // mtr_recip in_valid to out_valid

  input wire clk;
  input wire rst_n;

  // GROUP LOAD AND WRITE-BACK
  input wire scale_load;
  input wire [GR_TRI_W-1:0] scale_gram;
  input wire [ENT_W-1:0] scale_rho;
  input wire scale_wb_valid;
  input wire [LAY_IDX_W-1:0] scale_wb_row;
  input wire [LAY-1:0] scale_wb_en;
  input wire [LAY*CPX_E-1:0] scale_wb_data;  // entry col, CPX_E bits each

  // MATRIX STORE
  output wire [LAY*LAY*CPX_E-1:0] scale_mat;  // entry row*LAY+col, CPX_E bits each

  // PIVOT TOKEN AND FLOORED PIVOT
  input wire [LAY_IDX_W-1:0] scale_k;
  input wire scale_rcp_in_valid;
  input wire [ENT_W-1:0] scale_rcp_in_x;

  // RECIPROCAL OF EACH PIVOT
  output wire scale_rcp_valid;
  output wire [LAY_IDX_W-1:0] scale_rcp_k;
  output wire [ENT_W-1:0] scale_rcp_mant;
  output wire [DEXP_W-1:0] scale_rcp_exp;

  // PIVOT ROW PRODUCTS
  output wire scale_w_valid;
  output wire [LAY_IDX_W-1:0] scale_w_k;
  output wire [DEXP_W:0] scale_w_shift;
  output wire [LAY*WPROD_W-1:0] scale_w_prod_re;
  output wire [LAY*WPROD_W-1:0] scale_w_prod_im;

  function [ENT_W-1:0] sat_ent;
    input signed [DIFF_W-1:0] value;
    begin
      if (value > $signed({{(DIFF_W - ENT_W) {1'b0}}, ENT_MAX})) begin
        sat_ent = ENT_MAX;
      end else if (value < $signed({{(DIFF_W - ENT_W) {1'b1}}, ENT_MIN})) begin
        sat_ent = ENT_MIN;
      end else begin
        sat_ent = value[ENT_W-1:0];
      end
    end
  endfunction

  // MATRIX STORE
  // Upper triangle with diagonal holds A, strictly lower holds B = L^-1.
  reg [CPX_E-1:0] mat[0:LAY*LAY-1];

  always @(posedge clk) begin : matrix_write
    integer row;
    integer col;
    integer tri_index;
    reg [ENT_W:0] diag_sum;
    if (scale_load) begin
      tri_index = 0;
      for (row = 0; row < LAY; row = row + 1) begin
        for (col = 0; col < LAY; col = col + 1) begin
          if (col >= row) begin
            mat[row*LAY+col] <= scale_gram[tri_index*CPX_E+:CPX_E];
            tri_index = tri_index + 1;
          end else begin
            mat[row*LAY+col] <= {CPX_E{1'b0}};
          end
        end
      end
      for (row = 0; row < LAY; row = row + 1) begin
        diag_sum = {1'b0, scale_gram[(row*LAY-(row*(row-1))/2)*CPX_E+:ENT_W]} + {1'b0, scale_rho};
        mat[row*LAY+row] <= {{ENT_W{1'b0}}, sat_ent({{(DIFF_W - ENT_W - 1) {1'b0}}, diag_sum})};
      end
    end else if (scale_wb_valid) begin
      for (col = 0; col < LAY; col = col + 1) begin
        if (scale_wb_en[col]) begin
          mat[scale_wb_row*LAY+col] <= scale_wb_data[col*CPX_E+:CPX_E];
        end
      end
    end
  end

  genvar entry_g;
  generate
    for (entry_g = 0; entry_g < LAY * LAY; entry_g = entry_g + 1) begin : g_entry
      assign scale_mat[entry_g*CPX_E+:CPX_E] = mat[entry_g];
    end
  endgenerate

  // RECIPROCAL
  wire              rcp_out_v;
  wire [ ENT_W-1:0] rcp_mant;
  wire [DEXP_W-1:0] rcp_exp;

  mtr_recip #(
      .IN_W(ENT_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(scale_rcp_in_valid),
      .in_x(scale_rcp_in_x),
      .out_valid(rcp_out_v),
      .out_mant(rcp_mant),
      .out_exp(rcp_exp)
  );

  assign scale_rcp_valid = rcp_out_v;
  assign scale_rcp_mant  = rcp_mant;
  assign scale_rcp_exp   = rcp_exp;

  // PIVOT INDEX PIPE
  reg [LAY_IDX_W-1:0] rcp_k_pipe[0:RECIP_LAT];
  wire [LAY_IDX_W-1:0] rk = rcp_k_pipe[RECIP_LAT];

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
