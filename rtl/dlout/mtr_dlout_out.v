// Shift and saturation of the gain products, the output register and the per-antenna power.

module mtr_dlout_out #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    parameter GAIN_FRAC = 14
) (
    clk,
    rst_n,
    valid_s2,
    meta_s2,
    biased_i_s2,
    biased_q_s2,
    dlo_io_valid,
    dlo_io_meta,
    dlo_io_vec,
    valid_s4,
    meta_s4,
    power_s4,
    clip_s4
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_W = 2 * SMP_W + 2;  // two products and the rounding half
  localparam POW_W = 2 * SMP_W;  // zI^2 + zQ^2, at most 2^31

  input wire clk;
  input wire rst_n;

  // GAIN PRODUCTS
  input wire valid_s2;
  input wire [OPM_W-1:0] meta_s2;
  input wire [ANT*SUM_W-1:0] biased_i_s2;  // yI gI - yQ gQ + 2^13
  input wire [ANT*SUM_W-1:0] biased_q_s2;  // yI gQ + yQ gI + 2^13

  // TO THE DL FIFO
  output reg dlo_io_valid;
  output reg [OPM_W-1:0] dlo_io_meta;
  output reg [AVEC_W-1:0] dlo_io_vec;

  // TO THE SUMS AND COUNTERS
  output reg valid_s4;
  output reg [OPM_W-1:0] meta_s4;
  output reg [ANT*POW_W-1:0] power_s4;
  output reg [ANT-1:0] clip_s4;

  genvar g;

  // STAGE 3, SHIFT AND SATURATE
  reg [ANT-1:0] clip_s3;
  wire [ANT-1:0] clip_next;
  wire [AVEC_W-1:0] z_next;

  generate
    for (g = 0; g < ANT; g = g + 1) begin : g_round
      wire clip_i;
      wire clip_q;

      mtr_dlout_round #(
          .IN_W (SUM_W),
          .SHIFT(GAIN_FRAC),
          .OUT_W(SMP_W)
      ) u_round_i (
          .biased (biased_i_s2[SUM_W*g+:SUM_W]),
          .rounded(z_next[CPX_W*g+:SMP_W]),
          .clipped(clip_i)
      );

      mtr_dlout_round #(
          .IN_W (SUM_W),
          .SHIFT(GAIN_FRAC),
          .OUT_W(SMP_W)
      ) u_round_q (
          .biased (biased_q_s2[SUM_W*g+:SUM_W]),
          .rounded(z_next[CPX_W*g+SMP_W+:SMP_W]),
          .clipped(clip_q)
      );

      assign clip_next[g] = clip_i || clip_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlo_io_valid <= 1'b0;
      dlo_io_meta  <= {OPM_W{1'b0}};
    end else begin
      dlo_io_valid <= valid_s2;
      dlo_io_meta  <= meta_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      dlo_io_vec <= z_next;
      clip_s3    <= clip_next;
    end
  end

  // STAGE 4, OUTPUT POWER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      meta_s4  <= {OPM_W{1'b0}};
    end else begin
      valid_s4 <= dlo_io_valid;
      meta_s4  <= dlo_io_meta;
    end
  end

  generate
    for (g = 0; g < ANT; g = g + 1) begin : g_power
      wire [POW_W-1:0] power;

      mtr_dlout_power #(
          .SMP_W(SMP_W)
      ) u_power (
          .z    (dlo_io_vec[CPX_W*g+:CPX_W]),
          .power(power)
      );

      always @(posedge clk) begin
        if (dlo_io_valid) begin
          power_s4[POW_W*g+:POW_W] <= power;
          clip_s4[g]               <= clip_s3[g];
        end
      end
    end
  endgenerate

endmodule
