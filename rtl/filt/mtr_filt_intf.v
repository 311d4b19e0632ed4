// Gain and interference terms of every layer from a row of A^-1 scaled by rho + delta.

module mtr_filt_intf #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    intf_x_re,
    intf_x_im,
    intf_row,
    intf_rd,
    intf_ukk,
    intf_exp_b,
    intf_valid,
    intf_k,
    intf_layers,
    inv_mu,
    inv_intf_exp,
    inv_intf_sum,
    inv_gain_t
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;
  localparam OPB_W = ENT_W + 1;
  localparam PROD_W = ENT_W + OPB_W + 1;
  localparam SUM_W = PROD_W + 4;
  localparam SCL_W = 40;  // Q.32 values
  localparam T_W = 33;
  localparam EXP_W = 8;
  localparam BIG_W = SUM_W + 43;
  localparam IDX_W = LAY_IDX_W;
  localparam X_W = 48;  // parts of X = U g
  localparam XLEN_W = 6;
  localparam XR_W = 28;  // rounded parts, [-2^26, 2^26]
  localparam SQ_W = 53;
  localparam ISUM_W = 57;
  localparam QUARTERS = (2 * LAY + 3) / 4;
  localparam HALVES = (QUARTERS + 3) / 4;
  localparam [T_W+1:0] ONE_Q32 = 35'h1_0000_0000;
  localparam [T_W+1:0] HALF_MU = 1 << 16;
  localparam [T_W+1:0] MAX_MU = {{(T_W - 14) {1'b0}}, {16{1'b1}}};
  localparam [X_W:0] ONE_X = 1;

  input wire clk;

  // ROW OF THE VARIANCE PASS
  input wire [LAY*X_W-1:0] intf_x_re;  // X = U g, entry k of row k is ignored
  input wire [LAY*X_W-1:0] intf_x_im;
  input wire [IDX_W-1:0] intf_row;
  input wire [OPB_W-1:0] intf_rd;  // rho + delta of the row
  input wire [ENT_W-1:0] intf_ukk;
  input wire signed [EXP_W-1:0] intf_exp_b;
  input wire intf_valid;  // five cycles after the row
  input wire [IDX_W-1:0] intf_k;
  input wire [LAY_W-1:0] intf_layers;

  // LAYER RESULTS
  output wire [LAY*16-1:0] inv_mu;
  output wire [LAY*EXP_W-1:0] inv_intf_exp;  // 2 sX + 2b + 20
  output wire [LAY*ISUM_W-1:0] inv_intf_sum;  // Q
  output wire [LAY*T_W-1:0] inv_gain_t;  // T_k

  integer n;
  integer m;
  genvar gk;

  reg [15:0] mu_field[0:LAY-1];
  reg [EXP_W-1:0] intf_exp[0:LAY-1];
  reg [ISUM_W-1:0] intf_sum[0:LAY-1];
  reg [T_W-1:0] gain_t[0:LAY-1];

  // SCALE TO Q.32
  // Rounds x * 2^s half up, s clamped to [-63, 41], result clamped to 2^40 - 1.
  function automatic [SCL_W-1:0] scale_q32;
    input [SUM_W-1:0] x;
    input signed [EXP_W+1:0] s;
    reg signed [EXP_W+1:0] sc;
    reg [6:0] amount;
    reg [BIG_W-1:0] wide;
    begin
      sc = s;
      if (sc < -10'sd63) sc = -10'sd63;
      if (sc > 10'sd41) sc = 10'sd41;
      amount = 7'd42 - sc[6:0];
      wide   = {1'b0, x, 42'd0};
      wide   = wide + ({{(BIG_W - 1) {1'b0}}, 1'b1} << (amount - 7'd1));
      wide   = wide >> amount;
      if (wide[BIG_W-1:SCL_W] != 0) begin
        scale_q32 = {SCL_W{1'b1}};
      end else begin
        scale_q32 = wide[SCL_W-1:0];
      end
    end
  endfunction
  // Stage 0 takes X = U g and tau, stage 5 holds the half sums of |X'|^2.
  reg [X_W-1:0] x_re_s0[0:LAY-1];
  reg [X_W-1:0] x_im_s0[0:LAY-1];
  reg [X_W-1:0] x_mag_s0;
  reg [2*OPB_W-1:0] tau_s0;
  reg [X_W-1:0] x_re_s1[0:LAY-1];
  reg [X_W-1:0] x_im_s1[0:LAY-1];
  reg [XLEN_W-1:0] x_shift_s1;
  reg [T_W-1:0] var_t_s1;
  reg [T_W-1:0] var_t_s2;
  reg [T_W-1:0] var_t_s3;
  reg [T_W-1:0] var_t_s4;
  reg [T_W-1:0] var_t_s5;
  reg [XR_W-1:0] xr_re_s2[0:LAY-1];
  reg [XR_W-1:0] xr_im_s2[0:LAY-1];
  reg [XLEN_W-1:0] x_shift_s2;
  reg [15:0] mu_s2;
  reg [SQ_W-1:0] sq_s3[0:2*LAY-1];
  reg [XLEN_W-1:0] x_shift_s3;
  reg [15:0] mu_s3;
  reg [ISUM_W-1:0] quarter_s4[0:QUARTERS-1];
  reg [XLEN_W-1:0] x_shift_s4;
  reg [15:0] mu_s4;
  reg [ISUM_W-1:0] half_s5[0:HALVES-1];
  reg [XLEN_W-1:0] x_shift_s5;
  reg [15:0] mu_s5;

  function [X_W-1:0] magnitude;
    input [X_W-1:0] value;
    begin
      magnitude = value[X_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  function [XLEN_W-1:0] x_length;
    input [X_W-1:0] value;
    integer p;
    begin
      x_length = {XLEN_W{1'b0}};
      for (p = 0; p < X_W; p = p + 1) begin
        if (value[p]) begin
          x_length = p[XLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Round half up by 2^sh, the result fits XR_W bits.
  function [XR_W-1:0] x_round;
    input [X_W-1:0] value;
    input [XLEN_W-1:0] sh;
    reg signed [X_W:0] r;
    begin
      if (sh == {XLEN_W{1'b0}}) begin
        r = $signed({value[X_W-1], value});
      end else begin
        r = ($signed({value[X_W-1], value}) + $signed(ONE_X << (sh - 1'b1))) >>> sh;
      end
      x_round = r[XR_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // The square of a part in [-2^26, 2^26] is at most 2^52.
  function [SQ_W-1:0] square;
    input [XR_W-1:0] value;
    reg signed [2*XR_W-1:0] full;
    begin
      full   = $signed(value) * $signed(value);
      square = full[SQ_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  wire [IDX_W-1:0] var_row = intf_row;
  wire [31:0] var_row_int = {{(32 - IDX_W) {1'b0}}, var_row};
  reg [X_W-1:0] x_mag_c;

  always @(*) begin
    x_mag_c = {X_W{1'b0}};
    for (n = 0; n < LAY; n = n + 1) begin
      if (n != var_row_int) begin
        x_mag_c = x_mag_c | magnitude(intf_x_re[n*X_W+:X_W]) | magnitude(intf_x_im[n*X_W+:X_W]);
      end
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < LAY; n = n + 1) begin
      x_re_s0[n] <= (n == var_row_int) ? {X_W{1'b0}} : intf_x_re[n*X_W+:X_W];
      x_im_s0[n] <= (n == var_row_int) ? {X_W{1'b0}} : intf_x_im[n*X_W+:X_W];
    end
    x_mag_s0 <= x_mag_c;
    tau_s0   <= intf_rd * {1'b0, intf_ukk};
  end

  // BLOCK SHIFT AND Q.32 GAIN
  wire [XLEN_W-1:0] x_len_s0 = x_length(x_mag_s0);
  wire signed [EXP_W+1:0] scale_t = {{2{intf_exp_b[EXP_W-1]}}, intf_exp_b} + 10'sd10;
  wire [SCL_W-1:0] var_t_full = scale_q32({{(SUM_W - 2 * OPB_W) {1'b0}}, tau_s0}, scale_t);

  always @(posedge clk) begin
    for (n = 0; n < LAY; n = n + 1) begin
      x_re_s1[n] <= x_re_s0[n];
      x_im_s1[n] <= x_im_s0[n];
    end
    x_shift_s1 <= (x_len_s0 > 6'd26) ? x_len_s0 - 6'd26 : 6'd0;
    var_t_s1 <= (var_t_full > {{(SCL_W - T_W) {1'b0}}, {T_W{1'b1}}}) ? {T_W{1'b1}} :
        var_t_full[T_W-1:0];
  end

  // ROUNDED PARTS AND MU
  wire signed [T_W+1:0] mu_round = ($signed(ONE_Q32 + HALF_MU) - $signed({2'b00, var_t_s1})) >>> 17;

  always @(posedge clk) begin
    for (n = 0; n < LAY; n = n + 1) begin
      xr_re_s2[n] <= x_round(x_re_s1[n], x_shift_s1);
      xr_im_s2[n] <= x_round(x_im_s1[n], x_shift_s1);
    end
    x_shift_s2 <= x_shift_s1;
    var_t_s2 <= var_t_s1;
    if (mu_round < 0) begin
      mu_s2 <= 16'd0;
    end else if (mu_round > $signed(MAX_MU)) begin
      mu_s2 <= 16'hffff;
    end else begin
      mu_s2 <= mu_round[15:0];
    end
  end

  // SQUARES
  always @(posedge clk) begin
    for (n = 0; n < LAY; n = n + 1) begin
      sq_s3[n] <= square(xr_re_s2[n]);
      sq_s3[LAY+n] <= square(xr_im_s2[n]);
    end
    x_shift_s3 <= x_shift_s2;
    mu_s3 <= mu_s2;
    var_t_s3 <= var_t_s2;
  end

  // SUM OF SQUARES
  reg [ISUM_W-1:0] quarter_c[0:QUARTERS-1];
  reg [ISUM_W-1:0] half_c[0:HALVES-1];
  reg [ISUM_W-1:0] intf_total;

  always @(*) begin
    for (n = 0; n < QUARTERS; n = n + 1) begin
      quarter_c[n] = {ISUM_W{1'b0}};
      for (m = 0; m < 4; m = m + 1) begin
        if (4 * n + m < 2 * LAY) begin
          quarter_c[n] = quarter_c[n] + {{(ISUM_W - SQ_W) {1'b0}}, sq_s3[4*n+m]};
        end
      end
    end
    for (n = 0; n < HALVES; n = n + 1) begin
      half_c[n] = {ISUM_W{1'b0}};
      for (m = 0; m < 4; m = m + 1) begin
        if (4 * n + m < QUARTERS) begin
          half_c[n] = half_c[n] + quarter_s4[4*n+m];
        end
      end
    end
    intf_total = {ISUM_W{1'b0}};
    for (n = 0; n < HALVES; n = n + 1) begin
      intf_total = intf_total + half_s5[n];
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < QUARTERS; n = n + 1) begin
      quarter_s4[n] <= quarter_c[n];
    end
    for (n = 0; n < HALVES; n = n + 1) begin
      half_s5[n] <= half_c[n];
    end
    x_shift_s4 <= x_shift_s3;
    x_shift_s5 <= x_shift_s4;
    mu_s4 <= mu_s3;
    mu_s5 <= mu_s4;
    var_t_s4 <= var_t_s3;
    var_t_s5 <= var_t_s4;
  end

  // LAYER RESULTS
  // verilator lint_off UNUSEDSIGNAL
  // The exponent lies in [-70, 94].
  wire signed [EXP_W+1:0] intf_exp_next = $signed(
      {3'b000, x_shift_s5, 1'b0}
  ) + $signed(
      {intf_exp_b[EXP_W-1], intf_exp_b, 1'b0}
  ) + 10'sd20;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (intf_valid) begin
      if ({1'b0, intf_k} < intf_layers) begin
        intf_sum[intf_k] <= intf_total;
        intf_exp[intf_k] <= intf_exp_next[EXP_W-1:0];
        mu_field[intf_k] <= mu_s5;
        gain_t[intf_k] <= var_t_s5;
      end else begin
        intf_sum[intf_k] <= {ISUM_W{1'b0}};
        intf_exp[intf_k] <= {EXP_W{1'b0}};
        mu_field[intf_k] <= 16'd0;
        gain_t[intf_k] <= {T_W{1'b0}};
      end
    end
  end

  generate
    for (gk = 0; gk < LAY; gk = gk + 1) begin : g_result
      assign inv_mu[gk*16+:16] = mu_field[gk];
      assign inv_intf_exp[gk*EXP_W+:EXP_W] = intf_exp[gk];
      assign inv_intf_sum[gk*ISUM_W+:ISUM_W] = intf_sum[gk];
      assign inv_gain_t[gk*T_W+:T_W] = gain_t[gk];
    end
  endgenerate

endmodule
