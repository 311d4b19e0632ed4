// Penalty step of one real value of an ADMM vector, u = sat(m + round(beta d)), in two stages.

module mtr_admm_penalty #(
    parameter VAL_W  = 16,
    parameter BETA_W = 24,
    parameter FRAC   = 22
) (
    input  wire              clk,
    input  wire [BETA_W-1:0] beta,  // unsigned, FRAC fraction bits
    input  wire [   VAL_W:0] diff,  // d of the previous iteration
    input  wire [ VAL_W-1:0] m,     // matched filter output
    output reg  [ VAL_W-1:0] u      // two cycles after the inputs
);

  localparam PROD_W = BETA_W + VAL_W + 2;  // signed product of beta and d
  localparam SUM_W = PROD_W - FRAC;  // penalty plus m, no overflow
  localparam signed [SUM_W-1:0] VAL_MAX = (1 <<< (VAL_W - 1)) - 1;
  localparam signed [SUM_W-1:0] VAL_MIN = -(1 <<< (VAL_W - 1));

  // STAGE 1 PRODUCT
  wire signed [BETA_W:0] beta_signed = $signed({1'b0, beta});
  reg signed [PROD_W-1:0] prod_s2;
  reg [VAL_W-1:0] m_s2;

  always @(posedge clk) begin
    prod_s2 <= beta_signed * $signed(diff);
    m_s2    <= m;
  end

  // STAGE 2 ROUND, ADD AND SATURATE
  // Rounding adds the bit below the cut as a carry, so the penalty and m share one adder. The
  // low product bits and the top bits of the saturated sum are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] penalty = prod_s2[PROD_W-1:FRAC];
  wire [SUM_W-1:0] round_up = {{(SUM_W - 1) {1'b0}}, prod_s2[FRAC-1]};
  wire signed [SUM_W-1:0] m_ext = {{(SUM_W - VAL_W) {m_s2[VAL_W-1]}}, m_s2};
  wire signed [SUM_W-1:0] u_sum = penalty + m_ext + $signed(round_up);
  wire signed [SUM_W-1:0] u_sat = (u_sum > VAL_MAX) ? VAL_MAX : (u_sum < VAL_MIN) ? VAL_MIN : u_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    u <= u_sat[VAL_W-1:0];
  end

endmodule
