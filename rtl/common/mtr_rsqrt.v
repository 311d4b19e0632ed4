// Pipelined inverse square root by table seed and one Newton-Raphson step.

module mtr_rsqrt #(
    parameter IN_W = 32
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [        IN_W-1:0] in_x,
    output reg                     out_valid,
    output reg  [            23:0] out_mant,   // 1/sqrt(x) = mant * 2^-(23 + exp)
    output reg  [$clog2(IN_W)-1:0] out_exp
);

  localparam MANT_W = 24;
  localparam EXP_W = $clog2(IN_W);
  localparam TAB_W = 16;
  localparam [31:0] TOP32 = IN_W - 1;
  localparam [EXP_W:0] TOP_BIT = TOP32[EXP_W:0];
  localparam SQ_W = 2 * TAB_W;  // 32
  localparam S_W = 24;
  localparam U_W = MANT_W + S_W;  // 48
  localparam H_W = 26;
  localparam V_W = TAB_W + H_W;  // 42
  // verilator lint_off UNUSEDPARAM
  // Not read inside, it states the delay from in_x to out_mant for instantiating units.
  localparam LATENCY = 8;
  // verilator lint_on UNUSEDPARAM

  `include "mtr_rsqrt_table.vh"

  // STAGE 1 NORMALIZE
  reg     [      EXP_W-1:0] lead_s0;
  wire    [IN_W+MANT_W-1:0] ext_s0;
  // The low bits only catch what the shift moves down, the mantissa is the top.
  // verilator lint_off UNUSEDSIGNAL
  wire    [IN_W+MANT_W-1:0] norm_s0;
  // verilator lint_on UNUSEDSIGNAL
  integer                   bit_index;

  always @(*) begin
    lead_s0 = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (in_x[bit_index]) begin
        lead_s0 = bit_index[EXP_W-1:0];
      end
    end
  end

  assign ext_s0  = {in_x, {MANT_W{1'b0}}};
  assign norm_s0 = ext_s0 << (TOP_BIT - {1'b0, lead_s0});

  reg              valid_s1;
  reg              zero_s1;
  reg [MANT_W-1:0] frac_s1;
  reg [ EXP_W-1:0] exp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    zero_s1 <= (in_x == {IN_W{1'b0}});
    frac_s1 <= norm_s0[IN_W+MANT_W-1-:MANT_W];
    exp_s1  <= lead_s0;
  end

  // STAGE 2 TABLE SEED
  reg              valid_s2;
  reg              zero_s2;
  reg [MANT_W-1:0] frac_s2;
  reg [ EXP_W-1:0] exp_s2;
  reg [ TAB_W-1:0] seed_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    zero_s2 <= zero_s1;
    frac_s2 <= frac_s1;
    exp_s2  <= exp_s1;
    seed_s2 <= mtr_rsqrt_table({exp_s1[0], frac_s1[MANT_W-2-:7]});
  end

  // STAGE 3 SEED SQUARED
  reg              valid_s3;
  reg              zero_s3;
  reg [MANT_W-1:0] frac_s3;
  reg [ EXP_W-1:0] exp_s3;
  reg [ TAB_W-1:0] seed_s3;
  reg [  SQ_W-1:0] square_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    zero_s3   <= zero_s2;
    frac_s3   <= frac_s2;
    exp_s3    <= exp_s2;
    seed_s3   <= seed_s2;
    square_s3 <= seed_s2 * seed_s2;
  end

  // STAGE 4 ROUND SQUARE
  // verilator lint_off UNUSEDSIGNAL
  // Bits below the rounding point are dropped.
  wire [    SQ_W:0] square_round_s3;
  // verilator lint_on UNUSEDSIGNAL
  reg               valid_s4;
  reg               zero_s4;
  reg  [MANT_W-1:0] frac_s4;
  reg  [ EXP_W-1:0] exp_s4;
  reg  [ TAB_W-1:0] seed_s4;
  reg  [   S_W-1:0] square_s4;

  assign square_round_s3 = {1'b0, square_s3} + (1 << 7);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    zero_s4   <= zero_s3;
    frac_s4   <= frac_s3;
    exp_s4    <= exp_s3;
    seed_s4   <= seed_s3;
    square_s4 <= square_round_s3[8+:S_W];
  end

  // STAGE 5 INPUT TIMES SQUARE
  reg             valid_s5;
  reg             zero_s5;
  reg [EXP_W-1:0] exp_s5;
  reg [TAB_W-1:0] seed_s5;
  reg [  U_W-1:0] prod_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always @(posedge clk) begin
    zero_s5 <= zero_s4;
    exp_s5  <= exp_s4;
    seed_s5 <= seed_s4;
    prod_s5 <= frac_s4 * square_s4;
  end

  // STAGE 6 THREE MINUS PRODUCT
  // The correction is close to two, so the top bits are clear and the low bits are rounded off.
  // verilator lint_off UNUSEDSIGNAL
  wire [  U_W+2:0] corr_full_s5;
  // verilator lint_on UNUSEDSIGNAL
  wire [  U_W+2:0] prod_scaled_s5;
  reg              valid_s6;
  reg              zero_s6;
  reg  [EXP_W-1:0] exp_s6;
  reg  [TAB_W-1:0] seed_s6;
  reg  [  H_W-1:0] corr_s6;

  assign prod_scaled_s5 = exp_s5[0] ? {2'b0, prod_s5, 1'b0} : {3'b0, prod_s5};
  assign corr_full_s5   = {3'b011, {(U_W - 1) {1'b0}}} - prod_scaled_s5 + (1 << 22);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always @(posedge clk) begin
    zero_s6 <= zero_s5;
    exp_s6  <= {1'b0, exp_s5[EXP_W-1:1]};
    seed_s6 <= seed_s5;
    corr_s6 <= corr_full_s5[23+:H_W];
  end

  // STAGE 7 SEED TIMES CORRECTION
  reg             valid_s7;
  reg             zero_s7;
  reg [EXP_W-1:0] exp_s7;
  reg [  V_W-1:0] prod_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always @(posedge clk) begin
    zero_s7 <= zero_s6;
    exp_s7  <= exp_s6;
    prod_s7 <= seed_s6 * corr_s6;
  end

  // STAGE 8 ROUND
  // Bits below the rounding point are dropped.
  // verilator lint_off UNUSEDSIGNAL
  wire [V_W-1:0] round_s7;
  // verilator lint_on UNUSEDSIGNAL

  assign round_s7 = prod_s7 + (1 << 17);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s7;
    end
  end

  always @(posedge clk) begin
    out_mant <= zero_s7 ? {MANT_W{1'b0}} : round_s7[18+:MANT_W];
    out_exp  <= zero_s7 ? {EXP_W{1'b0}} : exp_s7;
  end

endmodule
