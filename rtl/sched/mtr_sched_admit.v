// Descriptor validation, job cost and admission against the per-interval reservation.

module mtr_sched_admit #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    parameter IDX_W = 12,
    parameter QUEUE_DEPTH = 16,  // descriptor queue entries
    parameter CQ_DEPTH = 16,  // completion queue entries
    parameter SYMS = 14  // symbol strobes per slot
) (
    clk,
    rst_n,
    push_valid,
    push_tenant,
    push_desc,
    push_done,
    push_err,
    csr_ten_en,
    csr_ten_rst,
    csr_ten_in_rst,
    csr_host_rsv,
    csr_host_fbud,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_cfg_nprb,
    csr_cfg_bundle,
    csr_cfg_kinds,
    csr_cfg_admm_budget,
    auto_floor,
    csr_cfg_ul_deadline,
    csr_cfg_dl_lead,
    csr_host_sym_cycles,
    sym_stb,
    time_slot,
    time_sym,
    time_idx,
    queue_count,
    cq_count,
    commit_valid,
    commit_tenant,
    commit_type,
    commit_tag,
    commit_job,
    commit_drain,
    auto_hold,
    ev_valid,
    ev_tenant,
    ev_code,
    ev_tag,
    ev_info
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam JOB_W = JOB_TIME_W + 2 * IDX_W + SLOT_W + SYM_W + 3 * PRB_W + D2_MASK_W + D2_LAY_W +
      D2_KIND_W + D2_MOD_W + ITER_W + BUN_W + 2 * GROUP_W;

  input wire clk;
  input wire rst_n;

  // PUSH
  input wire push_valid;
  input wire [TEN_W-1:0] push_tenant;
  input wire [DESC_W-1:0] push_desc;
  output reg push_done;
  output reg [VE_CODE_W-1:0] push_err;

  // CONFIGURATION
  input wire [TEN-1:0] csr_ten_en;
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] csr_ten_in_rst;
  input wire [TEN*CYC_W-1:0] csr_host_rsv;
  input wire [TEN*GROUP_W-1:0] csr_host_fbud;
  input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_base;
  input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_limit;
  input wire [TEN*PRB_W-1:0] csr_cfg_nprb;
  input wire [TEN*BUN_W-1:0] csr_cfg_bundle;
  input wire [TEN*KIND_SET_W-1:0] csr_cfg_kinds;
  input wire [TEN*GROUP_W-1:0] csr_cfg_admm_budget;
  input wire [TEN*GROUP_W-1:0] auto_floor;  // least ADMM budget of an AUTO UL job
  input wire [TEN*CYC_W-1:0] csr_cfg_ul_deadline;
  input wire [TEN*CYC_W-1:0] csr_cfg_dl_lead;
  input wire [CYC_W-1:0] csr_host_sym_cycles;

  // TIME
  input wire sym_stb;
  input wire [SLOT_W-1:0] time_slot;
  input wire [SYM_W-1:0] time_sym;
  input wire [IDX_W-1:0] time_idx;

  // QUEUE STATE
  input wire [TEN*DESCQ_CNT_W-1:0] queue_count;
  input wire [TEN*CPLQ_CNT_W-1:0] cq_count;

  // ADMITTED DESCRIPTOR
  output reg commit_valid;
  output reg [TEN_W-1:0] commit_tenant;
  output reg [1:0] commit_type;
  output reg [D0_TAG_W-1:0] commit_tag;
  output reg [JOB_W-1:0] commit_job;  // queue entry fields below the type and job id
  output reg [CYC_W-1:0] commit_drain;  // drain term of the job, for the bound checker
  output reg [TEN-1:0] auto_hold;  // an AUTO UL push of the tenant was in admission last cycle

  // REFUSAL EVENT
  output reg ev_valid;
  output reg [TEN_W-1:0] ev_tenant;
  output reg [LOG_CODE_W-1:0] ev_code;
  output reg [LOG_TAG_W-1:0] ev_tag;
  output reg [LOG_INFO_W-1:0] ev_info;

  // COST CONSTANTS
  localparam SLOT_WORDS = (3 * LAY + 7) / 8;
  localparam COST_W = 20;
  localparam FULL_COST_INT = (BATCH_SPAN > BATCH_MAX) ? BATCH_SPAN : BATCH_MAX;
  localparam [COST_W-1:0] FULL_COST = FULL_COST_INT[COST_W-1:0];
  localparam [COST_W-1:0] SPAN_COST = BATCH_SPAN[COST_W-1:0];
  localparam [D2_LAY_W-1:0] LAY_MAX = LAY[D2_LAY_W-1:0];
  localparam GANT_W = 9;  // antennas of the groups in a mask
  localparam [GANT_W-1:0] GROUP_ANT = LANE_ANT[GANT_W-1:0];
  // The charge table covers the intervals from one before the current one to the end of the
  // admission window, 3 SYMS + 1 in all, and one more for a push whose admission spans a strobe
  // (6 index bits at 14 symbols per slot).
  localparam CHG_IDX_W = $clog2(3 * SYMS + 2);
  localparam [CHG_IDX_W-1:0] CHG_NEWEST = 3 * SYMS;  // interval entering the window at a strobe
  localparam CHG_TAG_W = IDX_W - CHG_IDX_W;
  localparam CHG_DEPTH = TEN * (1 << CHG_IDX_W);
  localparam CHG_AW = $clog2(CHG_DEPTH);
  localparam CHG_W = CHG_TAG_W + CYC_W;
  localparam NGROUP_W = PRB_W;  // groups of a job, numbered like PRBs
  localparam BATCH_SHIFT = $clog2(BATCH_PRB);
  localparam OFFSET_W = 6;  // symbols to the start of the target slot
  localparam [OFFSET_W-1:0] ONE_SLOT = SYMS;
  localparam [OFFSET_W-1:0] TWO_SLOTS = 2 * SYMS;
  localparam [SYM_W-1:0] SYM_LAST = SYMS - 1;
  localparam [SLOT_W-1:0] NEXT_SLOT = 1;  // slot distances of the admission window
  localparam [SLOT_W-1:0] LAST_SLOT = 2;
  localparam [ITER_W-1:0] ITER_LAST = ITER_MAX;
  localparam BUNDLE_PRB_MAX = 16;
  localparam ROUND_W = $clog2(BATCH_ROUND + 1);  // one iteration of a batch
  localparam PART_ROUND_W = $clog2(BATCH_ROUND * BUNDLE_PRB_MAX / BATCH_PRB + 1);  // of a portion
  localparam MID_ROUND_W = PART_ROUND_W + NGROUP_W;  // of the middle groups
  localparam UNIT_MAX = ITER_MAX * BATCH_ROUND * BUNDLE_PRB_MAX / BATCH_PRB;  // tile term of a full group
  localparam UNIT_W = $clog2(UNIT_MAX + 1);
  localparam [ROUND_W-1:0] ROUND_MIN = ADM_TILE_RT[ROUND_W-1:0];
  localparam [ROUND_W-1:0] ROUND_FULL = BATCH_ROUND[ROUND_W-1:0];
  localparam FB_SLOTS = 4;  // target slots with a filter budget count
  localparam FB_SLOT_W = 2;
  localparam CM_W = CMEM_AW + 1;
  localparam [DESCQ_CNT_W-1:0] QUEUE_LIMIT = QUEUE_DEPTH[DESCQ_CNT_W-1:0];
  localparam [CPLQ_CNT_W-1:0] CQ_LIMIT = CQ_DEPTH[CPLQ_CNT_W-1:0];

  // Cost of a portion of m PRBs (m at most 16) without tile ops.
  function [COST_W-1:0] portion_cost;
    input [BUNDLE_PRB_W-1:0] m;
    reg [COST_W-1:0] rest;
    begin
      rest = {{(COST_W - BATCH_SHIFT) {1'b0}}, m[BATCH_SHIFT-1:0]} * SC_PER_PRB[COST_W-1:0];
      if (rest < SPAN_COST) rest = SPAN_COST;
      if (m[BATCH_SHIFT-1:0] == {BATCH_SHIFT{1'b0}}) rest = {COST_W{1'b0}};
      portion_cost = FULL_COST * {{(COST_W - BUNDLE_PRB_W + BATCH_SHIFT) {1'b0}}, m[BUNDLE_PRB_W-1:BATCH_SHIFT]} + rest;
    end
  endfunction

  // Iteration time of a portion of m PRBs (m at most 16): every batch counts its tile ops per
  // iteration, and at least the tile round trip.
  function [PART_ROUND_W-1:0] portion_round;
    input [BUNDLE_PRB_W-1:0] m;
    reg [ROUND_W-1:0] ops;
    reg [ROUND_W-1:0] rest;
    begin
      ops  = {{(ROUND_W - BATCH_SHIFT) {1'b0}}, m[BATCH_SHIFT-1:0]} * PRB_TILE_OPS[ROUND_W-1:0];
      rest = (ops > ROUND_MIN) ? ops : ROUND_MIN;
      if (m[BATCH_SHIFT-1:0] == {BATCH_SHIFT{1'b0}}) rest = {ROUND_W{1'b0}};
      portion_round = {{(PART_ROUND_W - ROUND_W) {1'b0}}, ROUND_FULL} *
          {{(PART_ROUND_W - BUNDLE_PRB_W + BATCH_SHIFT) {1'b0}}, m[BUNDLE_PRB_W-1:BATCH_SHIFT]} +
          {{(PART_ROUND_W - ROUND_W) {1'b0}}, rest};
    end
  endfunction

  // Sum of the two largest values of six.
  function [BATCH_W:0] top_two;
    input [6*BATCH_W-1:0] vals;
    reg [BATCH_W-1:0] first;
    reg [BATCH_W-1:0] second;
    reg [BATCH_W-1:0] v;
    integer k;
    begin
      first  = {BATCH_W{1'b0}};
      second = {BATCH_W{1'b0}};
      for (k = 0; k < 6; k = k + 1) begin
        v = vals[k*BATCH_W+:BATCH_W];
        if (v > first) begin
          second = first;
          first  = v;
        end else if (v > second) begin
          second = v;
        end
      end
      top_two = {1'b0, first} + {1'b0, second};
    end
  endfunction

  function [D2_MASK_W-1:0] popcount4;
    input [D2_MASK_W-1:0] v;
    begin
      popcount4 = {3'd0, v[0]} + {3'd0, v[1]} + {3'd0, v[2]} + {3'd0, v[3]};
    end
  endfunction

  // STAGE 1, DECODE AND FIELD RULES
  reg s1_valid;
  reg [TEN_W-1:0] s1_ten;
  /* verilator lint_off UNUSEDSIGNAL */  // unused descriptor bits are ignored
  reg [DESC_W-1:0] s1_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SLOT_W-1:0] s1_cur_slot;
  reg [SYM_W-1:0] s1_cur_sym;
  reg [IDX_W-1:0] s1_cur_idx;
  reg [GROUP_W-1:0] s1_budget;
  reg [GROUP_W-1:0] s1_floor;
  reg [PRB_W-1:0] s1_nprb;
  reg [1:0] s1_bundle;
  reg [KIND_SET_W-1:0] s1_kinds;
  reg [CYC_W-1:0] s1_deadline;
  reg [CYC_W-1:0] s1_lead;
  reg dis_sticky;

  wire [1:0] d_type = s1_desc[D0_TYPE_LSB+:D0_TYPE_W];
  wire [D0_TAG_W-1:0] d_tag = s1_desc[D0_TAG_LSB+:D0_TAG_W];
  wire [SLOT_W-1:0] d_slot = s1_desc[D0_SLOT_LSB+:D0_SLOT_W];
  wire [SYM_W-1:0] d_sym = s1_desc[D0_SYM_LSB+:D0_SYM_W];
  wire [PRB_W-1:0] d_prb0 = s1_desc[DESC_WORD_W+D1_PRB0_LSB+:D1_PRB0_W];
  wire [PRB_W-1:0] d_nprb = s1_desc[DESC_WORD_W+D1_NPRB_LSB+:D1_NPRB_W];
  wire [D2_MASK_W-1:0] d_mask = s1_desc[2*DESC_WORD_W+D2_MASK_LSB+:D2_MASK_W];
  wire [D2_LAY_W-1:0] d_layers = s1_desc[2*DESC_WORD_W+D2_LAY_LSB+:D2_LAY_W];
  wire [1:0] d_kind = s1_desc[2*DESC_WORD_W+D2_KIND_LSB+:D2_KIND_W];
  wire [1:0] d_mod = s1_desc[2*DESC_WORD_W+D2_MOD_LSB+:D2_MOD_W];
  wire [ITER_W-1:0] d_iter = s1_desc[2*DESC_WORD_W+D2_ITER_LSB+:D2_ITER_W];

  wire [PRB_W-1:0] t_nprb = s1_nprb;
  wire [1:0] t_bundle = s1_bundle;
  wire [KIND_SET_W-1:0] t_kinds = s1_kinds;

  wire [PRB_W + 1-1:0] prb_end = {1'b0, d_prb0} + {1'b0, d_nprb};
  wire [PRB_W-1:0] prb_last = d_prb0 + d_nprb - 1'b1;
  wire [GANT_W-1:0] layer_room = {{(GANT_W - D2_MASK_W) {1'b0}}, popcount4(d_mask)} * GROUP_ANT;
  wire [SLOT_W-1:0] slot_dist = d_slot - s1_cur_slot;
  wire is_est = (d_type == JOB_EST);
  wire is_ul = (d_type == JOB_UL);
  wire is_dl = (d_type == JOB_DL);
  wire admm_kind = (d_kind == KIND_ADMM) || (d_kind == KIND_AUTO);

  // An AUTO UL job is costed with b*, the larger of its own budget and the floor of its tenant.
  wire auto_ul = is_ul && (d_kind == KIND_AUTO);
  wire [GROUP_W-1:0] s1_bstar = (auto_ul && (s1_floor > s1_budget)) ? s1_floor : s1_budget;

  wire ve_type = (d_type == 2'd3);
  wire ve_prb = (d_nprb == 9'd0) || (prb_end > {1'b0, t_nprb});
  wire ve_layers = (d_layers == {D2_LAY_W{1'b0}}) || (d_layers > LAY_MAX) || (d_mask == {D2_MASK_W{1'b0}}) ||
      ({{(GANT_W - D2_LAY_W) {1'b0}}, d_layers} > layer_room);
  wire ve_mode = !t_kinds[d_kind] || (is_ul && (d_kind == KIND_ZF)) ||
      (is_dl && (d_kind != KIND_ZF));
  wire ve_iter = is_ul && admm_kind && ((d_iter == {ITER_W{1'b0}}) || (d_iter > ITER_LAST));
  reg ve_window;
  reg [OFFSET_W-1:0] slot_offset;

  always @* begin
    slot_offset = (slot_dist == NEXT_SLOT) ? ONE_SLOT : (slot_dist == LAST_SLOT) ? TWO_SLOTS : {OFFSET_W{1'b0}};
    if (is_est) begin
      ve_window = (slot_dist != NEXT_SLOT) && (slot_dist != LAST_SLOT);
    end else begin
      ve_window = (slot_dist > LAST_SLOT) || (d_sym > SYM_LAST) ||
          ((slot_dist == {SLOT_W{1'b0}}) && (d_sym < s1_cur_sym)) ||
          ((slot_dist == {SLOT_W{1'b0}}) && is_dl && (d_sym == s1_cur_sym));
    end
  end

  reg [VE_CODE_W-1:0] s1_code;
  always @* begin
    if (dis_sticky) s1_code = VE_DISABLED;
    else if (ve_type) s1_code = VE_TYPE;
    else if (ve_prb) s1_code = VE_PRB;
    else if (ve_layers) s1_code = VE_LAYERS;
    else if (ve_mode) s1_code = VE_MODE;
    else if (ve_iter) s1_code = VE_ITER;
    else if (ve_window) s1_code = VE_WINDOW;
    else s1_code = VE_NONE;
  end

  // A lead of a whole symbol or more moves a DL job's run into the interval two before its symbol.
  wire lead_whole = (s1_lead >= csr_host_sym_cycles);

  wire [IDX_W-1:0] slot_start = s1_cur_idx + {{(IDX_W - OFFSET_W) {1'b0}}, slot_offset} -
      {{(IDX_W - SYM_W) {1'b0}}, s1_cur_sym};

  // STAGE 2, TARGET INDEX AND GROUPS
  reg s2_valid;
  reg [TEN_W-1:0] s2_ten;
  reg [VE_CODE_W-1:0] s2_code;
  reg [1:0] s2_type;
  reg [D0_TAG_W-1:0] s2_tag;
  reg [SLOT_W-1:0] s2_slot;
  reg [SYM_W-1:0] s2_sym;
  reg [PRB_W-1:0] s2_prb0;
  reg [PRB_W-1:0] s2_nprb;
  reg [PRB_W-1:0] s2_p1;
  reg [D2_MASK_W-1:0] s2_mask;
  reg [D2_LAY_W-1:0] s2_layers;
  reg [1:0] s2_kind;
  reg [1:0] s2_mod;
  reg [ITER_W-1:0] s2_iter;
  reg [1:0] s2_bundle;
  reg [IDX_W-1:0] s2_slot_start;
  reg s2_lead_whole;
  reg [GROUP_W-1:0] s2_budget;

  wire [IDX_W-1:0] s2_tsym = s2_slot_start + ((s2_type == JOB_EST) ? {IDX_W{1'b0}} :
      {{(IDX_W - SYM_W) {1'b0}}, s2_sym});
  wire [IDX_W-1:0] s2_bidx = s2_slot_start - 1'b1;
  wire [IDX_W-1:0] s2_dl_back = s2_lead_whole ? {{(IDX_W - 2) {1'b0}}, 2'd2} : {{(IDX_W - 1) {1'b0}}, 1'b1};
  wire [IDX_W-1:0] s2_charge_idx = (s2_type == JOB_DL) ? s2_tsym - s2_dl_back : s2_tsym;
  wire [BUN_W + 1-1:0] s2_shift = {1'b0, s2_bundle} + 1'b1;
  wire [BUNDLE_PRB_W-1:0] s2_bmask = ({{(BUNDLE_PRB_W - 2) {1'b0}}, 2'd2} << s2_bundle) - 1'b1;
  wire [NGROUP_W-1:0] s2_g0 = s2_prb0 >> s2_shift;
  wire [NGROUP_W-1:0] s2_g1 = s2_p1 >> s2_shift;
  wire [NGROUP_W-1:0] s2_groups = s2_g1 - s2_g0 + 1'b1;
  wire s2_single = (s2_g0 == s2_g1);
  wire [BUNDLE_PRB_W-1:0] s2_m_first = s2_single ? s2_nprb[BUNDLE_PRB_W-1:0] :
      s2_bmask - (s2_prb0[BUNDLE_PRB_W-1:0] & s2_bmask) + 1'b1;
  wire [BUNDLE_PRB_W-1:0] s2_m_last = s2_single ? {BUNDLE_PRB_W{1'b0}} : (s2_p1[BUNDLE_PRB_W-1:0] & s2_bmask) + 1'b1;
  wire [NGROUP_W-1:0] s2_mid = s2_single ? {NGROUP_W{1'b0}} : s2_groups - {{(NGROUP_W - 2) {1'b0}}, 2'd2};
  wire [NGROUP_W-1:0] s2_auto_groups = (s2_groups < {1'b0, s2_budget}) ? s2_groups : {1'b0, s2_budget};

  // CHARGE TABLES
  reg [CHG_DEPTH-1:0] chg_valid;
  wire [CHG_W-1:0] chg_rdata;
  reg chg_we;
  reg [CHG_AW-1:0] chg_waddr;
  reg [CHG_W-1:0] chg_wdata;
  wire done_rst = push_done && csr_ten_rst[commit_tenant];  // reset in the push_done cycle
  wire chg_write = chg_we && !done_rst;
  wire [CHG_AW-1:0] chg_raddr = {s2_ten, s2_charge_idx[CHG_IDX_W-1:0]};
  wire [CHG_IDX_W-1:0] chg_entering = time_idx[CHG_IDX_W-1:0] + CHG_NEWEST;

  mtr_sram_1r1w #(
      .DEPTH(CHG_DEPTH),
      .WIDTH(CHG_W)
  ) u_charge (
      .clk  (clk),
      .we   (chg_write),
      .waddr(chg_waddr),
      .wdata(chg_wdata),
      .re   (s2_valid),
      .raddr(chg_raddr),
      .rdata(chg_rdata)
  );

  reg [TEN*FB_SLOTS-1:0] fb_valid;
  reg [SLOT_W-1:0] fb_tag[0:TEN*FB_SLOTS-1];
  reg [NGROUP_W-1:0] fb_count[0:TEN*FB_SLOTS-1];

  // STAGE 3, PORTION COSTS
  reg s3_valid;
  reg [TEN_W-1:0] s3_ten;
  reg [VE_CODE_W-1:0] s3_code;
  reg [1:0] s3_type;
  reg [D0_TAG_W-1:0] s3_tag;
  reg [SLOT_W-1:0] s3_slot;
  reg [SYM_W-1:0] s3_sym;
  reg [PRB_W-1:0] s3_prb0;
  reg [PRB_W-1:0] s3_nprb;
  reg [PRB_W-1:0] s3_p1;
  reg [D2_MASK_W-1:0] s3_mask;
  reg [D2_LAY_W-1:0] s3_layers;
  reg [1:0] s3_kind;
  reg [1:0] s3_mod;
  reg [ITER_W-1:0] s3_iter;
  reg [1:0] s3_bundle;
  reg [IDX_W-1:0] s3_tsym;
  reg [IDX_W-1:0] s3_bidx;
  reg [IDX_W-1:0] s3_charge_idx;
  reg [NGROUP_W-1:0] s3_groups;
  reg [GROUP_W-1:0] s3_budget;
  reg [BUNDLE_PRB_W-1:0] s3_m_first;
  reg [BUNDLE_PRB_W-1:0] s3_m_last;
  reg [NGROUP_W-1:0] s3_mid;
  reg [NGROUP_W-1:0] s3_auto_groups;
  reg [NGROUP_W-1:0] s3_fb_used;

  wire [BUNDLE_PRB_W-1:0] s3_bundle_prb = {{(BUNDLE_PRB_W - 2) {1'b0}}, 2'd2} << s3_bundle;
  wire [COST_W-1:0] s3_full_cost = portion_cost(s3_bundle_prb);
  wire [CHG_W-1:0] s3_chg = chg_rdata;
  wire [CYC_W-1:0] s3_charge = (chg_valid[{s3_ten, s3_charge_idx[CHG_IDX_W-1:0]}] &&
      (s3_chg[CHG_W-1-:CHG_TAG_W] == s3_charge_idx[IDX_W-1-:CHG_TAG_W])) ? s3_chg[CYC_W-1:0] : {CYC_W{1'b0}};
  wire [PART_ROUND_W-1:0] s3_group_round = portion_round(s3_bundle_prb);
  wire [COST_W-1:0] s3_words = {{(COST_W - NGROUP_W) {1'b0}}, s3_groups} * REC_WORDS[COST_W-1:0];
  wire [COST_W-1:0] s3_side = ((s3_kind == KIND_ADMM) ? {{(COST_W - NGROUP_W) {1'b0}}, s3_groups} :
      (s3_kind == KIND_AUTO) ? {{(COST_W - NGROUP_W) {1'b0}}, s3_auto_groups} : {COST_W{1'b0}}) *
      SLOT_WORDS[COST_W-1:0];

  // DRAIN TERM
  // The batches of a job are the first portion, the middle groups and the last portion, each of
  // them 48-vector batches and a shorter tail. An ADMM job is charged its two largest batches and a
  // 48-vector batch of the first portion that a shorter tail follows mid-job. An AUTO job is
  // charged every vector of its ADMM groups, at most the job's vectors.
  localparam [BATCH_W-1:0] V48 = BATCH_MAX[BATCH_W-1:0];
  localparam [BATCH_W-1:0] V24 = 6'd24;
  wire s3_wide = (s3_bundle != 2'd0);  // groups of 4 PRBs or more
  wire [2:0] s3_mid48 = !s3_wide || (s3_mid == {NGROUP_W{1'b0}}) ? 3'd0 :
      ((s3_mid != {{(NGROUP_W - 1) {1'b0}}, 1'b1}) || (s3_bundle != 2'd1)) ? 3'd2 : 3'd1;
  wire [4:0] s3_n48 = {2'd0, s3_m_first[BUNDLE_PRB_W-1:2]} + {2'd0, s3_m_last[BUNDLE_PRB_W-1:2]} + {2'd0, s3_mid48};
  wire [BATCH_W-1:0] s3_tail_first = {2'd0, s3_m_first[1:0], 2'd0} + {1'b0, s3_m_first[1:0], 3'd0};
  wire [BATCH_W-1:0] s3_tail_last = {2'd0, s3_m_last[1:0], 2'd0} + {1'b0, s3_m_last[1:0], 3'd0};
  wire s3_mid24 = !s3_wide && (s3_mid != {NGROUP_W{1'b0}});
  wire s3_mid24_two = s3_mid24 && (s3_mid != {{(NGROUP_W - 1) {1'b0}}, 1'b1});
  wire [BATCH_W:0] s3_pair = top_two({
    (s3_n48 != 5'd0) ? V48 : {BATCH_W{1'b0}},
    (s3_n48 > 5'd1) ? V48 : {BATCH_W{1'b0}},
    s3_tail_first,
    s3_tail_last,
    s3_mid24 ? V24 : {BATCH_W{1'b0}},
    s3_mid24_two ? V24 : {BATCH_W{1'b0}}
  });
  wire s3_multi = (s3_m_last != {BUNDLE_PRB_W{1'b0}}) || (s3_mid != {NGROUP_W{1'b0}});
  wire s3_step = s3_multi && (s3_m_first > 5'd4) && (s3_m_first[1:0] != 2'd0);
  wire [BATCH_W+1:0] s3_admm_drain = {1'b0, s3_pair} + (s3_step ? {2'b00, V48} : {(BATCH_W + 2) {1'b0}});
  wire [COST_W-1:0] s3_auto_groups_vec = {{(COST_W - NGROUP_W) {1'b0}}, s3_auto_groups} *
      ({{(COST_W - BUNDLE_PRB_W - 3) {1'b0}}, s3_bundle_prb, 3'd0} + {{(COST_W - BUNDLE_PRB_W - 2) {1'b0}}, s3_bundle_prb, 2'd0});
  wire [COST_W-1:0] s3_job_vec = {{(COST_W - PRB_W - 3) {1'b0}}, s3_nprb, 3'd0} + {{(COST_W - PRB_W - 2) {1'b0}}, s3_nprb, 2'd0};
  wire [COST_W-1:0] s3_auto_drain = (s3_auto_groups_vec < s3_job_vec) ? s3_auto_groups_vec : s3_job_vec;

  // STAGE 4, PRODUCTS
  reg s4_valid;
  reg [TEN_W-1:0] s4_ten;
  reg [VE_CODE_W-1:0] s4_code;
  reg [1:0] s4_type;
  reg [D0_TAG_W-1:0] s4_tag;
  reg [SLOT_W-1:0] s4_slot;
  reg [SYM_W-1:0] s4_sym;
  reg [PRB_W-1:0] s4_prb0;
  reg [PRB_W-1:0] s4_nprb;
  reg [PRB_W-1:0] s4_p1;
  reg [D2_MASK_W-1:0] s4_mask;
  reg [D2_LAY_W-1:0] s4_layers;
  reg [1:0] s4_kind;
  reg [1:0] s4_mod;
  reg [ITER_W-1:0] s4_iter;
  reg [1:0] s4_bundle;
  reg [IDX_W-1:0] s4_tsym;
  reg [IDX_W-1:0] s4_bidx;
  reg [IDX_W-1:0] s4_charge_idx;
  reg [NGROUP_W-1:0] s4_groups;
  reg [GROUP_W-1:0] s4_budget;
  reg [NGROUP_W-1:0] s4_fb_used;
  reg [CYC_W-1:0] s4_charge;
  reg [COST_W-1:0] s4_cost_first;
  reg [COST_W-1:0] s4_cost_last;
  reg [COST_W-1:0] s4_cost_mid;
  reg [NGROUP_W-1:0] s4_auto_groups;
  reg [PART_ROUND_W:0] s4_edge_round;  // first and last portion
  reg [MID_ROUND_W-1:0] s4_mid_round;
  reg [UNIT_W-1:0] s4_auto_unit;
  reg [COST_W-1:0] s4_bank_words;
  reg [COST_W-1:0] s4_drain;

  wire [COST_W-1:0] s4_base_cost = s4_cost_first + s4_cost_last + s4_cost_mid;
  wire [MID_ROUND_W:0] s4_job_round = {{(MID_ROUND_W - PART_ROUND_W) {1'b0}}, s4_edge_round} + {1'b0, s4_mid_round};
  wire [COST_W-1:0] s4_tile_cost = {{(COST_W - MID_ROUND_W - 1) {1'b0}}, s4_job_round} *
      {{(COST_W - ITER_W) {1'b0}}, s4_iter};
  wire [COST_W-1:0] s4_auto_cost = {{(COST_W - NGROUP_W) {1'b0}}, s4_auto_groups} *
      {{(COST_W - UNIT_W) {1'b0}}, s4_auto_unit};
  /* verilator lint_off UNUSEDSIGNAL */  // halved below
  wire [CM_W-1:0] s4_part = csr_host_cmem_limit[s4_ten*CM_W+:CM_W] - csr_host_cmem_base[s4_ten*CM_W+:CM_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NGROUP_W + 1-1:0] s4_fb_total = {1'b0, s4_fb_used} + {1'b0, s4_groups};

  // STAGE 5, SUMS
  reg s5_valid;
  reg [TEN_W-1:0] s5_ten;
  reg [VE_CODE_W-1:0] s5_code;
  reg [1:0] s5_type;
  reg [D0_TAG_W-1:0] s5_tag;
  reg [SLOT_W-1:0] s5_slot;
  reg [SYM_W-1:0] s5_sym;
  reg [PRB_W-1:0] s5_prb0;
  reg [PRB_W-1:0] s5_nprb;
  reg [PRB_W-1:0] s5_p1;
  reg [D2_MASK_W-1:0] s5_mask;
  reg [D2_LAY_W-1:0] s5_layers;
  reg [1:0] s5_kind;
  reg [1:0] s5_mod;
  reg [ITER_W-1:0] s5_iter;
  reg [1:0] s5_bundle;
  reg [IDX_W-1:0] s5_tsym;
  reg [IDX_W-1:0] s5_bidx;
  reg [IDX_W-1:0] s5_charge_idx;
  reg [NGROUP_W-1:0] s5_groups;
  reg [GROUP_W-1:0] s5_budget;
  reg [NGROUP_W + 1-1:0] s5_fb_total;
  reg [COST_W-1:0] s5_charged;  // charge plus base cost
  reg [COST_W-1:0] s5_extra;
  reg [CYC_W-1:0] s5_drain;
  reg s5_cmem_over;

  wire [COST_W-1:0] s5_total = s5_charged + s5_extra;
  wire [CYC_W-1:0] s5_rsv = csr_host_rsv[s5_ten*CYC_W+:CYC_W];
  wire [GROUP_W-1:0] s5_fbud = csr_host_fbud[s5_ten*GROUP_W+:GROUP_W];
  wire [DESCQ_CNT_W-1:0] s5_qcount = queue_count[s5_ten*DESCQ_CNT_W+:DESCQ_CNT_W];
  wire [CPLQ_CNT_W-1:0] s5_cqcount = cq_count[s5_ten*CPLQ_CNT_W+:CPLQ_CNT_W];
  reg [VE_CODE_W-1:0] s5_final;

  always @* begin
    if (s5_code != VE_NONE) s5_final = s5_code;
    else if ((s5_type == JOB_EST) && s5_cmem_over) s5_final = VE_CMEM;
    else if ((s5_type != JOB_EST) && (s5_total > {{(COST_W - CYC_W) {1'b0}}, s5_rsv}))
      s5_final = VE_ADMIT;
    else if ((s5_type == JOB_EST) && (s5_fb_total > {{(NGROUP_W + 1 - GROUP_W) {1'b0}}, s5_fbud}))
      s5_final = VE_FBUDGET;
    else if (s5_qcount >= QUEUE_LIMIT) s5_final = VE_QFULL;
    else if (s5_cqcount >= CQ_LIMIT) s5_final = VE_CQ_ROOM;
    else s5_final = VE_NONE;
  end

  wire busy = s1_valid || s2_valid || s3_valid || s4_valid || s5_valid;
  wire [TEN_W-1:0] busy_ten = s1_valid ? s1_ten : s2_valid ? s2_ten : s3_valid ? s3_ten :
      s4_valid ? s4_ten : s5_ten;
  wire start_dis = !csr_ten_en[push_tenant] || csr_ten_rst[push_tenant] || csr_ten_in_rst[push_tenant];
  wire run_dis = csr_ten_rst[busy_ten] || csr_ten_in_rst[busy_ten];
  wire s5_disabled = dis_sticky || run_dis;
  wire [VE_CODE_W-1:0] s5_result = s5_disabled ? VE_DISABLED : s5_final;
  wire s5_admit = s5_valid && (s5_result == VE_NONE);
  wire [FB_SLOT_W-1:0] s5_fb_slot = s5_slot[FB_SLOT_W-1:0];

  // A soft reset in the push_done cycle still refuses the push. The code is overridden at once,
  // the commit and both budget writes are dropped, and the refusal event follows a cycle later
  // to keep the reset off the event arbiter. The event fields still show the push then, because
  // stage 1 holds it until the next push_valid.
  reg [VE_CODE_W-1:0] push_code;
  reg ev_refused;
  reg ev_late;
  reg [VE_CODE_W-1:0] ev_result;
  reg fb_we;
  reg [TEN_W+FB_SLOT_W-1:0] fb_index;
  reg [SLOT_W-1:0] fb_slot;
  reg [NGROUP_W-1:0] fb_total;

  always @(posedge clk) begin
    fb_index <= {s5_ten, s5_fb_slot};
    fb_slot  <= s5_slot;
    fb_total <= s5_fb_total[NGROUP_W-1:0];
  end

  always @* begin
    push_err = done_rst ? VE_DISABLED : push_code;
    ev_valid = ev_refused || ev_late;
    ev_code  = (done_rst || ev_late) ? VE_DISABLED : ev_result;
  end

  integer i;

  // PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s2_valid   <= 1'b0;
      s3_valid   <= 1'b0;
      s4_valid   <= 1'b0;
      s5_valid   <= 1'b0;
      dis_sticky <= 1'b0;
    end else begin
      s1_valid <= push_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      if (push_valid) begin
        dis_sticky <= start_dis;
      end else if (busy && run_dis) begin
        dis_sticky <= 1'b1;
      end
    end
  end

  // Tenant settings are taken in the push cycle. The ADMM budget, deadline and lead are queued
  // with the job, so a later commit changes neither the side slots the bank was sized for nor
  // the deadline of a job already admitted.
  always @(posedge clk) begin
    if (push_valid) begin
      s1_ten      <= push_tenant;
      s1_desc     <= push_desc;
      s1_cur_slot <= time_slot;
      s1_cur_sym  <= time_sym;
      s1_cur_idx  <= time_idx;
      s1_budget   <= csr_cfg_admm_budget[push_tenant*GROUP_W+:GROUP_W];
      s1_floor    <= auto_floor[push_tenant*GROUP_W+:GROUP_W];
      s1_nprb     <= csr_cfg_nprb[push_tenant*PRB_W+:PRB_W];
      s1_bundle   <= csr_cfg_bundle[push_tenant*BUN_W+:BUN_W];
      s1_kinds    <= csr_cfg_kinds[push_tenant*KIND_SET_W+:KIND_SET_W];
      s1_deadline <= csr_cfg_ul_deadline[push_tenant*CYC_W+:CYC_W];
      s1_lead     <= csr_cfg_dl_lead[push_tenant*CYC_W+:CYC_W];
    end
    s2_ten <= s1_ten;
    s2_code <= s1_code;
    s2_type <= d_type;
    s2_tag <= d_tag;
    s2_slot <= d_slot;
    s2_sym <= d_sym;
    s2_prb0 <= d_prb0;
    s2_nprb <= d_nprb;
    s2_p1 <= prb_last;
    s2_mask <= d_mask;
    s2_layers <= d_layers;
    s2_kind <= d_kind;
    s2_mod <= d_mod;
    s2_iter <= d_iter;
    s2_bundle <= t_bundle;
    s2_slot_start <= slot_start;
    s2_lead_whole <= lead_whole;
    s2_budget <= s1_bstar;

    s3_ten <= s2_ten;
    s3_code <= s2_code;
    s3_type <= s2_type;
    s3_tag <= s2_tag;
    s3_slot <= s2_slot;
    s3_sym <= s2_sym;
    s3_prb0 <= s2_prb0;
    s3_nprb <= s2_nprb;
    s3_p1 <= s2_p1;
    s3_mask <= s2_mask;
    s3_layers <= s2_layers;
    s3_kind <= s2_kind;
    s3_mod <= s2_mod;
    s3_iter <= s2_iter;
    s3_bundle <= s2_bundle;
    s3_tsym <= s2_tsym;
    s3_bidx <= s2_bidx;
    s3_charge_idx <= s2_charge_idx;
    s3_groups <= s2_groups;
    s3_budget <= s2_budget;
    s3_m_first <= s2_m_first;
    s3_m_last <= s2_m_last;
    s3_mid <= s2_mid;
    s3_auto_groups <= s2_auto_groups;
    s3_fb_used     <= (fb_valid[s2_ten*FB_SLOTS+s2_slot[FB_SLOT_W-1:0]] && (fb_tag[s2_ten*FB_SLOTS+s2_slot[FB_SLOT_W-1:0]] == s2_slot)) ?
        fb_count[s2_ten*FB_SLOTS+s2_slot[FB_SLOT_W-1:0]] : {NGROUP_W{1'b0}};

    s4_ten <= s3_ten;
    s4_code <= s3_code;
    s4_type <= s3_type;
    s4_tag <= s3_tag;
    s4_slot <= s3_slot;
    s4_sym <= s3_sym;
    s4_prb0 <= s3_prb0;
    s4_nprb <= s3_nprb;
    s4_p1 <= s3_p1;
    s4_mask <= s3_mask;
    s4_layers <= s3_layers;
    s4_kind <= s3_kind;
    s4_mod <= s3_mod;
    s4_iter <= s3_iter;
    s4_bundle <= s3_bundle;
    s4_tsym <= s3_tsym;
    s4_bidx <= s3_bidx;
    s4_charge_idx <= s3_charge_idx;
    s4_groups <= s3_groups;
    s4_budget <= s3_budget;
    s4_fb_used <= s3_fb_used;
    s4_charge <= s3_charge;
    s4_cost_first <= portion_cost(s3_m_first);
    s4_cost_last <= portion_cost(s3_m_last);
    s4_cost_mid <= s3_full_cost * s3_mid;
    s4_auto_groups <= s3_auto_groups;
    s4_edge_round <= {1'b0, portion_round(s3_m_first)} + {1'b0, portion_round(s3_m_last)};
    s4_mid_round <= {{(MID_ROUND_W - PART_ROUND_W) {1'b0}}, s3_group_round} * {{(MID_ROUND_W - NGROUP_W) {1'b0}}, s3_mid};
    s4_auto_unit <= {{(UNIT_W - PART_ROUND_W) {1'b0}}, s3_group_round} * {{(UNIT_W - ITER_W) {1'b0}}, s3_iter};
    s4_bank_words <= s3_words + s3_side;
    s4_drain <= (s3_kind == KIND_ADMM) ? {{(COST_W - BATCH_W - 2) {1'b0}}, s3_admm_drain} :
        (s3_kind == KIND_AUTO) ? s3_auto_drain : {COST_W{1'b0}};

    s5_ten <= s4_ten;
    s5_code <= s4_code;
    s5_type <= s4_type;
    s5_tag <= s4_tag;
    s5_slot <= s4_slot;
    s5_sym <= s4_sym;
    s5_prb0 <= s4_prb0;
    s5_nprb <= s4_nprb;
    s5_p1 <= s4_p1;
    s5_mask <= s4_mask;
    s5_layers <= s4_layers;
    s5_kind <= s4_kind;
    s5_mod <= s4_mod;
    s5_iter <= s4_iter;
    s5_bundle <= s4_bundle;
    s5_tsym <= s4_tsym;
    s5_bidx <= s4_bidx;
    s5_charge_idx <= s4_charge_idx;
    s5_groups <= s4_groups;
    s5_budget <= s4_budget;
    s5_fb_total <= s4_fb_total;
    s5_charged <= {{(COST_W - CYC_W) {1'b0}}, s4_charge} + s4_base_cost + s4_drain;
    s5_drain <= s4_drain[CYC_W-1:0];
    s5_extra        <= (s4_kind == KIND_ADMM) ? s4_tile_cost : (s4_kind == KIND_AUTO) ? s4_auto_cost :
        {COST_W{1'b0}};
    s5_cmem_over <= s4_bank_words > {{(COST_W - CM_W + 1) {1'b0}}, s4_part[CM_W-1:1]};
  end

  // Only one push is in flight, so stage 1 still holds the deadline and lead of this push.
  wire [JOB_W-1:0] s5_job = {
    s1_deadline,
    s1_lead,
    s5_tsym,
    s5_bidx,
    s5_slot,
    s5_sym,
    s5_prb0,
    s5_nprb,
    s5_p1,
    s5_mask,
    s5_layers,
    s5_kind,
    s5_mod,
    s5_iter,
    s5_bundle,
    (s5_groups > {1'b0, {GROUP_W{1'b1}}}) ? {GROUP_W{1'b1}} : s5_groups[GROUP_W-1:0],
    s5_budget
  };

  // AUTO UL PUSHES IN ADMISSION
  // From the push cycle to the commit, so the EST activation of the tenant waits for the queue
  // entry of a job whose b* was taken before it.
  wire push_auto_ul = (push_desc[D0_TYPE_LSB+:D0_TYPE_W] == JOB_UL) &&
      (push_desc[2*DESC_WORD_W+D2_KIND_LSB+:D2_KIND_W] == KIND_AUTO);
  reg commit_auto_ul;
  reg [TEN-1:0] auto_flight;
  integer f;

  always @(posedge clk) begin
    commit_auto_ul <= (s5_type == JOB_UL) && (s5_kind == KIND_AUTO);
  end

  always @* begin
    for (f = 0; f < TEN; f = f + 1) begin
      auto_flight[f] = (push_valid && push_auto_ul && (push_tenant == f[TEN_W-1:0])) ||
          (s1_valid && auto_ul && (s1_ten == f[TEN_W-1:0])) ||
          (s2_valid && (s2_type == JOB_UL) && (s2_kind == KIND_AUTO) && (s2_ten == f[TEN_W-1:0])) ||
          (s3_valid && (s3_type == JOB_UL) && (s3_kind == KIND_AUTO) && (s3_ten == f[TEN_W-1:0])) ||
          (s4_valid && (s4_type == JOB_UL) && (s4_kind == KIND_AUTO) && (s4_ten == f[TEN_W-1:0])) ||
          (s5_valid && (s5_type == JOB_UL) && (s5_kind == KIND_AUTO) && (s5_ten == f[TEN_W-1:0])) ||
          (commit_valid && commit_auto_ul && (commit_tenant == f[TEN_W-1:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auto_hold <= {TEN{1'b0}};
    end else begin
      auto_hold <= auto_flight;
    end
  end

  // RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_done    <= 1'b0;
      push_code    <= {VE_CODE_W{1'b0}};
      commit_valid <= 1'b0;
      ev_refused   <= 1'b0;
      ev_late      <= 1'b0;
      chg_we       <= 1'b0;
      fb_we        <= 1'b0;
    end else begin
      push_done    <= s5_valid;
      push_code    <= s5_valid ? s5_result : {VE_CODE_W{1'b0}};
      commit_valid <= s5_admit;
      ev_refused   <= s5_valid && (s5_result != VE_NONE);
      ev_late      <= commit_valid && done_rst;
      chg_we       <= s5_admit && (s5_type != JOB_EST);
      fb_we        <= s5_admit && (s5_type == JOB_EST);
    end
  end

  always @(posedge clk) begin
    commit_tenant <= s5_ten;
    commit_type   <= s5_type;
    commit_tag    <= s5_tag;
    commit_job    <= s5_job;
    commit_drain  <= s5_drain;
    ev_tenant     <= s5_ten;
    ev_result     <= s5_result;
    ev_tag        <= s5_tag;
    ev_info       <= {{(LOG_INFO_W - D0_TYPE_W) {1'b0}}, s5_type};
    chg_waddr     <= {s5_ten, s5_charge_idx[CHG_IDX_W-1:0]};
    chg_wdata     <= {s5_charge_idx[IDX_W-1-:CHG_TAG_W], s5_total[CYC_W-1:0]};
  end

  // Interval entries are valid only after a write. A strobe invalidates the entry of the interval
  // that enters the admission window, never the one that ends, because a push in flight and a DL
  // job at a lead of a whole symbol still read the charge of the interval before the current one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_valid <= {CHG_DEPTH{1'b0}};
      fb_valid  <= {(TEN * FB_SLOTS) {1'b0}};
      for (i = 0; i < TEN * FB_SLOTS; i = i + 1) begin
        fb_tag[i]   <= {SLOT_W{1'b0}};
        fb_count[i] <= {NGROUP_W{1'b0}};
      end
    end else begin
      for (i = 0; i < TEN; i = i + 1) begin
        if (sym_stb) begin
          chg_valid[{i[TEN_W-1:0], chg_entering}] <= 1'b0;
        end
      end
      if (chg_write) begin
        chg_valid[chg_waddr] <= 1'b1;
      end
      if (fb_we && !done_rst) begin
        fb_valid[fb_index] <= 1'b1;
        fb_tag[fb_index]   <= fb_slot;
        fb_count[fb_index] <= fb_total;
      end
    end
  end

endmodule
