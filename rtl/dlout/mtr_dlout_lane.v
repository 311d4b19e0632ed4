// Stage-1 sample and gain registers of one antenna and its registered complex product.

module mtr_dlout_lane #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    parameter GAIN_FRAC = 14
) (
    clk,
    y_load,
    y_in,
    gain_load,
    gain_in,
    valid_s1,
    biased_i_s2,
    biased_q_s2
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GAIN_W = 2 * SMP_W;
  localparam SUM_W = 2 * SMP_W + 2;  // two products and the rounding half

  input wire clk;

  // STAGE 1 LOADS
  input wire y_load;
  input wire [CPX_W-1:0] y_in;  // {yQ, yI}
  input wire gain_load;
  input wire [GAIN_W-1:0] gain_in;  // {gQ, gI} of the selected tenant

  // STAGE 2 PRODUCT
  input wire valid_s1;
  output reg [SUM_W-1:0] biased_i_s2;  // yI gI - yQ gQ + 2^13
  output reg [SUM_W-1:0] biased_q_s2;  // yI gQ + yQ gI + 2^13

  // STAGE 1, SAMPLE AND GAIN
  reg [ CPX_W-1:0] y_s1;
  reg [GAIN_W-1:0] gain_s1;

  always @(posedge clk) begin
    if (y_load) begin
      y_s1 <= y_in;
    end
    if (gain_load) begin
      gain_s1 <= gain_in;
    end
  end

  // STAGE 2, COMPLEX PRODUCT
  wire [SUM_W-1:0] biased_i;
  wire [SUM_W-1:0] biased_q;

  mtr_dlout_gain #(
      .SMP_W(SMP_W),
      .FRAC (GAIN_FRAC),
      .SUM_W(SUM_W)
  ) u_gain (
      .y       (y_s1),
      .gain    (gain_s1),
      .biased_i(biased_i),
      .biased_q(biased_q)
  );

  always @(posedge clk) begin
    if (valid_s1) begin
      biased_i_s2 <= biased_i;
      biased_q_s2 <= biased_q;
    end
  end

endmodule
