// ZF power normalization: gain mantissa, record shift and quantizer shifts of a group.

module mtr_filt_gain #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    gain_start,
    gain_tag,
    gain_norm,
    gain_norm_shift,
    gain_power,
    gain_flen,
    gain_done,
    gain_done_tag,
    gain_mant,
    gain_shift,
    gain_z,
    gain_fshift
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NF_W = 54;
  localparam NF_EXP_W = $clog2(NF_W);
  localparam PW_EXP_W = $clog2(ZF_CFG_W);
  localparam NSH_W = 6;
  localparam FLEN_W = 6;
  localparam MANT_W = 24;
  localparam SQRT_W = MANT_W + 1;  // sqrt(P) mantissa, up to 2^24
  localparam GM_W = 25;
  localparam GLEN_W = 5;
  localparam SP_W = ZF_CFG_W + MANT_W;  // P times its inverse root
  localparam SG_W = SQRT_W + MANT_W;
  localparam SUM_W = 10;  // signed exponent arithmetic
  localparam [SP_W-1:0] SP_ONE = 1;
  localparam [SG_W-1:0] SG_HALF = 1 << (MANT_W - 2);

  input wire clk;
  input wire rst_n;

  // PRODUCT DONE
  input wire gain_start;
  input wire gain_tag;  // product buffer half
  input wire [NF_W-1:0] gain_norm;
  input wire [NSH_W-1:0] gain_norm_shift;
  input wire [ZF_CFG_W-1:0] gain_power;
  input wire [FLEN_W-1:0] gain_flen;

  // RESULT
  output reg gain_done;
  output reg gain_done_tag;
  output reg [GM_W-1:0] gain_mant;
  output reg [5:0] gain_shift;
  output reg signed [6:0] gain_z;
  output reg [FLEN_W-1:0] gain_fshift;

  // INVERSE SQUARE ROOTS
  // Both roots start together and leave together, so one valid serves.
  // verilator lint_off UNUSEDSIGNAL
  wire norm_root_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [MANT_W-1:0] norm_root_mant;
  wire [NF_EXP_W-1:0] norm_root_exp;
  wire power_root_valid;
  wire [MANT_W-1:0] power_root_mant;
  wire [PW_EXP_W-1:0] power_root_exp;

  mtr_rsqrt #(
      .IN_W(NF_W)
  ) u_norm_root (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gain_start),
      .in_x(gain_norm),
      .out_valid(norm_root_valid),
      .out_mant(norm_root_mant),
      .out_exp(norm_root_exp)
  );

  mtr_rsqrt #(
      .IN_W(ZF_CFG_W)
  ) u_power_root (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gain_start),
      .in_x(gain_power),
      .out_valid(power_root_valid),
      .out_mant(power_root_mant),
      .out_exp(power_root_exp)
  );

  // GROUP FIELDS
  // The next group cannot finish its product inside the root latency, so the
  // fields are held in one register.
  reg tag_q;
  reg [ZF_CFG_W-1:0] power_q;
  reg [NSH_W-1:0] norm_shift_q;
  reg [FLEN_W-1:0] flen_q;

  always @(posedge clk) begin
    if (gain_start) begin
      tag_q <= gain_tag;
      power_q <= gain_power;
      norm_shift_q <= gain_norm_shift;
      flen_q <= gain_flen;
    end
  end

  // SQRT OF P
  reg sqrt_valid;
  reg [SQRT_W-1:0] sqrt_mant;
  reg [MANT_W-1:0] norm_mant_s1;
  reg [NF_EXP_W-1:0] norm_exp_s1;
  reg [PW_EXP_W-1:0] power_exp_s1;
  // verilator lint_off UNUSEDSIGNAL
  // Rounding leaves at most 25 bits.
  reg [SP_W-1:0] sqrt_wide;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    sqrt_wide = {{MANT_W{1'b0}}, power_q} * {{ZF_CFG_W{1'b0}}, power_root_mant};
    if (power_root_exp != {PW_EXP_W{1'b0}}) begin
      sqrt_wide = (sqrt_wide + (SP_ONE << ({power_root_exp, 1'b0} - 1'b1))) >> {power_root_exp, 1'b0};
    end
  end

  always @(posedge clk) begin
    if (power_root_valid) begin
      sqrt_mant <= sqrt_wide[SQRT_W-1:0];
      norm_mant_s1 <= norm_root_mant;
      norm_exp_s1 <= norm_root_exp;
      power_exp_s1 <= power_root_exp;
    end
  end

  // GAIN MANTISSA
  reg gm_valid;
  reg [GM_W-1:0] gm;
  reg [NF_EXP_W-1:0] norm_exp_s2;
  reg [PW_EXP_W-1:0] power_exp_s2;
  // verilator lint_off UNUSEDSIGNAL
  reg [SG_W-1:0] gm_wide;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    gm_wide = ({{MANT_W{1'b0}}, sqrt_mant} * {{SQRT_W{1'b0}}, norm_mant_s1} + SG_HALF) >> (MANT_W - 1);
  end

  always @(posedge clk) begin
    if (sqrt_valid) begin
      gm <= gm_wide[GM_W-1:0];
      norm_exp_s2 <= norm_exp_s1;
      power_exp_s2 <= power_exp_s1;
    end
  end

  // SHIFTS
  function [GLEN_W-1:0] gain_length;
    input [GM_W-1:0] value;
    integer b;
    begin
      gain_length = {GLEN_W{1'b0}};
      for (b = 0; b < GM_W; b = b + 1) begin
        if (value[b]) begin
          gain_length = b[GLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  wire signed [SUM_W-1:0] q_diff = $signed({{(SUM_W - NF_EXP_W) {1'b0}}, norm_exp_s2}) -
      $signed({{(SUM_W - PW_EXP_W) {1'b0}}, power_exp_s2});
  wire signed [SUM_W-1:0] norm_shift_s = $signed({{(SUM_W - NSH_W) {1'b0}}, norm_shift_q});
  wire signed [SUM_W-1:0] flen_s = $signed({{(SUM_W - FLEN_W) {1'b0}}, flen_q});
  wire signed [SUM_W-1:0] glen_s = $signed({{(SUM_W - GLEN_W) {1'b0}}, gain_length(gm)});
  wire signed [SUM_W-1:0] fshift_s = (flen_s > 10'sd23) ? flen_s - 10'sd23 : 10'sd0;
  wire signed [SUM_W-1:0] shift_raw = 10'sd46 - flen_s - glen_s + q_diff + norm_shift_s;
  wire signed [SUM_W-1:0] shift_s = (shift_raw < 0) ? 10'sd0 : (shift_raw > 10'sd63) ? 10'sd63 : shift_raw;
  wire signed [SUM_W-1:0] z_raw = shift_s + fshift_s - q_diff - norm_shift_s - 10'sd35;
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] z_s = (z_raw < -10'sd52) ? -10'sd52 : (z_raw > 10'sd12) ? 10'sd12 : z_raw;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (gm_valid) begin
      gain_mant <= gm;
      gain_shift <= shift_s[5:0];
      gain_z <= z_s[6:0];
      gain_fshift <= fshift_s[FLEN_W-1:0];
      gain_done_tag <= tag_q;
    end
  end

  // VALID PIPE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqrt_valid <= 1'b0;
      gm_valid <= 1'b0;
      gain_done <= 1'b0;
    end else begin
      sqrt_valid <= power_root_valid;
      gm_valid <= sqrt_valid;
      gain_done <= gm_valid;
    end
  end

endmodule
