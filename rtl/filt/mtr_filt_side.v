// ADMM side slot: A^-1 quantized to 12-bit tile coefficients while the product stage reads its rows.

module mtr_filt_side #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    side_start,
    side_half,
    side_b,
    side_read,
    side_row,
    side_rowdata,
    side_rd_half,
    side_rd_word,
    side_rd_data,
    side_rd_tshift
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;
  localparam ENT_C = 2 * ENT_W;
  localparam EXP_W = 8;
  localparam IDX_W = LAY_IDX_W;
  localparam SUM_W = 10;
  localparam TLEN_W = 5;
  localparam SIDE_W = LAY * LAY * COEF_CPX_W;
  localparam SLOT_BITS = TREC_WORDS * CMEM_W;
  localparam WORD_IDX_W = (TREC_WORDS > 1) ? $clog2(TREC_WORDS) : 1;
  localparam QW_W = ENT_W + 13;  // room for a left shift of 12
  localparam TAP_W = IDX_W + 2;
  localparam integer TAPS_HALF_I = LAY;
  localparam integer TAPS_END_I = 2 * LAY;
  localparam [TAP_W-1:0] TAPS_HALF = TAPS_HALF_I[TAP_W-1:0];
  localparam [TAP_W-1:0] TAPS_END = TAPS_END_I[TAP_W-1:0];
  localparam [QW_W-1:0] Q_ONE = 1;
  localparam [QW_W-1:0] Q_MAX = 2047;
  localparam [QW_W-1:0] Q_MIN = {{(QW_W - 11) {1'b1}}, 11'd0};

  input wire clk;
  input wire rst_n;

  // GROUP
  input wire side_start;  // product start of the group
  input wire side_half;
  input wire signed [EXP_W-1:0] side_b;  // A^-1 = U x 2^b

  // U ROWS AS THE PRODUCT STAGE READS THEM
  input wire side_read;
  input wire [IDX_W-1:0] side_row;
  input wire [LAY*ENT_C-1:0] side_rowdata;

  // SLOT WORDS
  input wire side_rd_half;
  input wire [WORD_IDX_W-1:0] side_rd_word;
  output wire [CMEM_W-1:0] side_rd_data;
  output wire [5:0] side_rd_tshift;

  integer n;
  genvar gh;
  genvar gr;
  genvar gc;

  // SWEEPS
  // The first pass over the rows finds bT, the second quantizes.
  reg half;
  reg [TAP_W-1:0] taps;
  reg sweep_a;
  reg valid_a;
  reg [IDX_W-1:0] row_a;
  reg [LAY*ENT_C-1:0] data_a;
  reg valid_b;
  reg [IDX_W-1:0] row_b;
  reg [LAY*ENT_C-1:0] data_b;
  reg or_b;
  reg valid_c;
  reg [IDX_W-1:0] row_c;
  reg [LAY*ENT_C-1:0] data_c;
  reg [ENT_W-1:0] or_acc;
  reg [5:0] tshift_q;
  reg signed [6:0] zt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half <= 1'b0;
      taps <= {TAP_W{1'b0}};
      valid_a <= 1'b0;
      sweep_a <= 1'b0;
      valid_b <= 1'b0;
      or_b <= 1'b0;
      valid_c <= 1'b0;
    end else begin
      if (side_start) begin
        half <= side_half;
        taps <= {TAP_W{1'b0}};
      end else if (side_read && (taps < TAPS_END)) begin
        taps <= taps + 1'b1;
      end
      valid_a <= side_read && !side_start && (taps < TAPS_END);
      sweep_a <= (taps >= TAPS_HALF);
      or_b <= valid_a && !sweep_a;
      valid_b <= valid_a && sweep_a;
      valid_c <= valid_b;
    end
  end

  always @(posedge clk) begin
    row_a  <= side_row;
    data_a <= side_rowdata;
    row_b  <= row_a;
    data_b <= data_a;
    row_c  <= row_b;
    data_c <= data_b;
  end

  // LARGEST PART OF THE UPPER TRIANGLE
  function [ENT_W-1:0] magnitude;
    input [ENT_W-1:0] value;
    begin
      magnitude = value[ENT_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  reg [ENT_W-1:0] row_or;

  always @(*) begin
    row_or = {ENT_W{1'b0}};
    for (n = 0; n < LAY; n = n + 1) begin
      if (n >= row_b) begin
        row_or = row_or | magnitude(data_b[n*ENT_C+:ENT_W]) | magnitude(data_b[n*ENT_C+ENT_W+:ENT_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_acc <= {ENT_W{1'b0}};
    end else if (side_start) begin
      or_acc <= {ENT_W{1'b0}};
    end else if (or_b) begin
      or_acc <= or_acc | row_or;
    end
  end

  // TILE SHIFT
  function [TLEN_W-1:0] or_length;
    input [ENT_W-1:0] value;
    integer b;
    begin
      or_length = {TLEN_W{1'b0}};
      for (b = 0; b < ENT_W; b = b + 1) begin
        if (value[b]) begin
          or_length = b[TLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  wire signed [SUM_W-1:0] b_s = {{(SUM_W - EXP_W) {side_b[EXP_W-1]}}, side_b};
  wire signed [SUM_W-1:0] blen_s = $signed({{(SUM_W - TLEN_W) {1'b0}}, or_length(or_acc)});
  wire signed [SUM_W-1:0] tshift_raw = 10'sd11 - blen_s - b_s;
  wire signed [SUM_W-1:0] tshift_s = (tshift_raw < 0) ? 10'sd0 : (tshift_raw > 10'sd63) ? 10'sd63 : tshift_raw;
  wire signed [SUM_W-1:0] zt_raw = tshift_s + b_s;
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] zt_s = (zt_raw < -10'sd46) ? -10'sd46 : (zt_raw > 10'sd12) ? 10'sd12 : zt_raw;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    tshift_q <= tshift_s[5:0];
    zt_q <= zt_s[6:0];
  end

  // QUANTIZATION
  function [COEF_W-1:0] tile_quantize;
    input [ENT_W-1:0] value;
    input signed [6:0] z;
    reg signed [QW_W-1:0] wide;
    reg signed [6:0] right;
    begin
      if (z >= 0) begin
        wide = $signed({{13{value[ENT_W-1]}}, value}) <<< z;
      end else begin
        right = -z;
        wide = ($signed({{13{value[ENT_W-1]}}, value}) + $signed(Q_ONE << (right - 7'sd1))) >>> right;
      end
      if (wide > $signed(Q_MAX)) begin
        tile_quantize = 12'h7ff;
      end else if (wide < $signed(Q_MIN)) begin
        tile_quantize = 12'h800;
      end else begin
        tile_quantize = wide[COEF_W-1:0];
      end
    end
  endfunction

  // Mirror entries negate the imaginary part, and -(-2048) is held at 2047.
  function [COEF_W-1:0] negate_im;
    input [COEF_W-1:0] value;
    begin
      negate_im = (value == 12'h800) ? 12'h7ff : (~value + 1'b1);
    end
  endfunction

  reg [COEF_CPX_W-1:0] quant_c[0:LAY-1];

  always @(*) begin
    for (n = 0; n < LAY; n = n + 1) begin
      quant_c[n] = {
        tile_quantize(data_c[n*ENT_C+ENT_W+:ENT_W], zt_q), tile_quantize(data_c[n*ENT_C+:ENT_W], zt_q)
      };
    end
  end

  // SLOT BUFFERS, one per product buffer half
  reg [5:0] tshift_half[0:1];
  wire [SIDE_W-1:0] side_flat[0:1];

  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
      for (gr = 0; gr < LAY; gr = gr + 1) begin : g_row
        for (gc = 0; gc < LAY; gc = gc + 1) begin : g_col
          reg [COEF_CPX_W-1:0] entry;
          always @(posedge clk) begin
            if (valid_c && (half == gh)) begin
              if (gc >= gr && row_c == gr) begin
                entry <= quant_c[gc];
              end else if (gc < gr && row_c == gc) begin
                entry <= {negate_im(quant_c[gr][COEF_CPX_W-1:COEF_W]), quant_c[gr][COEF_W-1:0]};
              end
            end
          end
          assign side_flat[gh][(gr*LAY+gc)*COEF_CPX_W+:COEF_CPX_W] = entry;
        end
      end
      always @(posedge clk) begin
        if (valid_c && (half == gh)) begin
          tshift_half[gh] <= tshift_q;
        end
      end
    end
  endgenerate

  // READ
  reg [SLOT_BITS-1:0] slot_bits;

  always @(*) begin
    slot_bits = {SLOT_BITS{1'b0}};
    slot_bits[SIDE_W-1:0] = side_flat[side_rd_half];
  end

  assign side_rd_data   = slot_bits[side_rd_word*CMEM_W+:CMEM_W];
  assign side_rd_tshift = tshift_half[side_rd_half];

endmodule
