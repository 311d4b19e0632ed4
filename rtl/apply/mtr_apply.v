// Apply array of four tiles with coefficient prefetch, for uplink, downlink and ADMM tile ops.

module mtr_apply #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sch_ap_pf_valid,
    sch_ap_pf_tenant,
    sch_ap_pf_job_start,
    sch_ap_pf_ul,
    sch_ap_pf_addr,
    sch_ap_pf_aslot,
    ap_sch_pf_ready,
    ap_sch_pf_tready,
    ap_sch_pf_done,
    ap_sch_pf_fault,
    ap_sch_pf_kind,
    sch_ap_pf_drop,
    sch_ap_op_valid,
    sch_ap_op_meta,
    io_ap_vec,
    io_ap_lvec,
    adm_ap_tile_valid,
    adm_ap_tile_first,
    adm_ap_tile_tag,
    adm_ap_u,
    ap_cm_rd_valid,
    ap_cm_rd_tenant,
    ap_cm_rd_addr,
    cm_ap_rd_valid,
    cm_ap_rd_data,
    cm_ap_rd_fault,
    ap_dm_hdr_valid,
    ap_dm_hdr,
    ap_dm_hdr_tenant,
    ap_dm_hdr_aslot,
    ap_dm_hdr_job_start,
    ap_dm_hdr_ul,
    ap_dm_valid,
    ap_dm_meta,
    ap_dm_x,
    ap_dm_busy_next,
    ap_dl_valid,
    ap_dl_meta,
    ap_dl_job_start,
    ap_dl_y,
    ap_adm_valid,
    ap_adm_tag,
    ap_adm_x
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SHIFT_W = 6;
  localparam KIND_W = 2;
  localparam PATH_W = 2;
  localparam LAYER_FIELD_W = 5;
  localparam WORD_W = $clog2(REC_WORDS + TREC_WORDS);
  localparam ROW_GROUP = LAY / LANE_ANT;  // lanes per ADMM tile, rows per downlink antenna
  localparam TILE_SET_W = LAY * LANE_ANT * COEF_CPX_W;
  localparam TROW_W = LAY * COEF_CPX_W;  // one row of the tile set
  localparam PROD_W = COEF_W + SMP_W + 1;
  localparam SUM_W = PROD_W + 4;  // row sum of a tile
  localparam STAGES = 8;  // issue to ap_dm_valid is one more

  input wire clk;
  input wire rst_n;

  // PREFETCH
  input wire sch_ap_pf_valid;
  input wire [TEN_W-1:0] sch_ap_pf_tenant;
  input wire sch_ap_pf_job_start;  // the record is the first batch of its job
  input wire sch_ap_pf_ul;  // the record is for a batch of an UL job
  input wire [CMEM_AW-1:0] sch_ap_pf_addr;
  input wire sch_ap_pf_aslot;
  output wire ap_sch_pf_ready;
  output wire ap_sch_pf_tready;
  output wire ap_sch_pf_done;
  output wire ap_sch_pf_fault;
  output wire [KIND_W-1:0] ap_sch_pf_kind;
  input wire sch_ap_pf_drop;  // the loaded record is abandoned

  // FULL OPS
  input wire sch_ap_op_valid;
  input wire [OPM_W-1:0] sch_ap_op_meta;
  input wire [AVEC_W-1:0] io_ap_vec;
  input wire [LVEC_W-1:0] io_ap_lvec;

  // TILE OPS
  input wire adm_ap_tile_valid;
  input wire adm_ap_tile_first;
  input wire [ADM_TAG_W-1:0] adm_ap_tile_tag;
  input wire [TVEC_W-1:0] adm_ap_u;

  // CMEM READ
  output wire ap_cm_rd_valid;
  output wire [TEN_W-1:0] ap_cm_rd_tenant;
  output wire [CMEM_AW-1:0] ap_cm_rd_addr;
  input wire cm_ap_rd_valid;
  input wire [CMEM_W-1:0] cm_ap_rd_data;
  input wire cm_ap_rd_fault;

  // TO DEMAP AND MTR_ADMM
  output wire ap_dm_hdr_valid;
  output wire [CMEM_W-1:0] ap_dm_hdr;
  output wire [TEN_W-1:0] ap_dm_hdr_tenant;
  output wire ap_dm_hdr_aslot;
  output wire ap_dm_hdr_job_start;
  output wire ap_dm_hdr_ul;
  output reg ap_dm_valid;
  output reg [OPM_W-1:0] ap_dm_meta;
  output wire [LVEC_W-1:0] ap_dm_x;
  output reg ap_dm_busy_next;

  // TO MTR_DLOUT
  output reg ap_dl_valid;
  output reg [OPM_W-1:0] ap_dl_meta;
  output reg ap_dl_job_start;  // first vector of the first batch of a job
  output wire [AVEC_W-1:0] ap_dl_y;

  // TILE RESULTS
  output reg ap_adm_valid;
  output reg [ADM_TAG_W-1:0] ap_adm_tag;
  output wire [TVEC_W-1:0] ap_adm_x;

  // PREFETCH
  wire              word_valid;
  wire [WORD_W-1:0] word_index;
  wire              shadow_full;
  wire              shadow_job_start;
  wire [       1:0] tile_loaded;
  wire              tile_oldest;
  wire              tile_load_set;
  reg               full_swap_s1;
  wire              tile_swap_next;

  mtr_apply_pf #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_pf (
      .clk(clk),
      .rst_n(rst_n),
      .sch_ap_pf_valid(sch_ap_pf_valid),
      .sch_ap_pf_tenant(sch_ap_pf_tenant),
      .sch_ap_pf_job_start(sch_ap_pf_job_start),
      .sch_ap_pf_ul(sch_ap_pf_ul),
      .sch_ap_pf_addr(sch_ap_pf_addr),
      .sch_ap_pf_aslot(sch_ap_pf_aslot),
      .sch_ap_pf_drop(sch_ap_pf_drop),
      .ap_sch_pf_ready(ap_sch_pf_ready),
      .ap_sch_pf_tready(ap_sch_pf_tready),
      .ap_sch_pf_done(ap_sch_pf_done),
      .ap_sch_pf_fault(ap_sch_pf_fault),
      .ap_sch_pf_kind(ap_sch_pf_kind),
      .ap_cm_rd_valid(ap_cm_rd_valid),
      .ap_cm_rd_tenant(ap_cm_rd_tenant),
      .ap_cm_rd_addr(ap_cm_rd_addr),
      .cm_ap_rd_valid(cm_ap_rd_valid),
      .cm_ap_rd_data(cm_ap_rd_data),
      .cm_ap_rd_fault(cm_ap_rd_fault),
      .ap_dm_hdr_valid(ap_dm_hdr_valid),
      .ap_dm_hdr(ap_dm_hdr),
      .ap_dm_hdr_tenant(ap_dm_hdr_tenant),
      .ap_dm_hdr_aslot(ap_dm_hdr_aslot),
      .ap_dm_hdr_job_start(ap_dm_hdr_job_start),
      .ap_dm_hdr_ul(ap_dm_hdr_ul),
      .full_swap(full_swap_s1),
      .tile_swap(tile_swap_next),
      .word_valid(word_valid),
      .word_index(word_index),
      .shadow_full(shadow_full),
      .shadow_job_start(shadow_job_start),
      .tile_loaded(tile_loaded),
      .tile_oldest(tile_oldest),
      .tile_load_set(tile_load_set)
  );

  // SHADOW SETS
  localparam [WORD_W-1:0] SIDE_FIRST = REC_WORDS[WORD_W-1:0];

  reg [COEF_SET_W-1:0] coef_shadow;
  reg [ 2*TCOEF_W-1:0] tcoef_shadow;  // two tile sets, set 1 in the high half
  reg [   SHIFT_W-1:0] shift_shadow;
  reg [ 2*SHIFT_W-1:0] tshift_shadow;

  genvar word;
  genvar set;
  generate
    for (word = 0; word < REC_CWORDS; word = word + 1) begin : g_word
      localparam [WORD_W-1:0] WORD_INDEX = word + 1;

      always @(posedge clk) begin
        if (word_valid && (word_index == WORD_INDEX)) begin
          coef_shadow[word*CMEM_W+:CMEM_W] <= cm_ap_rd_data;
        end
      end
    end

    // The last side word can carry more bits than the tile set holds.
    for (set = 0; set < 2; set = set + 1) begin : g_tile_shadow
      localparam [0:0] SET_ID = set;

      for (word = 0; word < TREC_WORDS; word = word + 1) begin : g_side
        localparam [WORD_W-1:0] WORD_INDEX = SIDE_FIRST + word[WORD_W-1:0];
        localparam USED_W = (TCOEF_W - word * CMEM_W < CMEM_W) ? TCOEF_W - word * CMEM_W : CMEM_W;

        always @(posedge clk) begin
          if (word_valid && (word_index == WORD_INDEX) && (tile_load_set == SET_ID)) begin
            tcoef_shadow[set*TCOEF_W+word*CMEM_W+:USED_W] <= cm_ap_rd_data[USED_W-1:0];
          end
        end
      end

      // The tile shift is taken with the first side word, so an MMSE prefetch that runs while
      // both tile sets wait for their tile ops leaves them alone.
      always @(posedge clk) begin
        if (word_valid && (word_index == SIDE_FIRST) && (tile_load_set == SET_ID)) begin
          tshift_shadow[set*SHIFT_W+:SHIFT_W] <= ap_dm_hdr[HD_TSHIFT_LSB+:SHIFT_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (word_valid && (word_index == {WORD_W{1'b0}})) begin
      shift_shadow <= cm_ap_rd_data[HD_SHIFT_LSB+:SHIFT_W];
    end
  end

  // SWAPS
  // A swap is decided at issue and registered, with the oldest tile set, once per tile row and
  // once here for the shift and the shadow state.
  wire [PATH_W-1:0] issue_path = sch_ap_op_meta[OPM_PATH_LSB+:PATH_W];
  wire full_swap_next = sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT] && shadow_full;
  wire full_swap_dl_next = (issue_path == PATH_DL);
  reg tile_swap_s1;
  reg tile_set_s1;
  reg [SHIFT_W-1:0] shift_active;
  reg [SHIFT_W-1:0] tshift_active;
  reg [TCOEF_W-1:0] tcoef_active;

  assign tile_swap_next = adm_ap_tile_valid && adm_ap_tile_first && (tile_loaded != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_swap_s1 <= 1'b0;
      tile_swap_s1 <= 1'b0;
      tile_set_s1  <= 1'b0;
    end else begin
      full_swap_s1 <= full_swap_next;
      tile_swap_s1 <= tile_swap_next;
      tile_set_s1  <= tile_oldest;
    end
  end

  always @(posedge clk) begin
    if (full_swap_s1) begin
      shift_active <= shift_shadow;
    end
    if (tile_swap_s1) begin
      tshift_active <= tile_set_s1 ? tshift_shadow[SHIFT_W+:SHIFT_W] : tshift_shadow[0+:SHIFT_W];
    end
  end

  genvar row;
  generate
    for (row = 0; row < LAY; row = row + 1) begin : g_trow
      reg swap;
      reg swap_set;

      (* keep *) always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          swap     <= 1'b0;
          swap_set <= 1'b0;
        end else begin
          swap     <= tile_swap_next;
          swap_set <= tile_oldest;
        end
      end

      always @(posedge clk) begin
        if (swap) begin
          tcoef_active[row*TROW_W+:TROW_W] <= swap_set ?
              tcoef_shadow[TCOEF_W+row*TROW_W+:TROW_W] : tcoef_shadow[row*TROW_W+:TROW_W];
        end
      end
    end
  endgenerate

  // OP PIPELINE
  // Stage n holds the op issued n cycles earlier. The operands arrive at stage 2, so the swap
  // is made at stage 1 for the first op to meet the new set at the multipliers.
  reg [STAGES:1] op_valid;
  reg [AP_MODE_W-1:0] op_mode[1:STAGES];
  reg [OPM_W-1:0] op_meta[1:STAGES];
  reg [ADM_TAG_W-1:0] op_tag[1:STAGES-2];
  reg [SHIFT_W-1:0] op_shift[3:6];
  reg [6:1] op_job_start;  // the op opens the first batch of a job
  reg [LAY-1:0] layer_on_s2;
  integer stage;

  wire    [AP_MODE_W-1:0] issue_mode = adm_ap_tile_valid ? AP_MODE_TILE :
      (issue_path == PATH_DL) ? AP_MODE_DL : AP_MODE_UL;
  wire [LAYER_FIELD_W-1:0] layers_s1 = op_meta[1][OPM_LAY_LSB+:LAYER_FIELD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid     <= {STAGES{1'b0}};
      op_job_start <= 6'd0;
      for (stage = 1; stage <= STAGES; stage = stage + 1) begin
        op_mode[stage] <= AP_MODE_UL;
      end
    end else begin
      op_valid     <= {op_valid[STAGES-1:1], sch_ap_op_valid || adm_ap_tile_valid};
      op_job_start <= {op_job_start[5:1], full_swap_next && shadow_job_start};
      op_mode[1]   <= issue_mode;
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        op_mode[stage] <= op_mode[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    op_meta[1] <= sch_ap_op_meta;
    op_tag[1]  <= adm_ap_tile_tag;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      op_meta[stage] <= op_meta[stage-1];
    end
    for (stage = 2; stage <= STAGES - 2; stage = stage + 1) begin
      op_tag[stage] <= op_tag[stage-1];
    end
    op_shift[3] <= (op_mode[2] == AP_MODE_TILE) ? tshift_active : shift_active;
    for (stage = 4; stage <= 6; stage = stage + 1) begin
      op_shift[stage] <= op_shift[stage-1];
    end
  end

  // DOWNLINK LAYER MASK
  genvar layer;
  generate
    for (layer = 0; layer < LAY; layer = layer + 1) begin : g_layer_on
      localparam [LAYER_FIELD_W-1:0] LAYER_ID = layer;

      always @(posedge clk) begin
        layer_on_s2[layer] <= (LAYER_ID < layers_s1);
      end
    end
  endgenerate

  wire [LVEC_W-1:0] lvec_s2;

  generate
    for (layer = 0; layer < LAY; layer = layer + 1) begin : g_lvec
      assign lvec_s2[layer*CPX_W+:CPX_W] = io_ap_lvec[layer*CPX_W+:CPX_W] & {CPX_W{layer_on_s2[layer]}};
    end
  endgenerate

  // TILES
  // Lane t of the array takes antennas LANE_ANT t to LANE_ANT t + LANE_ANT - 1 for W y and P s,
  // and the entries of u from (t mod ROW_GROUP) LANE_ANT of ADMM tile t / ROW_GROUP.
  wire [LAY*2*SUM_W-1:0] tile_sum_s6[0:LANES-1];

  genvar tile;
  genvar col;
  generate
    for (tile = 0; tile < LANES; tile = tile + 1) begin : g_tile
      wire [TILE_SET_W-1:0] shadow_ul;
      wire [TILE_SET_W-1:0] shadow_dl;
      wire [TILE_SET_W-1:0] tcoef;

      for (row = 0; row < LAY; row = row + 1) begin : g_row
        for (col = 0; col < LANE_ANT; col = col + 1) begin : g_col
          localparam LOCAL = (row * LANE_ANT + col) * COEF_CPX_W;
          localparam UL_INDEX = row * ANT + tile * LANE_ANT + col;
          localparam DL_INDEX = ((row % ROW_GROUP) * LANE_ANT + col) * ANT
              + tile * LANE_ANT + row / ROW_GROUP;
          localparam TILE_INDEX = row * LAY + (tile % ROW_GROUP) * LANE_ANT + col;

          assign shadow_ul[LOCAL+:COEF_CPX_W] = coef_shadow[UL_INDEX*COEF_CPX_W+:COEF_CPX_W];
          assign shadow_dl[LOCAL+:COEF_CPX_W] = coef_shadow[DL_INDEX*COEF_CPX_W+:COEF_CPX_W];
          assign tcoef[LOCAL+:COEF_CPX_W] = tcoef_active[TILE_INDEX*COEF_CPX_W+:COEF_CPX_W];
        end
      end

      mtr_apply_tile #(
          .ANT(ANT),
          .LAY(LAY),
          .TEN(TEN)
      ) u_tile (
          .clk(clk),
          .rst_n(rst_n),
          .swap_next(full_swap_next),
          .swap_dl_next(full_swap_dl_next),
          .shadow_ul(shadow_ul),
          .shadow_dl(shadow_dl),
          .tcoef(tcoef),
          .pre_valid(op_valid[1]),
          .pre_mode(op_mode[1]),
          .in_valid(op_valid[2]),
          .vec(io_ap_vec[tile*LANE_W+:LANE_W]),
          .lvec(lvec_s2),
          .uvec(adm_ap_u[tile*LANE_W+:LANE_W]),
          .sum(tile_sum_s6[tile])
      );
    end
  endgenerate

  // ROUNDING AND SATURATION
  wire [LANES*LAY*2*SUM_W-1:0] tile_sums_s6;
  wire [        ANT*CPX_W-1:0] wide_y;

  generate
    for (tile = 0; tile < LANES; tile = tile + 1) begin : g_sums
      assign tile_sums_s6[tile*LAY*2*SUM_W+:LAY*2*SUM_W] = tile_sum_s6[tile];
    end
  endgenerate

  mtr_apply_out #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .sums(tile_sums_s6),
      .wide_en(op_valid[5] && (op_mode[5] != AP_MODE_UL)),
      .wide_tile(op_mode[5] == AP_MODE_TILE),
      .wide_shift(op_shift[5]),
      .narrow_shift(op_shift[6]),
      .narrow_layers(op_meta[7][OPM_LAY_LSB+:LAYER_FIELD_W]),
      .narrow_x(ap_dm_x),
      .wide_y(wide_y)
  );

  assign ap_dl_y  = wide_y;
  assign ap_adm_x = wide_y;

  // OUTPUTS
  wire [PATH_W-1:0] path_s7 = op_meta[7][OPM_PATH_LSB+:PATH_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_dm_valid     <= 1'b0;
      ap_dm_busy_next <= 1'b0;
      ap_dl_valid     <= 1'b0;
      ap_dl_job_start <= 1'b0;
      ap_adm_valid    <= 1'b0;
    end else begin
      ap_dm_valid     <= op_valid[8] && (op_mode[8] == AP_MODE_UL);
      ap_dm_busy_next <= op_valid[7] && (op_mode[7] == AP_MODE_UL) && (path_s7 == PATH_MMSE);
      ap_dl_valid     <= op_valid[6] && (op_mode[6] == AP_MODE_DL);
      ap_dl_job_start <= op_valid[6] && (op_mode[6] == AP_MODE_DL) && op_job_start[6];
      ap_adm_valid    <= op_valid[6] && (op_mode[6] == AP_MODE_TILE);
    end
  end

  always @(posedge clk) begin
    ap_dm_meta <= op_meta[8];
    ap_dl_meta <= op_meta[6];
    ap_adm_tag <= op_tag[6];
  end

endmodule
