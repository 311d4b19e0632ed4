// Complex product of one antenna sample and its gain, with the rounding half already added.

module mtr_dlout_gain #(
    parameter SMP_W = 16,
    parameter FRAC  = 14,
    parameter SUM_W = 2 * SMP_W + 2
) (
    input  wire [2*SMP_W-1:0] y,         // {yQ, yI}
    input  wire [2*SMP_W-1:0] gain,      // {gQ, gI}
    output wire [  SUM_W-1:0] biased_i,  // yI gI - yQ gQ + 2^(FRAC-1)
    output wire [  SUM_W-1:0] biased_q   // yI gQ + yQ gI + 2^(FRAC-1)
);

  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (FRAC - 1);

  wire signed [SMP_W-1:0] y_i = y[SMP_W-1:0];
  wire signed [SMP_W-1:0] y_q = y[2*SMP_W-1:SMP_W];
  wire signed [SMP_W-1:0] g_i = gain[SMP_W-1:0];
  wire signed [SMP_W-1:0] g_q = gain[2*SMP_W-1:SMP_W];

  // Each part is one sum of two products and a constant, which maps onto a single adder tree.
  assign biased_i = y_i * g_i - y_q * g_q + ROUND_HALF;
  assign biased_q = y_i * g_q + y_q * g_i + ROUND_HALF;

endmodule
