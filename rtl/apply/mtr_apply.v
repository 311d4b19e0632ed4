// Apply array of four tiles with coefficient prefetch, run as 16 x 64 for uplink detection.

module mtr_apply #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sch_ap_pf_valid,
    sch_ap_pf_tenant,
    sch_ap_pf_addr,
    ap_sch_pf_ready,
    ap_sch_pf_done,
    ap_sch_pf_fault,
    sch_ap_op_valid,
    sch_ap_op_meta,
    sch_ap_pf_drop,
    io_ap_vec,
    ap_cm_rd_valid,
    ap_cm_rd_tenant,
    ap_cm_rd_addr,
    cm_ap_rd_valid,
    cm_ap_rd_data,
    cm_ap_rd_fault,
    ap_dm_hdr_valid,
    ap_dm_hdr,
    ap_dm_hdr_tenant,
    ap_dm_valid,
    ap_dm_meta,
    ap_dm_x
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SHIFT_W = 6;
  localparam WORD_W = $clog2(REC_WORDS);
  localparam PROD_W = COEF_W + SMP_W + 1;
  localparam TILE_W = PROD_W + 4;  // tile partial sum
  localparam ACC_W = PROD_W + 6;  // 35, sum over four tiles
  localparam RND_W = ACC_W + 1;
  localparam SHIFT_MAX = ACC_W;  // every larger shift also gives zero
  localparam SAT_MAX = (1 << (SMP_W - 1)) - 1;
  localparam LAYER_FIELD_W = 5;
  localparam [WORD_W-1:0] LAST_WORD = REC_WORDS[WORD_W-1:0] - 1'b1;
  localparam [SHIFT_W-1:0] SHIFT_CLAMP = SHIFT_MAX;
  localparam signed [RND_W-1:0] SAT_HI = SAT_MAX;
  localparam signed [RND_W-1:0] SAT_LO = -SAT_MAX - 1;
  localparam [SMP_W-1:0] SAT_HI_OUT = SAT_MAX;
  localparam [SMP_W-1:0] SAT_LO_OUT = 1 << (SMP_W - 1);
  localparam META_STAGES = 8;  // issue to ap_dm_valid is one more

  input wire clk;
  input wire rst_n;

  // PREFETCH
  input wire sch_ap_pf_valid;
  input wire [TEN_W-1:0] sch_ap_pf_tenant;
  input wire [CMEM_AW-1:0] sch_ap_pf_addr;
  output wire ap_sch_pf_ready;
  output reg ap_sch_pf_done;
  output reg ap_sch_pf_fault;

  // OPS
  input wire sch_ap_op_valid;
  input wire [OPM_W-1:0] sch_ap_op_meta;
  input wire sch_ap_pf_drop;  // the loaded record is abandoned
  input wire [AVEC_W-1:0] io_ap_vec;

  // CMEM READ
  output wire ap_cm_rd_valid;
  output wire [TEN_W-1:0] ap_cm_rd_tenant;
  output wire [CMEM_AW-1:0] ap_cm_rd_addr;
  input wire cm_ap_rd_valid;
  input wire [CMEM_W-1:0] cm_ap_rd_data;
  input wire cm_ap_rd_fault;

  // TO DEMAP
  output reg ap_dm_hdr_valid;
  output reg [CMEM_W-1:0] ap_dm_hdr;
  output reg [TEN_W-1:0] ap_dm_hdr_tenant;
  output reg ap_dm_valid;
  output reg [OPM_W-1:0] ap_dm_meta;
  output reg [LVEC_W-1:0] ap_dm_x;

  // PREFETCH CONTROL
  reg                pf_busy;
  reg                rd_active;
  reg  [ WORD_W-1:0] rd_count;
  reg  [CMEM_AW-1:0] rd_addr;
  reg  [  TEN_W-1:0] rd_tenant;
  reg  [ WORD_W-1:0] ret_count;
  reg                ret_fault;
  reg                shadow_full;

  wire               pf_accept = sch_ap_pf_valid && ap_sch_pf_ready;
  wire               ret_valid = cm_ap_rd_valid && pf_busy;
  wire               ret_last = ret_valid && (ret_count == LAST_WORD);
  wire               ret_header = ret_valid && (ret_count == {WORD_W{1'b0}});
  wire               swap_s1;

  assign ap_sch_pf_ready = !pf_busy && !shadow_full;
  assign ap_cm_rd_valid  = rd_active;
  assign ap_cm_rd_tenant = rd_tenant;
  assign ap_cm_rd_addr   = rd_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy         <= 1'b0;
      rd_active       <= 1'b0;
      rd_count        <= {WORD_W{1'b0}};
      rd_addr         <= {CMEM_AW{1'b0}};
      rd_tenant       <= {TEN_W{1'b0}};
      ret_count       <= {WORD_W{1'b0}};
      ret_fault       <= 1'b0;
      shadow_full     <= 1'b0;
      ap_sch_pf_done  <= 1'b0;
      ap_sch_pf_fault <= 1'b0;
    end else begin
      ap_sch_pf_done  <= ret_last;
      ap_sch_pf_fault <= ret_last && (ret_fault || cm_ap_rd_fault);

      if (pf_accept) begin
        pf_busy   <= 1'b1;
        rd_active <= 1'b1;
        rd_count  <= {WORD_W{1'b0}};
        rd_addr   <= sch_ap_pf_addr;
        rd_tenant <= sch_ap_pf_tenant;
        ret_count <= {WORD_W{1'b0}};
        ret_fault <= 1'b0;
      end else begin
        if (rd_active) begin
          rd_count <= rd_count + 1'b1;
          rd_addr  <= rd_addr + 1'b1;
          if (rd_count == LAST_WORD) begin
            rd_active <= 1'b0;
          end
        end
        if (ret_valid) begin
          ret_count <= ret_count + 1'b1;
          ret_fault <= ret_fault || cm_ap_rd_fault;
        end
        if (ret_last) begin
          pf_busy <= 1'b0;
        end
      end

      if (ret_last) begin
        shadow_full <= 1'b1;
      end else if (swap_s1 || sch_ap_pf_drop) begin
        shadow_full <= 1'b0;
      end
    end
  end

  // HEADER TO DEMAP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_dm_hdr_valid <= 1'b0;
    end else begin
      ap_dm_hdr_valid <= ret_header;
    end
  end

  always @(posedge clk) begin
    if (ret_header) begin
      ap_dm_hdr        <= cm_ap_rd_data;
      ap_dm_hdr_tenant <= rd_tenant;
    end
  end

  // COEFFICIENT SETS
  reg [COEF_SET_W-1:0] coef_shadow;
  reg [COEF_SET_W-1:0] coef_active;
  reg [   SHIFT_W-1:0] shift_shadow;
  reg [   SHIFT_W-1:0] shift_active;

  genvar word;
  generate
    for (word = 0; word < REC_CWORDS; word = word + 1) begin : g_word
      localparam [WORD_W-1:0] WORD_INDEX = word + 1;

      always @(posedge clk) begin
        if (ret_valid && (ret_count == WORD_INDEX)) begin
          coef_shadow[word*CMEM_W+:CMEM_W] <= cm_ap_rd_data;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ret_header) begin
      shift_shadow <= cm_ap_rd_data[HD_SHIFT_LSB+:SHIFT_W];
    end
    if (swap_s1) begin
      coef_active  <= coef_shadow;
      shift_active <= shift_shadow;
    end
  end

  // OP PIPELINE
  // Stage n holds the op issued n cycles earlier. The vector arrives at stage 2, so the swap
  // is made at stage 1 for the first op to meet the new set at the multipliers.
  reg     [META_STAGES:1] op_valid;
  reg     [    OPM_W-1:0] op_meta  [1:META_STAGES];
  reg     [  SHIFT_W-1:0] op_shift [3:META_STAGES];
  integer                 stage;

  assign swap_s1 = op_valid[1] && op_meta[1][OPM_FIRST_BIT] && shadow_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= {META_STAGES{1'b0}};
    end else begin
      op_valid <= {op_valid[META_STAGES-1:1], sch_ap_op_valid};
    end
  end

  always @(posedge clk) begin
    op_meta[1] <= sch_ap_op_meta;
    for (stage = 2; stage <= META_STAGES; stage = stage + 1) begin
      op_meta[stage] <= op_meta[stage-1];
    end
    op_shift[3] <= shift_active;
    for (stage = 4; stage <= META_STAGES; stage = stage + 1) begin
      op_shift[stage] <= op_shift[stage-1];
    end
  end

  // TILES
  // Tile t takes antenna lane t, antennas LANE_ANT t to LANE_ANT t + LANE_ANT - 1 of every layer.
  wire [LAY*2*TILE_W-1:0] tile_sum_s6[0:LANES-1];

  genvar tile;
  genvar layer;
  genvar col;
  generate
    for (tile = 0; tile < LANES; tile = tile + 1) begin : g_tile
      wire [LAY*LANE_ANT*COEF_CPX_W-1:0] tile_coef;

      for (layer = 0; layer < LAY; layer = layer + 1) begin : g_layer
        for (col = 0; col < LANE_ANT; col = col + 1) begin : g_col
          assign tile_coef[(layer*LANE_ANT+col)*COEF_CPX_W+:COEF_CPX_W] =
              coef_active[(layer*ANT+tile*LANE_ANT+col)*COEF_CPX_W+:COEF_CPX_W];
        end
      end

      mtr_apply_tile #(
          .ANT(ANT),
          .LAY(LAY),
          .TEN(TEN)
      ) u_tile (
          .clk(clk),
          .rst_n(rst_n),
          .pre_valid(op_valid[1]),
          .in_valid(op_valid[2]),
          .coef(tile_coef),
          .vec(io_ap_vec[tile*LANE_W+:LANE_W]),
          .sum(tile_sum_s6[tile])
      );
    end
  endgenerate

  // CROSS-TILE SUM, ROUNDING AND SATURATION
  // Tile sums stay apart up to here, so a mode without the cross-tile sum can take them directly.
  wire [LAYER_FIELD_W-1:0] layers_s8 = op_meta[8][OPM_LAY_LSB+:LAYER_FIELD_W];
  wire [SHIFT_W-1:0] shift_s7 = (op_shift[7] > SHIFT_CLAMP) ? SHIFT_CLAMP : op_shift[7];
  wire [SHIFT_W-1:0] shift_s8 = (op_shift[8] > SHIFT_CLAMP) ? SHIFT_CLAMP : op_shift[8];
  wire [        RND_W-1:0] half_s7 = (shift_s7 == {SHIFT_W{1'b0}}) ?
      {RND_W{1'b0}} : ({{(RND_W - 1) {1'b0}}, 1'b1} << (shift_s7 - 1'b1));

  genvar part;
  generate
    for (layer = 0; layer < LAY; layer = layer + 1) begin : g_out
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam LSB = (2 * layer + part) * TILE_W;
        localparam [LAYER_FIELD_W-1:0] LAYER_ID = layer;

        wire        [TILE_W-1:0] t0 = tile_sum_s6[0][LSB+:TILE_W];
        wire        [TILE_W-1:0] t1 = tile_sum_s6[1][LSB+:TILE_W];
        wire        [TILE_W-1:0] t2 = tile_sum_s6[2][LSB+:TILE_W];
        wire        [TILE_W-1:0] t3 = tile_sum_s6[3][LSB+:TILE_W];
        wire        [ ACC_W-1:0] t0_ext = {{2{t0[TILE_W-1]}}, t0};
        wire        [ ACC_W-1:0] t1_ext = {{2{t1[TILE_W-1]}}, t1};
        wire        [ ACC_W-1:0] t2_ext = {{2{t2[TILE_W-1]}}, t2};
        wire        [ ACC_W-1:0] t3_ext = {{2{t3[TILE_W-1]}}, t3};
        reg         [ ACC_W-1:0] acc_s7;
        reg signed  [ RND_W-1:0] rnd_s8;
        wire signed [ RND_W-1:0] scaled_s8 = rnd_s8 >>> shift_s8;
        wire                     over_s8 = (scaled_s8 > SAT_HI);
        wire                     under_s8 = (scaled_s8 < SAT_LO);
        wire        [ SMP_W-1:0] sat_s8;

        assign sat_s8 = over_s8 ? SAT_HI_OUT : under_s8 ? SAT_LO_OUT : scaled_s8[SMP_W-1:0];

        always @(posedge clk) begin
          acc_s7 <= (t0_ext + t1_ext) + (t2_ext + t3_ext);
          rnd_s8 <= {acc_s7[ACC_W-1], acc_s7} + half_s7;
          ap_dm_x[layer*CPX_W+part*SMP_W+:SMP_W] <= (LAYER_ID < layers_s8) ? sat_s8 : {SMP_W{1'b0}};
        end
      end
    end
  endgenerate

  // OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_dm_valid <= 1'b0;
    end else begin
      ap_dm_valid <= op_valid[8];
    end
  end

  always @(posedge clk) begin
    ap_dm_meta <= op_meta[8];
  end

endmodule
