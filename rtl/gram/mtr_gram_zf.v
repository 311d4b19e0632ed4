// ZF regularization alpha = L sigma^2 / P of the group being opened.

module mtr_gram_zf #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    zf_start,
    zf_layers,
    zf_sigma2,
    zf_power,
    zf_alpha
);

  // Each module reads only some of the shared sizes and codes.
  // verilator lint_off UNUSEDPARAM
  `include "mtr_cfg.vh"
  // verilator lint_on UNUSEDPARAM

  localparam RCP_EXP_W = $clog2(ZF_CFG_W);
  localparam RCP_MANT_W = 24;
  localparam LS_W = LAY_W + ZF_CFG_W;
  localparam ALPHA_PROD_W = LS_W + RCP_MANT_W;
  localparam [ALPHA_PROD_W-1:0] ONE = 1;
  localparam [ALPHA_PROD_W-1:0] ALPHA_MAX = {{(ALPHA_PROD_W - ZF_CFG_W) {1'b0}}, {ZF_CFG_W{1'b1}}};

  input wire clk;
  input wire rst_n;

  // GROUP OPEN
  input wire zf_start;
  input wire [LAY_W-1:0] zf_layers;
  input wire [ZF_CFG_W-1:0] zf_sigma2;
  input wire [ZF_CFG_W-1:0] zf_power;

  // RESULT
  output reg [ZF_CFG_W-1:0] zf_alpha;

  // SAMPLE AT ROW 0
  reg                 start_s1;
  reg [   ZF_CFG_W-1:0] power_s1;
  reg [   ZF_CFG_W-1:0] sigma2_s1;
  reg [      LAY_W-1:0] layers_s1;
  reg [       LS_W-1:0] scaled_noise;  // L sigma^2

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1 <= 1'b0;
    end else begin
      start_s1 <= zf_start;
    end
  end

  always @(posedge clk) begin
    if (zf_start) begin
      power_s1  <= zf_power;
      sigma2_s1 <= zf_sigma2;
      layers_s1 <= zf_layers;
    end
    if (start_s1) begin
      scaled_noise <= {{ZF_CFG_W{1'b0}}, layers_s1} * {{LAY_W{1'b0}}, sigma2_s1};
    end
  end

  // RECIPROCAL OF P
  wire                  recip_valid;
  wire [RCP_MANT_W-1:0] recip_mant;
  wire [ RCP_EXP_W-1:0] recip_exp;

  mtr_recip #(
      .IN_W(ZF_CFG_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start_s1),
      .in_x(power_s1),
      .out_valid(recip_valid),
      .out_mant(recip_mant),
      .out_exp(recip_exp)
  );

  // PRODUCT AND ROUNDING
  reg                     prod_valid;
  reg [ALPHA_PROD_W-1:0] prod;
  reg [    RCP_EXP_W-1:0] prod_exp;
  reg [ALPHA_PROD_W-1:0] rounded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= recip_valid;
    end
  end

  always @(posedge clk) begin
    if (recip_valid) begin
      prod     <= {{RCP_MANT_W{1'b0}}, scaled_noise} * {{LS_W{1'b0}}, recip_mant};
      prod_exp <= recip_exp;
    end
  end

  // The product stays below 2^60, so adding the half never carries out.
  always @(*) begin
    rounded = (prod + (ONE << (6'd22 + {1'b0, prod_exp}))) >> (6'd23 + {1'b0, prod_exp});
  end

  always @(posedge clk) begin
    if (prod_valid) begin
      zf_alpha <= (rounded > ALPHA_MAX) ? {ZF_CFG_W{1'b1}} : rounded[ZF_CFG_W-1:0];
    end
  end

endmodule
