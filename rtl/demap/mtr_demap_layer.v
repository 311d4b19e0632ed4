// Max-log LLRs of one layer symbol, eight bits per symbol, I part on even bits.

module mtr_demap_layer (
    clk,
    mod_s1,
    x_s1,
    gain_mant_s1,
    gain_exp_s1,
    mu_s1,
    llr_s8
);

  localparam SMP_W = 16;
  localparam MANT_W = 16;
  localparam GEXP_W = 10;  // gain exponent, zero gain at -512
  localparam EXP_W = 12;  // after the modulation and normalization terms
  localparam PROD_W = 32;
  localparam THR_W = 15;
  localparam OFF_W = 5;
  localparam W_W = 21;  // scaled value, 1/16 LLR
  localparam T_W = 18;  // threshold, 1/16 LLR
  localparam L_W = 23;  // piecewise values
  localparam LLR_W = 6;

  // Shift of the scaled value is 8 - eK, at least 11 after the gain saturation. Shifts past 31
  // leave only the sign of a 32-bit product, so they are clamped there.
  localparam SHIFT_MIN = 11;
  localparam SHIFT_MAX = 31;
  localparam signed [EXP_W-1:0] EXP_SAT = -3;
  localparam [MANT_W-1:0] MANT_SAT = {MANT_W{1'b1}};
  localparam signed [L_W-1:0] LLR_HI = 31;
  localparam signed [L_W-1:0] LLR_LO = -32;
  localparam signed [L_W-1:0] HALF_LLR = 8;
  localparam signed [EXP_W-1:0] SHIFT_BASE = 8;
  localparam signed [EXP_W-1:0] EXP_ONE = 1;
  localparam signed [EXP_W-1:0] SHIFT_LOW = SHIFT_MIN;
  localparam signed [EXP_W-1:0] OFFSET_MAX = SHIFT_MAX - SHIFT_MIN;

  input wire clk;
  input wire [1:0] mod_s1;
  input wire [2*SMP_W-1:0] x_s1;  // {Q, I}, Q3.12
  input wire [MANT_W-1:0] gain_mant_s1;
  input wire [GEXP_W-1:0] gain_exp_s1;  // signed
  input wire [MANT_W-1:0] mu_s1;
  output reg [8*LLR_W-1:0] llr_s8;  // b0 to b7

  // MODULATION CONSTANT
  // round(2^(16 + mod) / sqrt(norm)), norm 2, 10, 42, 170
  reg [MANT_W-1:0] norm_const_s1;

  always @(*) begin
    case (mod_s1)
      2'd0: norm_const_s1 = 16'd46341;
      2'd1: norm_const_s1 = 16'd41449;
      2'd2: norm_const_s1 = 16'd40450;
      default: norm_const_s1 = 16'd40211;
    endcase
  end

  // STAGE 2 GAIN AND THRESHOLD PRODUCTS
  reg [ PROD_W-1:0] gain_prod_s2;
  // The threshold keeps the top THR_W bits of its product.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ PROD_W-1:0] thr_prod_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [  EXP_W-1:0] exp_s2;
  reg [2*SMP_W-1:0] x_s2;

  always @(posedge clk) begin
    gain_prod_s2 <= gain_mant_s1 * norm_const_s1;
    thr_prod_s2 <= mu_s1 * norm_const_s1;
    exp_s2       <= {{(EXP_W - GEXP_W) {gain_exp_s1[GEXP_W-1]}}, gain_exp_s1}
        - {{(EXP_W - 2) {1'b0}}, mod_s1};
    x_s2 <= x_s1;
  end

  // STAGE 3 NORMALIZE AND SATURATE THE GAIN
  wire top_s2 = gain_prod_s2[PROD_W-1];
  wire [      MANT_W-1:0] mant_norm_s2 = top_s2 ? gain_prod_s2[PROD_W-1-:MANT_W] :
      gain_prod_s2[PROD_W-2-:MANT_W];
  wire signed [EXP_W-1:0] exp_norm_s2 = top_s2 ? $signed(exp_s2) : $signed(exp_s2) - EXP_ONE;
  wire sat_s2 = (exp_norm_s2 > EXP_SAT);
  wire signed [EXP_W-1:0] offset_s2 = sat_s2 ? {EXP_W{1'b0}} : SHIFT_BASE - exp_norm_s2 - SHIFT_LOW;

  reg [MANT_W-1:0] gain_s3;
  reg [OFF_W-1:0] offset_s3;  // shift minus SHIFT_MIN
  reg [THR_W-1:0] thr_s3;
  reg [2*SMP_W-1:0] x_s3;

  always @(posedge clk) begin
    gain_s3   <= sat_s2 ? MANT_SAT : mant_norm_s2;
    offset_s3 <= (offset_s2 > OFFSET_MAX) ? OFFSET_MAX[OFF_W-1:0] : offset_s2[OFF_W-1:0];
    thr_s3    <= thr_prod_s2[PROD_W-1-:THR_W];
    x_s3      <= x_s2;
  end

  // STAGE 4 SCALE
  reg signed [PROD_W-1:0] prod_i_s4;
  reg signed [PROD_W-1:0] prod_q_s4;
  reg        [PROD_W-1:0] prod_t_s4;
  reg        [ OFF_W-1:0] offset_s4;

  always @(posedge clk) begin
    prod_i_s4 <= $signed(x_s3[SMP_W-1:0]) * $signed({1'b0, gain_s3});
    prod_q_s4 <= $signed(x_s3[2*SMP_W-1:SMP_W]) * $signed({1'b0, gain_s3});
    prod_t_s4 <= thr_s3 * gain_s3;
    offset_s4 <= offset_s3;
  end

  // STAGE 5 SHIFT TO 1/16 LLR
  // The shifts are at least 11 and 13, so the top bits are sign or zero copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] shifted_i_s4 = prod_i_s4 >>> (SHIFT_MIN + offset_s4);
  wire signed [PROD_W-1:0] shifted_q_s4 = prod_q_s4 >>> (SHIFT_MIN + offset_s4);
  wire        [PROD_W-1:0] shifted_t_s4 = prod_t_s4 >> (SHIFT_MIN + 2 + offset_s4);
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [   W_W-1:0] w_i_s5;
  reg signed  [   W_W-1:0] w_q_s5;
  reg         [   T_W-1:0] t_s5;

  always @(posedge clk) begin
    w_i_s5 <= shifted_i_s4[W_W-1:0];
    w_q_s5 <= shifted_q_s4[W_W-1:0];
    t_s5   <= shifted_t_s4[T_W-1:0];
  end

  // STAGE 6 FIRST TWO LEVELS
  wire signed [L_W-1:0] wi_ext_s5 = {{(L_W - W_W) {w_i_s5[W_W-1]}}, w_i_s5};
  wire signed [L_W-1:0] wq_ext_s5 = {{(L_W - W_W) {w_q_s5[W_W-1]}}, w_q_s5};
  wire signed [L_W-1:0] t1_s5 = {{(L_W - T_W) {1'b0}}, t_s5};
  wire signed [L_W-1:0] t2_s5 = {{(L_W - T_W + 1) {1'b0}}, t_s5[T_W-1:1]};
  wire signed [L_W-1:0] l2_i_s5 = w_i_s5[W_W-1] ? t1_s5 + wi_ext_s5 : t1_s5 - wi_ext_s5;
  wire signed [L_W-1:0] l2_q_s5 = w_q_s5[W_W-1] ? t1_s5 + wq_ext_s5 : t1_s5 - wq_ext_s5;
  wire signed [L_W-1:0] l4_i_s5 = l2_i_s5[L_W-1] ? t2_s5 + l2_i_s5 : t2_s5 - l2_i_s5;
  wire signed [L_W-1:0] l4_q_s5 = l2_q_s5[L_W-1] ? t2_s5 + l2_q_s5 : t2_s5 - l2_q_s5;

  reg signed  [L_W-1:0] l0_i_s6;
  reg signed  [L_W-1:0] l0_q_s6;
  reg signed  [L_W-1:0] l2_i_s6;
  reg signed  [L_W-1:0] l2_q_s6;
  reg signed  [L_W-1:0] l4_i_s6;
  reg signed  [L_W-1:0] l4_q_s6;
  reg         [T_W-3:0] t4_s6;

  always @(posedge clk) begin
    l0_i_s6 <= wi_ext_s5;
    l0_q_s6 <= wq_ext_s5;
    l2_i_s6 <= l2_i_s5;
    l2_q_s6 <= l2_q_s5;
    l4_i_s6 <= l4_i_s5;
    l4_q_s6 <= l4_q_s5;
    t4_s6   <= t_s5[T_W-1:2];
  end

  // STAGE 7 LAST LEVEL
  wire signed [L_W-1:0] t4_ext_s6 = {{(L_W - T_W + 2) {1'b0}}, t4_s6};
  wire signed [L_W-1:0] l6_i_s6 = l4_i_s6[L_W-1] ? t4_ext_s6 + l4_i_s6 : t4_ext_s6 - l4_i_s6;
  wire signed [L_W-1:0] l6_q_s6 = l4_q_s6[L_W-1] ? t4_ext_s6 + l4_q_s6 : t4_ext_s6 - l4_q_s6;

  reg signed  [L_W-1:0] level_s7                                                             [0:7];

  always @(posedge clk) begin
    level_s7[0] <= l0_i_s6;
    level_s7[1] <= l0_q_s6;
    level_s7[2] <= l2_i_s6;
    level_s7[3] <= l2_q_s6;
    level_s7[4] <= l4_i_s6;
    level_s7[5] <= l4_q_s6;
    level_s7[6] <= l6_i_s6;
    level_s7[7] <= l6_q_s6;
  end

  // STAGE 8 ROUND AND SATURATE
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin : g_bit
      wire signed [L_W-1:0] rounded = (level_s7[bit_index] + HALF_LLR) >>> 4;

      always @(posedge clk) begin
        llr_s8[bit_index*LLR_W+:LLR_W] <= (rounded > LLR_HI) ? LLR_HI[LLR_W-1:0] :
            (rounded < LLR_LO) ? LLR_LO[LLR_W-1:0] : rounded[LLR_W-1:0];
      end
    end
  endgenerate

endmodule
