// Pivot floor, pivot reciprocal and row of L^H for each step of the LDL factorization.

module mtr_ldl_pivot #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    piv_load,
    piv_floor,
    piv_layers,
    piv_valid,
    piv_k,
    piv_diag,
    piv_row_k,
    piv_row,
    piv_last,
    piv_wnext_v,
    piv_wnext_k,
    piv_wnext,
    piv_wnext_take,
    piv_out_row,
    piv_out_d,
    piv_out_delta,
    piv_out_mant,
    piv_out_exp,
    piv_min,
    piv_floored,
    piv_floor_first,
    piv_floor_count
);

  // Each module reads only some of the shared sizes and codes.
  // verilator lint_off UNUSEDPARAM
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENT_W = GR_ENT_W;
  localparam CPX_E = GR_ENT_C;
  localparam DEXP_W = LDL_DEXP_W;

  input wire clk;
  input wire rst_n;

  // GROUP
  input wire piv_load;
  input wire [ENT_W-1:0] piv_floor;  // effective floor, at least one LSB
  input wire [LAY_W-1:0] piv_layers;

  // PIVOT TOKEN AND MATRIX READS
  input wire piv_valid;
  input wire [LAY_IDX_W-1:0] piv_k;
  input wire [CPX_E-1:0] piv_diag;  // A[k][k] in the cycle of the token
  output wire [LAY_IDX_W-1:0] piv_row_k;
  input wire [LAY*CPX_E-1:0] piv_row;  // row piv_row_k of A, one cycle before its reciprocal
  output wire piv_last;

  // ROW OF L^H
  output reg piv_wnext_v;
  output reg [LAY_IDX_W-1:0] piv_wnext_k;
  output wire [LAY*CPX_E-1:0] piv_wnext;
  input wire piv_wnext_take;

  // PER LAYER RESULTS
  input wire [LAY_IDX_W-1:0] piv_out_row;
  output wire [ENT_W-1:0] piv_out_d;
  output wire [ENT_W-1:0] piv_out_delta;
  output wire [ENT_W-1:0] piv_out_mant;
  output wire [DEXP_W-1:0] piv_out_exp;
  output reg [ENT_W-1:0] piv_min;
  output reg piv_floored;
  output reg [LAY_IDX_W-1:0] piv_floor_first;
  output reg [LAY_W-1:0] piv_floor_count;

  localparam WPROD_W = 2 * ENT_W + 1;  // A times mantissa
  localparam [ENT_W-1:0] ONE_A = 24'd4194304;  // 1.0 in Q1.22
  localparam [ENT_W-1:0] ENT_MAX = 24'h7fffff;
  localparam [ENT_W-1:0] ENT_MIN = 24'h800000;
  localparam RECIP_LAT = 6;
  localparam [31:0] LAST_K32 = LAY - 1;
  localparam [LAY_IDX_W-1:0] LAST_K = LAST_K32[LAY_IDX_W-1:0];
  localparam signed [WPROD_W-1:0] WROUND = 1;

  function [ENT_W-1:0] sat_w;
    input signed [WPROD_W-1:0] value;
    begin
      if (value > $signed({{(WPROD_W - ENT_W) {1'b0}}, ENT_MAX})) begin
        sat_w = ENT_MAX;
      end else if (value < $signed({{(WPROD_W - ENT_W) {1'b1}}, ENT_MIN})) begin
        sat_w = ENT_MIN;
      end else begin
        sat_w = value[ENT_W-1:0];
      end
    end
  endfunction

  // PER LAYER RESULTS
  reg [ENT_W-1:0] piv_d[0:LAY-1];
  reg [ENT_W-1:0] piv_delta[0:LAY-1];
  reg [ENT_W-1:0] dinv_mant[0:LAY-1];
  reg [DEXP_W-1:0] dinv_exp[0:LAY-1];

  // PIVOT AND FLOOR
  wire signed [ENT_W-1:0] piv_raw = piv_diag[ENT_W-1:0];
  wire piv_active = ({1'b0, piv_k} < piv_layers);
  wire piv_low = piv_active && (piv_raw < $signed(piv_floor));
  wire [ENT_W-1:0] piv_val = !piv_active ? ONE_A : (piv_low ? piv_floor : piv_raw);
  wire [ENT_W-1:0] piv_add = piv_low ? piv_floor - piv_raw : {ENT_W{1'b0}};

  reg rcp_in_v;
  reg [ENT_W-1:0] rcp_in_x;
  reg [LAY_IDX_W-1:0] rcp_k_pipe[0:RECIP_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcp_in_v <= 1'b0;
    end else begin
      rcp_in_v <= piv_valid;
    end
  end

  always @(posedge clk) begin : pivot_stage
    integer stage;
    if (piv_valid) begin
      piv_d[piv_k]     <= piv_val;
      piv_delta[piv_k] <= piv_add;
    end
    rcp_in_x      <= piv_val;
    rcp_k_pipe[0] <= piv_k;
    for (stage = 1; stage <= RECIP_LAT; stage = stage + 1) begin
      rcp_k_pipe[stage] <= rcp_k_pipe[stage-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_min         <= {ENT_W{1'b1}};
      piv_floored     <= 1'b0;
      piv_floor_first <= {LAY_IDX_W{1'b0}};
      piv_floor_count <= {LAY_W{1'b0}};
    end else if (piv_load) begin
      piv_min         <= {ENT_W{1'b1}};
      piv_floored     <= 1'b0;
      piv_floor_first <= {LAY_IDX_W{1'b0}};
      piv_floor_count <= {LAY_W{1'b0}};
    end else if (piv_valid && piv_active) begin
      if (piv_val < piv_min) begin
        piv_min <= piv_val;
      end
      if (piv_low) begin
        piv_floored     <= 1'b1;
        piv_floor_count <= piv_floor_count + 1'b1;
        if (!piv_floored) begin
          piv_floor_first <= piv_k;
        end
      end
    end
  end

  // RECIPROCAL
  wire rcp_out_v;
  wire [ENT_W-1:0] rcp_mant;
  wire [DEXP_W-1:0] rcp_exp;
  wire [LAY_IDX_W-1:0] rk = rcp_k_pipe[RECIP_LAT];

  mtr_recip #(
      .IN_W(ENT_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rcp_in_v),
      .in_x(rcp_in_x),
      .out_valid(rcp_out_v),
      .out_mant(rcp_mant),
      .out_exp(rcp_exp)
  );

  always @(posedge clk) begin
    if (rcp_out_v) begin
      dinv_mant[rk] <= rcp_mant;
      dinv_exp[rk]  <= rcp_exp;
    end
  end

  // The pivot row is final from the pivot stage on, so it is read a cycle
  // ahead of the reciprocal to keep the row multiplexer out of the product.
  reg [CPX_E-1:0] row_q[0:LAY-1];

  always @(posedge clk) begin : pivot_row_reg
    integer lane;
    for (lane = 0; lane < LAY; lane = lane + 1) begin
      row_q[lane] <= piv_row[lane*CPX_E+:CPX_E];
    end
  end

  assign piv_row_k = rcp_k_pipe[RECIP_LAT-1];
  assign piv_last  = rcp_out_v && (rk == LAST_K);

  // ROW OF L^H
  reg w_v_s1;
  reg [LAY_IDX_W-1:0] w_k_s1;
  reg [DEXP_W:0] w_shift_s1;
  reg signed [WPROD_W-1:0] w_prod_re_s1[0:LAY-1];
  reg signed [WPROD_W-1:0] w_prod_im_s1[0:LAY-1];
  reg w_v_s2;
  reg [LAY_IDX_W-1:0] w_k_s2;
  reg signed [WPROD_W-1:0] w_half_re_s2[0:LAY-1];
  reg signed [WPROD_W-1:0] w_half_im_s2[0:LAY-1];
  reg [CPX_E-1:0] wnext[0:LAY-1];
  wire w_start = rcp_out_v && (rk != LAST_K);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_v_s1      <= 1'b0;
      w_v_s2      <= 1'b0;
      piv_wnext_v <= 1'b0;
      piv_wnext_k <= {LAY_IDX_W{1'b0}};
    end else begin
      w_v_s1 <= w_start;
      w_v_s2 <= w_v_s1;
      if (w_v_s2) begin
        piv_wnext_v <= 1'b1;
        piv_wnext_k <= w_k_s2;
      end else if (piv_wnext_take) begin
        piv_wnext_v <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin : w_pipe
    integer lane;
    w_k_s1     <= rk;
    w_shift_s1 <= {1'b0, rcp_exp} + 6'd4;
    w_k_s2     <= w_k_s1;
    for (lane = 0; lane < LAY; lane = lane + 1) begin
      w_prod_re_s1[lane] <= $signed(row_q[lane][ENT_W-1:0]) * $signed({1'b0, rcp_mant});
      w_prod_im_s1[lane] <= $signed(row_q[lane][CPX_E-1:ENT_W]) * $signed({1'b0, rcp_mant});
      w_half_re_s2[lane] <= w_prod_re_s1[lane] >>> w_shift_s1;
      w_half_im_s2[lane] <= w_prod_im_s1[lane] >>> w_shift_s1;
      if (w_v_s2) begin
        wnext[lane] <= {
          sat_w((w_half_im_s2[lane] + WROUND) >>> 1), sat_w((w_half_re_s2[lane] + WROUND) >>> 1)
        };
      end
    end
  end

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LAY; lane_g = lane_g + 1) begin : g_wnext
      assign piv_wnext[lane_g*CPX_E+:CPX_E] = wnext[lane_g];
    end
  endgenerate

  // OUTPUT ROW
  assign piv_out_d     = piv_d[piv_out_row];
  assign piv_out_delta = piv_delta[piv_out_row];
  assign piv_out_mant  = dinv_mant[piv_out_row];
  assign piv_out_exp   = dinv_exp[piv_out_row];

endmodule
