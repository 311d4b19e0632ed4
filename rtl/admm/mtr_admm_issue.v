// Tile op issue of the oldest ADMM batch and the penalty step that forms its u vectors.

module mtr_admm_issue #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    head_valid,
    head_slot,
    head_dummy,
    head_ready,
    head_dead,
    head_iter,
    head_nvec,
    head_beta,
    head_box,
    pop,
    fire_valid,
    fire_live,
    fire_first,
    fire_last,
    fire_batch_last,
    fire_group,
    fire_box,
    fire_open,
    m_re,
    d_re,
    state_raddr,
    m_rdata,
    d_rdata,
    adm_sch_tile_next,
    adm_ap_tile_valid,
    adm_ap_tile_first,
    adm_ap_tile_tag,
    adm_ap_u,
    adm_csr_cnt_iter
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = TEN * ASLOTS;
  localparam BSLOT_W = $clog2(NSLOT);
  localparam GROUPS = BATCH_MAX / TILES;
  localparam GRP_W = $clog2(GROUPS);
  localparam ROWS = NSLOT * GROUPS;
  localparam ROW_W = $clog2(ROWS);
  localparam [ROW_W-1:0] GROUPS_R = GROUPS[ROW_W-1:0];
  localparam TIDX_W = (TILES > 1) ? $clog2(TILES) : 1;
  localparam VALS = TILES * LAY * 2;
  localparam DIFF_W = SMP_W + 1;
  localparam WAIT_W = $clog2(ADM_TILE_RT);
  localparam TAG_USED = 3 + GRP_W + BSLOT_W;
  localparam TILES_LESS_INT = TILES - 1;
  localparam [BATCH_W:0] TILES_LESS = TILES_LESS_INT[BATCH_W:0];

  input wire clk;
  input wire rst_n;

  // OLDEST BATCH
  input wire head_valid;
  input wire [BSLOT_W-1:0] head_slot;
  input wire head_dummy;  // cancelled before its first tile op
  input wire head_ready;  // filled and its tenant not in reset
  input wire head_dead;  // cancelled after its first tile op
  input wire [ITER_W-1:0] head_iter;
  input wire [BATCH_W-1:0] head_nvec;
  input wire [HD_BETA_W-1:0] head_beta;
  input wire [SMP_W-1:0] head_box;
  output wire pop;

  // ISSUED OP, TO THE WRITE-BACK
  output wire fire_valid;
  output wire fire_live;
  output wire fire_first;
  output wire fire_last;
  output wire fire_batch_last;
  output wire [GRP_W-1:0] fire_group;
  output wire [SMP_W-1:0] fire_box;
  output wire fire_open;  // first tile op of the head batch

  // STATE MEMORIES
  output wire [TILES-1:0] m_re;  // one per tile lane
  output wire [TILES-1:0] d_re;
  output wire [ROW_W-1:0] state_raddr;
  input wire [TVEC_W-1:0] m_rdata;
  input wire [VALS*DIFF_W-1:0] d_rdata;

  // ARRAY
  output wire adm_sch_tile_next;
  output reg adm_ap_tile_valid;
  output reg adm_ap_tile_first;
  output reg [ADM_TAG_W-1:0] adm_ap_tile_tag;
  output wire [TVEC_W-1:0] adm_ap_u;
  output reg [TEN-1:0] adm_csr_cnt_iter;

  function [ROW_W-1:0] row_of;
    input [BSLOT_W-1:0] slot_id;
    input [GRP_W-1:0] group_id;
    begin
      row_of = {{(ROW_W - BSLOT_W) {1'b0}}, slot_id} * GROUPS_R +
          {{(ROW_W - GRP_W) {1'b0}}, group_id};
    end
  endfunction

  // ITERATION POSITION
  reg [GRP_W-1:0] group;
  reg [ITER_W-1:0] iter;
  reg [WAIT_W-1:0] rt_wait;

  wire [ITER_W-1:0] iter_last = (head_iter == {ITER_W{1'b0}}) ? {ITER_W{1'b0}} : head_iter - 1'b1;
  wire [BATCH_W:0] groups_wide = ({1'b0, head_nvec} + TILES_LESS) >> TIDX_W;
  wire [ GRP_W-1:0] group_last = (groups_wide == {(BATCH_W + 1) {1'b0}}) ? {GRP_W{1'b0}} :
      groups_wide[GRP_W-1:0] - 1'b1;

  wire fire_dummy = head_valid && head_dummy;
  wire              fire_norm = head_valid && !head_dummy && head_ready &&
      ((group != {GRP_W{1'b0}}) || (rt_wait == {WAIT_W{1'b0}}));
  wire iter_end = fire_norm && (group == group_last);
  wire batch_end = iter_end && (iter == iter_last);

  assign pop = fire_dummy || batch_end || (head_valid && !head_dummy && head_dead);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group   <= {GRP_W{1'b0}};
      iter    <= {ITER_W{1'b0}};
      rt_wait <= {WAIT_W{1'b0}};
    end else if (pop) begin
      group   <= {GRP_W{1'b0}};
      iter    <= {ITER_W{1'b0}};
      rt_wait <= {WAIT_W{1'b0}};
    end else begin
      if (fire_norm) begin
        group <= iter_end ? {GRP_W{1'b0}} : group + 1'b1;
        if (iter_end) begin
          iter <= iter + 1'b1;
        end
      end
      if (fire_norm && (group == {GRP_W{1'b0}})) begin
        rt_wait <= ADM_TILE_RT[WAIT_W-1:0] - 1'b1;
      end else if (rt_wait != {WAIT_W{1'b0}}) begin
        rt_wait <= rt_wait - 1'b1;
      end
    end
  end

  assign fire_valid        = fire_dummy || fire_norm;
  assign fire_live         = fire_norm;
  assign fire_first        = (iter == {ITER_W{1'b0}}) || fire_dummy;
  assign fire_last         = (iter == iter_last);
  assign fire_batch_last   = batch_end;
  assign fire_group        = fire_dummy ? {GRP_W{1'b0}} : group;
  assign fire_box          = head_box;
  assign fire_open         = fire_norm && (iter == {ITER_W{1'b0}}) && (group == {GRP_W{1'b0}});

  assign adm_sch_tile_next = fire_valid;

  // MEMORY READ
  // A lane reads only for a live vector of an issued tile op, and the difference memory only
  // after the first iteration, which takes a zero difference.
  wire [TILES-1:0] lane_live;

  assign m_re        = lane_live;
  assign d_re        = lane_live & {TILES{iter != {ITER_W{1'b0}}}};
  assign state_raddr = row_of(head_slot, group);

  // TILE OP
  wire [TAG_USED-1:0] tag_used = {fire_batch_last, fire_last, fire_first, fire_group, head_slot};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_ap_tile_valid <= 1'b0;
      adm_csr_cnt_iter  <= {TEN{1'b0}};
    end else begin
      adm_ap_tile_valid <= fire_valid;
      adm_csr_cnt_iter  <= iter_end ? ({{(TEN - 1) {1'b0}}, 1'b1} << head_slot[BSLOT_W-1-:TEN_W]) :
          {TEN{1'b0}};
    end
  end

  always @(posedge clk) begin
    adm_ap_tile_first <= fire_dummy || fire_open;
    adm_ap_tile_tag   <= {{(ADM_TAG_W - TAG_USED) {1'b0}}, tag_used};
  end

  // PENALTY STAGE 1
  reg [    TILES-1:0] lane_live_s1;
  reg                 zero_d_s1;
  reg [HD_BETA_W-1:0] beta_s1;

  genvar lane;
  generate
    for (lane = 0; lane < TILES; lane = lane + 1) begin : g_lane
      localparam [BATCH_W:0] LANE_ID = lane;

      wire [BATCH_W:0] vec_index = {
        {(BATCH_W + 1 - GRP_W - TIDX_W) {1'b0}}, group, {TIDX_W{1'b0}}
      } + LANE_ID;

      assign lane_live[lane] = fire_norm && (vec_index < {1'b0, head_nvec});
    end
  endgenerate

  always @(posedge clk) begin
    lane_live_s1 <= lane_live;
    zero_d_s1    <= (iter == {ITER_W{1'b0}});
    beta_s1      <= head_beta;
  end

  // PENALTY STAGES 2 AND 3
  genvar value;
  generate
    for (value = 0; value < VALS; value = value + 1) begin : g_value
      localparam LANE = value / (2 * LAY);

      wire [DIFF_W-1:0] diff_s1 = (zero_d_s1 || !lane_live_s1[LANE]) ? {DIFF_W{1'b0}} :
          d_rdata[value*DIFF_W+:DIFF_W];
      wire [SMP_W-1:0] m_s1 = lane_live_s1[LANE] ? m_rdata[value*SMP_W+:SMP_W] : {SMP_W{1'b0}};

      mtr_admm_penalty #(
          .VAL_W (SMP_W),
          .BETA_W(HD_BETA_W),
          .FRAC  (BETA_FRAC)
      ) u_penalty (
          .clk (clk),
          .beta(beta_s1),
          .diff(diff_s1),
          .m   (m_s1),
          .u   (adm_ap_u[value*SMP_W+:SMP_W])
      );
    end
  endgenerate

endmodule
