// Coefficient quantizer of the output stage: MMSE shift or ZF gain, four coefficients per cycle.

module mtr_filt_quant #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    quant_in,
    quant_mmse_z,
    quant_zf,
    quant_zf_fshift,
    quant_zf_gain,
    quant_zf_z,
    quant_chunk
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;
  localparam PROD_W = ENT_W + SMP_W + 1;
  localparam F_W = PROD_W + 4;
  localparam FWORD_W = 4 * 2 * F_W;
  localparam CHUNK_W = 4 * COEF_CPX_W;
  localparam FLEN_W = 6;
  localparam FR_W = 25;  // F after the ZF pre-shift, |Fr| <= 2^23
  localparam GM_W = 25;
  localparam ZP_W = FR_W + GM_W;  // Fr times the gain
  localparam ZQ_W = ZP_W + 13;  // room for a left shift of 12
  localparam FR_WIDE_W = F_W + 1;
  localparam [F_W+12:0] ONE_Q = 1;
  localparam [F_W+12:0] MAX_Q = 2047;
  localparam [F_W+12:0] MIN_Q = {{(F_W + 2) {1'b1}}, 11'd0};
  localparam [ZQ_W-1:0] ZONE = 1;
  localparam [ZQ_W-1:0] ZMAX = 2047;
  localparam [ZQ_W-1:0] ZMIN = {{(ZQ_W - 11) {1'b1}}, 11'd0};
  localparam [FR_WIDE_W-1:0] FR_ONE = 1;

  input wire clk;
  input wire [FWORD_W-1:0] quant_in;  // four F entries {Q, I}
  input wire signed [6:0] quant_mmse_z;
  input wire quant_zf;
  input wire [FLEN_W-1:0] quant_zf_fshift;
  input wire [GM_W-1:0] quant_zf_gain;
  input wire signed [6:0] quant_zf_z;
  output reg [CHUNK_W-1:0] quant_chunk;  // three cycles after quant_in

  integer n;

  // MMSE
  function [COEF_W-1:0] quantize;
    input [F_W-1:0] value;
    input signed [6:0] z;
    reg signed [F_W+12:0] wide;
    reg signed [6:0] right;
    begin
      if (z >= 0) begin
        wide = $signed({{13{value[F_W-1]}}, value}) <<< z;
      end else begin
        right = -z;
        wide = ($signed({{13{value[F_W-1]}}, value}) + $signed(ONE_Q << (right - 7'sd1))) >>> right;
      end
      if (wide > $signed(MAX_Q)) begin
        quantize = 12'h7ff;
      end else if (wide < $signed(MIN_Q)) begin
        quantize = 12'h800;
      end else begin
        quantize = wide[COEF_W-1:0];
      end
    end
  endfunction

  // ZF PRE-SHIFT
  // verilator lint_off UNUSEDSIGNAL
  // sF leaves at most 25 bits of the 46-bit sum.
  function [FR_W-1:0] pre_shift;
    input [F_W-1:0] value;
    input [FLEN_W-1:0] shift;
    reg [FR_WIDE_W-1:0] wide;
    begin
      wide = {value[F_W-1], value};
      if (shift != {FLEN_W{1'b0}}) begin
        wide = $signed(wide + (FR_ONE << (shift - 1'b1))) >>> shift;
      end
      pre_shift = wide[FR_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ZF QUANTIZATION
  function [COEF_W-1:0] zf_quantize;
    input [ZP_W-1:0] value;
    input signed [6:0] z;
    reg signed [ZQ_W-1:0] wide;
    reg signed [6:0] right;
    begin
      if (z >= 0) begin
        wide = $signed({{13{value[ZP_W-1]}}, value}) <<< z;
      end else begin
        right = -z;
        wide = ($signed({{13{value[ZP_W-1]}}, value}) + $signed(ZONE << (right - 7'sd1))) >>> right;
      end
      if (wide > $signed(ZMAX)) begin
        zf_quantize = 12'h7ff;
      end else if (wide < $signed(ZMIN)) begin
        zf_quantize = 12'h800;
      end else begin
        zf_quantize = wide[COEF_W-1:0];
      end
    end
  endfunction

  // STAGE 1
  reg [COEF_W-1:0] mmse_s1[0:7];
  reg [FR_W-1:0] fr_s1[0:7];

  always @(posedge clk) begin
    for (n = 0; n < 8; n = n + 1) begin
      mmse_s1[n] <= quantize(quant_in[n*F_W+:F_W], quant_mmse_z);
      fr_s1[n] <= quant_zf ? pre_shift(quant_in[n*F_W+:F_W], quant_zf_fshift) : {FR_W{1'b0}};
    end
  end

  // STAGE 2
  reg [COEF_W-1:0] mmse_s2[0:7];
  reg [ZP_W-1:0] zp_s2[0:7];

  always @(posedge clk) begin
    for (n = 0; n < 8; n = n + 1) begin
      mmse_s2[n] <= mmse_s1[n];
      zp_s2[n] <= $signed(fr_s1[n]) * $signed({1'b0, quant_zf_gain});
    end
  end

  // STAGE 3
  always @(posedge clk) begin
    for (n = 0; n < 8; n = n + 1) begin
      quant_chunk[n*COEF_W+:COEF_W] <= quant_zf ? zf_quantize(zp_s2[n], quant_zf_z) : mmse_s2[n];
    end
  end

endmodule
