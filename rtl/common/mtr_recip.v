// Pipelined reciprocal by table seed and one Newton-Raphson step.

module mtr_recip #(
    parameter IN_W = 24
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [        IN_W-1:0] in_x,
    output reg                     out_valid,
    output reg  [            23:0] out_mant,   // 1/x = mant * 2^-(23 + exp)
    output reg  [$clog2(IN_W)-1:0] out_exp
);

  localparam MANT_W = 24;
  localparam EXP_W = $clog2(IN_W);
  localparam TAB_W = 16;
  localparam [31:0] TOP32 = IN_W - 1;
  localparam [EXP_W:0] TOP_BIT = TOP32[EXP_W:0];
  localparam U_W = MANT_W + TAB_W;  // 40
  localparam T_W = 25;
  localparam V_W = TAB_W + T_W;  // 41
  // verilator lint_off UNUSEDPARAM
  // Not read inside, it states the delay from in_x to out_mant for instantiating units.
  localparam LATENCY = 6;
  // verilator lint_on UNUSEDPARAM

  `include "mtr_recip_table.vh"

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
    seed_s2 <= mtr_recip_table(frac_s1[MANT_W-2-:8]);
  end

  // STAGE 3 SEED TIMES INPUT
  reg             valid_s3;
  reg             zero_s3;
  reg [EXP_W-1:0] exp_s3;
  reg [TAB_W-1:0] seed_s3;
  reg [  U_W-1:0] prod_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    zero_s3 <= zero_s2;
    exp_s3  <= exp_s2;
    seed_s3 <= seed_s2;
    prod_s3 <= frac_s2 * seed_s2;
  end

  // STAGE 4 TWO MINUS PRODUCT
  // The correction is close to one, so the top bit is clear and the low bits are rounded off.
  // verilator lint_off UNUSEDSIGNAL
  wire [    U_W:0] corr_full_s3;
  // verilator lint_on UNUSEDSIGNAL
  reg              valid_s4;
  reg              zero_s4;
  reg  [EXP_W-1:0] exp_s4;
  reg  [TAB_W-1:0] seed_s4;
  reg  [  T_W-1:0] corr_s4;

  assign corr_full_s3 = {1'b1, {U_W{1'b0}}} - {1'b0, prod_s3} + (1 << 14);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    zero_s4 <= zero_s3;
    exp_s4  <= exp_s3;
    seed_s4 <= seed_s3;
    corr_s4 <= corr_full_s3[15+:T_W];
  end

  // STAGE 5 SEED TIMES CORRECTION
  reg             valid_s5;
  reg             zero_s5;
  reg [EXP_W-1:0] exp_s5;
  reg [  V_W-1:0] prod_s5;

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
    prod_s5 <= seed_s4 * corr_s4;
  end

  // STAGE 6 ROUND
  // Bits below the rounding point are dropped.
  // verilator lint_off UNUSEDSIGNAL
  wire [V_W-1:0] round_s5;
  // verilator lint_on UNUSEDSIGNAL

  assign round_s5 = prod_s5 + (1 << 16);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s5;
    end
  end

  always @(posedge clk) begin
    out_mant <= zero_s5 ? {MANT_W{1'b0}} : round_s5[17+:MANT_W];
    out_exp  <= zero_s5 ? {EXP_W{1'b0}} : exp_s5;
  end

endmodule
