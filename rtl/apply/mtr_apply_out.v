// Sums of the tile rows per op type, with rounding, shift and saturation to 16-bit parts.

module mtr_apply_out #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sums,
    wide_en,
    wide_tile,
    wide_shift,
    narrow_shift,
    narrow_layers,
    narrow_x,
    wide_y
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SHIFT_W = 6;
  localparam LAYER_FIELD_W = 5;
  localparam ROW_GROUP = LAY / LANE_ANT;  // lanes per ADMM tile, rows per downlink antenna
  localparam PROD_W = COEF_W + SMP_W + 1;
  localparam SUM_W = PROD_W + 4;  // row sum of a tile
  localparam ACC_W = PROD_W + 6;  // 35, sum over four tiles
  localparam RND_W = ACC_W + 1;
  localparam WIDE_W = SUM_W + $clog2(ROW_GROUP);  // sum over a row group or a lane group
  localparam WIDE_RND_W = WIDE_W + 1;
  localparam SAT_MAX = (1 << (SMP_W - 1)) - 1;
  localparam [SHIFT_W-1:0] CLAMP = ACC_W;  // every larger shift also gives zero
  localparam [SHIFT_W-1:0] WIDE_CLAMP = WIDE_W[SHIFT_W-1:0];
  localparam [SMP_W-1:0] SAT_HI_OUT = SAT_MAX;
  localparam [SMP_W-1:0] SAT_LO_OUT = 1 << (SMP_W - 1);
  localparam signed [RND_W-1:0] SAT_HI = SAT_MAX;
  localparam signed [RND_W-1:0] SAT_LO = -SAT_MAX - 1;
  localparam signed [WIDE_RND_W-1:0] WIDE_SAT_HI = SAT_MAX;
  localparam signed [WIDE_RND_W-1:0] WIDE_SAT_LO = -SAT_MAX - 1;

  input wire clk;
  input wire rst_n;
  input wire [LANES*LAY*2*SUM_W-1:0] sums;  // stage 6, lane t row r at (t LAY + r) 2 SUM_W
  input wire wide_en;  // stage 5, a downlink or tile op
  input wire wide_tile;  // stage 5, a tile op
  input wire [SHIFT_W-1:0] wide_shift;  // stage 5
  input wire [SHIFT_W-1:0] narrow_shift;  // stage 6
  input wire [LAYER_FIELD_W-1:0] narrow_layers;  // stage 7
  output reg [LVEC_W-1:0] narrow_x;  // stage 9
  output reg [AVEC_W-1:0] wide_y;  // stage 7

  // WIDE CONTROL
  reg                   wide_en_s6;
  reg                   wide_tile_s6;
  reg  [   SHIFT_W-1:0] wide_shift_s6;
  reg  [WIDE_RND_W-1:0] wide_half_s6;

  wire [   SHIFT_W-1:0] wide_clamped = (wide_shift > WIDE_CLAMP) ? WIDE_CLAMP : wide_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_en_s6 <= 1'b0;
    end else begin
      wide_en_s6 <= wide_en;
    end
  end

  always @(posedge clk) begin
    wide_tile_s6 <= wide_tile;
    wide_shift_s6 <= wide_clamped;
    wide_half_s6  <= (wide_clamped == {SHIFT_W{1'b0}}) ? {WIDE_RND_W{1'b0}}
        : ({{(WIDE_RND_W - 1) {1'b0}}, 1'b1} << (wide_clamped - 1'b1));
  end

  // NARROW CONTROL
  reg  [      SHIFT_W-1:0] shift_s7;
  reg  [        RND_W-1:0] half_s7;
  reg  [      SHIFT_W-1:0] shift_s8;
  reg  [LAYER_FIELD_W-1:0] layers_s8;

  wire [      SHIFT_W-1:0] narrow_clamped = (narrow_shift > CLAMP) ? CLAMP : narrow_shift;

  always @(posedge clk) begin
    shift_s7 <= narrow_clamped;
    half_s7   <= (narrow_clamped == {SHIFT_W{1'b0}}) ? {RND_W{1'b0}}
        : ({{(RND_W - 1) {1'b0}}, 1'b1} << (narrow_clamped - 1'b1));
    shift_s8 <= shift_s7;
    layers_s8 <= narrow_layers;
  end

  genvar layer;
  genvar part;
  genvar index;
  genvar term;

  // NARROW, SUM OVER THE FOUR LANES
  generate
    for (layer = 0; layer < LAY; layer = layer + 1) begin : g_narrow
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam LSB = (2 * layer + part) * SUM_W;
        localparam LANE_STEP = LAY * 2 * SUM_W;
        localparam [LAYER_FIELD_W-1:0] LAYER_ID = layer;

        wire        [SUM_W-1:0] t0 = sums[0*LANE_STEP+LSB+:SUM_W];
        wire        [SUM_W-1:0] t1 = sums[1*LANE_STEP+LSB+:SUM_W];
        wire        [SUM_W-1:0] t2 = sums[2*LANE_STEP+LSB+:SUM_W];
        wire        [SUM_W-1:0] t3 = sums[3*LANE_STEP+LSB+:SUM_W];
        wire        [ACC_W-1:0] t0_ext = {{2{t0[SUM_W-1]}}, t0};
        wire        [ACC_W-1:0] t1_ext = {{2{t1[SUM_W-1]}}, t1};
        wire        [ACC_W-1:0] t2_ext = {{2{t2[SUM_W-1]}}, t2};
        wire        [ACC_W-1:0] t3_ext = {{2{t3[SUM_W-1]}}, t3};
        reg         [ACC_W-1:0] acc_s7;
        reg signed  [RND_W-1:0] rnd_s8;
        wire signed [RND_W-1:0] scaled_s8 = rnd_s8 >>> shift_s8;
        wire                    over_s8 = (scaled_s8 > SAT_HI);
        wire                    under_s8 = (scaled_s8 < SAT_LO);
        wire        [SMP_W-1:0] sat_s8;

        assign sat_s8 = over_s8 ? SAT_HI_OUT : under_s8 ? SAT_LO_OUT : scaled_s8[SMP_W-1:0];

        always @(posedge clk) begin
          acc_s7 <= (t0_ext + t1_ext) + (t2_ext + t3_ext);
          rnd_s8 <= {acc_s7[ACC_W-1], acc_s7} + half_s7;
          narrow_x[layer*CPX_W+part*SMP_W+:SMP_W] <= (LAYER_ID < layers_s8) ? sat_s8 : {SMP_W{1'b0}};
        end
      end
    end
  endgenerate

  // WIDE, SUM OVER A ROW GROUP OR A LANE GROUP
  // Output i is antenna i of a downlink op, taken from rows (i mod LANE_ANT) ROW_GROUP onwards
  // of lane i / LANE_ANT, or entry i mod LAY of ADMM tile i / LAY, taken from row i mod LAY of
  // lanes (i / LAY) ROW_GROUP onwards. At full size both are row i mod 16 of lane i / 16.
  generate
    for (index = 0; index < ANT; index = index + 1) begin : g_wide
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire        [ROW_GROUP*WIDE_RND_W-1:0] terms;
        reg signed  [          WIDE_RND_W-1:0] total;
        wire signed [          WIDE_RND_W-1:0] scaled = total >>> wide_shift_s6;
        wire                                   over = (scaled > WIDE_SAT_HI);
        wire                                   under = (scaled < WIDE_SAT_LO);
        integer                                step;

        for (term = 0; term < ROW_GROUP; term = term + 1) begin : g_term
          localparam DL_LANE = index / LANE_ANT;
          localparam DL_ROW = (index % LANE_ANT) * ROW_GROUP + term;
          localparam TILE_LANE = (index / LAY) * ROW_GROUP + term;
          localparam TILE_ROW = index % LAY;
          localparam DL_LSB = ((DL_LANE * LAY + DL_ROW) * 2 + part) * SUM_W;
          localparam TILE_LSB = ((TILE_LANE * LAY + TILE_ROW) * 2 + part) * SUM_W;

          wire [SUM_W-1:0] pick = wide_tile_s6 ? sums[TILE_LSB+:SUM_W] : sums[DL_LSB+:SUM_W];

          assign terms[term*WIDE_RND_W+:WIDE_RND_W] = {
            {(WIDE_RND_W - SUM_W) {pick[SUM_W-1]}}, pick
          };
        end

        always @(*) begin
          total = wide_half_s6;
          for (step = 0; step < ROW_GROUP; step = step + 1) begin
            total = total + terms[step*WIDE_RND_W+:WIDE_RND_W];
          end
        end

        always @(posedge clk) begin
          if (wide_en_s6) begin
            wide_y[index*CPX_W+part*SMP_W+:SMP_W] <= over ? SAT_HI_OUT : under ? SAT_LO_OUT
                : scaled[SMP_W-1:0];
          end
        end
      end
    end
  endgenerate

endmodule
