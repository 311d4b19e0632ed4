// Data job slots of one tenant, UL or DL: receive, batch candidate, ring and egress accounting, aborts.

module mtr_sched_ul #(
    parameter ANT   = 64,
    parameter LAY   = 16,
    parameter TEN   = 4,
    parameter DL    = 0,
    parameter IDX_W = 12,
    parameter EL_W  = 17,
    parameter SPAN  = 8,
    parameter AW    = 13,  // cmem word address
    parameter POS_W = 12,  // antenna or layer ring position
    parameter ROOM_W = 13  // egress room
) (
    clk,
    rst_n,
    host_sym_cycles,
    ten_rst,
    ten_in_rst,
    time_idx,
    time_cyc,
    time_elapsed,
    alloc,
    alloc_jid,
    alloc_mod,
    alloc_layers,
    alloc_kind,
    alloc_iter,
    alloc_bank,
    alloc_tsym,
    alloc_slot,
    alloc_sym,
    alloc_prb0,
    alloc_nprb,
    alloc_p1,
    alloc_bundle,
    alloc_addr,
    alloc_bpv12,
    alloc_limit,
    table_free,
    rel_req,
    rel_bank,
    rel_gnt,
    rx_act,
    rx_slot,
    rx_sym,
    rx_nvec,
    rx_jid,
    rx_next_act,
    rx_next_slot,
    rx_next_sym,
    rx_next_nvec,
    rx_next_jid,
    rx_done,
    rx_status,
    avail,
    egr_room,
    egr_size,
    skip_req,
    skip_cnt,
    skip_gnt,
    term_req,
    term_jid,
    term_status,
    term_gnt,
    closed,
    closed_jid,
    closed_status,
    cand_rdy,
    cand_jid,
    cand_mod,
    cand_lay,
    cand_n,
    cand_addr,
    cand_lastj,
    cand_start,
    cand_cost,
    cand_need,
    cand_kind,
    cand_iter,
    cand_aslot,
    cand_tiles,
    cand_fresh,
    cand_judged,
    cand_admm_free,
    cand_room_alone,
    cand_size_short,
    abort_set,
    choose_gnt,
    slot_busy,
    pf_tready,
    tile_wait,
    slot_rel,
    slot_rel_slot,
    auto_extra,
    pop,
    lastj_issued,
    lastj_jid,
    pf_fault,
    dm_valid,
    dm_bits,
    upost_valid,
    upost_jid,
    upost_status,
    status_jobs
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EGR_SLACK = 8;
  localparam BEAT_SHIFT = $clog2(LLR_BEAT_W);
  localparam DEBT_W = 20;
  localparam BUSY_W = 7;  // array cycles of one batch
  localparam TILE_OPS_W = $clog2(TILE_MAX + 1);  // tile term of one batch
  localparam ROUND_W = $clog2(BATCH_ROUND + 1);  // one iteration of a batch
  localparam [ROUND_W-1:0] ROUND_MIN = ADM_TILE_RT[ROUND_W-1:0];
  localparam [BUNDLE_PRB_W-1:0] N_MAX = BATCH_PRB[BUNDLE_PRB_W-1:0];
  localparam SPAN_W = $clog2(SPAN);

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire [CYC_W-1:0] host_sym_cycles;
  input wire ten_rst;
  input wire ten_in_rst;

  // TIME
  input wire [IDX_W-1:0] time_idx;
  input wire [EL_W-1:0] time_cyc;
  input wire [SPAN*EL_W-1:0] time_elapsed;

  // NEW JOB
  input wire alloc;
  input wire [TAG_JID_W-1:0] alloc_jid;
  input wire [1:0] alloc_mod;
  input wire [D2_LAY_W-1:0] alloc_layers;
  input wire [1:0] alloc_kind;
  input wire [ITER_W-1:0] alloc_iter;
  input wire alloc_bank;
  input wire [IDX_W-1:0] alloc_tsym;
  input wire [SLOT_W-1:0] alloc_slot;
  input wire [SYM_W-1:0] alloc_sym;
  input wire [PRB_W-1:0] alloc_prb0;
  input wire [PRB_W-1:0] alloc_nprb;
  input wire [PRB_W-1:0] alloc_p1;
  input wire [1:0] alloc_bundle;
  input wire [AW-1:0] alloc_addr;
  input wire [PRB_LLR_BITS_W-1:0] alloc_bpv12;
  input wire [CYC_W-1:0] alloc_limit;  // UL deadline or DL lead of the job
  output wire table_free;

  // BANK RELEASE
  output wire rel_req;
  output wire rel_bank;
  input wire rel_gnt;

  // INGRESS AND EGRESS
  output wire rx_act;
  output wire [SLOT_W-1:0] rx_slot;
  output wire [SYM_W-1:0] rx_sym;
  output wire [JOB_NVEC_W-1:0] rx_nvec;
  output wire [TAG_JID_W-1:0] rx_jid;
  output wire rx_next_act;
  output wire [SLOT_W-1:0] rx_next_slot;
  output wire [SYM_W-1:0] rx_next_sym;
  output wire [JOB_NVEC_W-1:0] rx_next_nvec;
  output wire [TAG_JID_W-1:0] rx_next_jid;
  input wire rx_done;
  input wire [ST_CODE_W-1:0] rx_status;
  input wire [POS_W-1:0] avail;
  input wire [ROOM_W-1:0] egr_room;
  input wire [ROOM_W-1:0] egr_size;  // the tenant's whole egress partition
  output wire skip_req;
  output wire [POS_W-1:0] skip_cnt;
  input wire skip_gnt;
  output wire term_req;
  output wire [TAG_JID_W-1:0] term_jid;
  output wire [ST_CODE_W-1:0] term_status;
  input wire term_gnt;
  input wire closed;
  input wire [TAG_JID_W-1:0] closed_jid;
  input wire [ST_CODE_W-1:0] closed_status;

  // BATCH CANDIDATE
  output wire cand_rdy;
  output wire [TAG_JID_W-1:0] cand_jid;
  output wire [1:0] cand_mod;
  output wire [D2_LAY_W-1:0] cand_lay;
  output wire [BATCH_PRB_W-1:0] cand_n;
  output wire [AW-1:0] cand_addr;
  output wire cand_lastj;
  output wire cand_start;  // no batch of the job chosen yet
  output wire [CYC_W-1:0] cand_cost;
  output wire [CYC_W-1:0] cand_need;  // deficit that makes the batch reserved
  output wire [1:0] cand_kind;
  output wire [ITER_W-1:0] cand_iter;
  output wire cand_aslot;
  output wire [CYC_W-1:0] cand_tiles;  // tile term of the batch at K iterations
  output wire cand_fresh;  // readiness pipeline undisturbed
  output wire cand_judged;  // no candidate, or the pipeline has judged it
  output wire cand_admm_free;  // candidate of an ADMM bank with a free slot
  output wire cand_room_alone;  // only the room test holds the candidate
  output wire cand_size_short;  // the room test fails even on an empty partition
  output wire abort_set;  // a job of the table is aborted in this cycle
  input wire choose_gnt;

  // ADMM SLOTS
  input wire [ASLOTS-1:0] slot_busy;
  input wire pf_tready;
  input wire tile_wait;  // a started ADMM batch of the tenant has not issued its first tile op
  input wire slot_rel;  // the reservation of a slot ends
  input wire slot_rel_slot;
  output wire [CYC_W-1:0] auto_extra;  // charge when an AUTO batch gets an ADMM record

  // ISSUE FEEDBACK
  input wire pop;
  input wire lastj_issued;
  input wire [TAG_JID_W-1:0] lastj_jid;
  input wire pf_fault;
  input wire dm_valid;
  input wire [PRB_LLR_BITS_W-1:0] dm_bits;

  // COMPLETION AND STATUS
  output reg upost_valid;
  output reg [TAG_JID_W-1:0] upost_jid;
  output reg [ST_CODE_W-1:0] upost_status;
  output wire [JOB_CNT_W-1:0] status_jobs;


  // DEADLINE TEST
  function ul_late;
    input [IDX_W-1:0] now;
    input [IDX_W-1:0] x;
    input [SPAN*EL_W-1:0] elapsed;
    input [CYC_W-1:0] limit;
    reg [IDX_W-1:0] diff;
    reg [ EL_W-1:0] since;
    begin
      diff    = now - x;
      since   = elapsed[x[SPAN_W-1:0]*EL_W+:EL_W];
      ul_late = !diff[IDX_W-1] && ((diff >= SPAN) || (since > {{(EL_W - CYC_W) {1'b0}}, limit}));
    end
  endfunction

  // A DL job is late at the lead point L(t) of its target symbol, from its own lead.
  function dl_late;
    input [IDX_W-1:0] now;
    input [IDX_W-1:0] x;
    input [EL_W-1:0] cyc;
    input [CYC_W-1:0] lead;
    input [CYC_W-1:0] sym_cycles;
    reg [IDX_W-1:0] diff;
    reg near;
    begin
      diff = now - x;
      near    = ({1'b0, cyc} + {{(EL_W + 1 - CYC_W) {1'b0}}, lead}) >= {{(EL_W + 1 - CYC_W) {1'b0}}, sym_cycles};
      dl_late = !diff[IDX_W-1] || ((diff == {IDX_W{1'b1}}) && near);
    end
  endfunction

  function job_is_late;
    input [IDX_W-1:0] x;
    input [CYC_W-1:0] limit;
    begin
      job_is_late = (DL != 0) ? dl_late(time_idx, x, time_cyc, limit, host_sym_cycles) :
          ul_late(time_idx, x, time_elapsed, limit);
    end
  endfunction

  // UL JOB TABLE
  reg                         old;  // index of the older entry
  reg  [                 1:0] job_valid;
  reg  [                 1:0] job_rx;
  reg  [                 1:0] job_rx_fin;
  reg  [                 1:0] job_rxd;
  reg  [                 1:0] job_abt;
  reg  [                 1:0] job_term;
  reg  [                 1:0] job_lasti;
  reg  [                 1:0] job_closed;
  reg  [                 1:0] job_rel;
  reg  [                 1:0] job_zombie;
  reg  [                 1:0] job_wdone;
  reg  [                 1:0] job_late;
  reg  [       ST_CODE_W-1:0] job_tstat                        [0:1];
  reg  [       TAG_JID_W-1:0] job_jid                          [0:1];
  reg  [                 1:0] job_mod                          [0:1];
  reg  [        D2_LAY_W-1:0] job_lay                          [0:1];
  reg  [                 1:0] job_kind                         [0:1];
  reg  [          ITER_W-1:0] job_iter                         [0:1];
  reg                         job_bank                         [0:1];
  reg  [           IDX_W-1:0] job_tsym                         [0:1];
  reg  [           CYC_W-1:0] job_limit                        [0:1];
  reg  [          SLOT_W-1:0] job_slot                         [0:1];
  reg  [           SYM_W-1:0] job_sym                          [0:1];
  reg  [           PRB_W-1:0] job_p1                           [0:1];
  reg  [                 1:0] job_bundle                       [0:1];
  reg  [           PRB_W-1:0] job_cur                          [0:1];
  reg  [              AW-1:0] job_addr                         [0:1];
  reg  [  PRB_LLR_BITS_W-1:0] job_bpv12                        [0:1];
  reg  [           POS_W-1:0] job_total                        [0:1];
  reg  [           POS_W-1:0] job_taken                        [0:1];
  reg  [           POS_W-1:0] job_start                        [0:1];

  // RING ACCOUNTING
  reg  [           POS_W-1:0] cons_pos;
  reg  [           POS_W-1:0] resv;
  reg  [          DEBT_W-1:0] debt;
  reg                         last_e;
  reg  [         BATCH_W-1:0] last_v;
  reg  [      TILE_OPS_W-1:0] last_tiles;
  reg  [BATCH_LLR_BITS_W-1:0] last_bits;
  wire [           POS_W-1:0] wr_pos = avail + cons_pos;
  wire [           POS_W-1:0] free_vec = avail - resv;

  wire [                 1:0] job_left;
  genvar ge;
  generate
    for (ge = 0; ge < 2; ge = ge + 1) begin : g_left
      assign job_left[ge] = job_valid[ge] && !(job_rxd[ge] && (job_taken[ge] == job_total[ge]));
    end
  endgenerate

  wire ij = job_left[old] ? old : !old;
  wire ij_valid = job_left[ij];
  wire in_reset = ten_rst || ten_in_rst;
  reg in_reset_q;  // keeps the ports off the skip and term arbiters

  // BATCH CANDIDATE FROM THE ISSUE JOB
  wire [BUNDLE_PRB_W-1:0] bundle_mask = ({{(BUNDLE_PRB_W - 2) {1'b0}}, 2'd2} << job_bundle[ij]) - 1'b1;
  wire [BUNDLE_PRB_W-1:0] left_group = bundle_mask - (job_cur[ij][BUNDLE_PRB_W-1:0] & bundle_mask) + 1'b1;
  wire [PRB_W:0] left_job = {1'b0, job_p1[ij]} - {1'b0, job_cur[ij]} + 1'b1;
  wire [BUNDLE_PRB_W-1:0] n_group = (left_group < N_MAX) ? left_group : N_MAX;
  wire [BATCH_PRB_W-1:0] n_batch = ({{(PRB_W + 1 - BUNDLE_PRB_W) {1'b0}}, n_group} < left_job) ?
      n_group[BATCH_PRB_W-1:0] : left_job[BATCH_PRB_W-1:0];
  wire batch_new_group = ({{(BUNDLE_PRB_W - BATCH_PRB_W) {1'b0}}, n_batch} == left_group);
  wire cand_live = ij_valid && !job_wdone[ij] && !job_abt[ij] && !in_reset;
  wire [BATCH_W-1:0] batch_v = {n_batch, 3'd0} + {1'b0, n_batch, 2'd0};

  assign cand_jid   = job_jid[ij];
  assign cand_mod   = job_mod[ij];
  assign cand_lay   = job_lay[ij];
  assign cand_n     = n_batch;
  assign cand_addr  = job_addr[ij];
  assign cand_lastj = ({{(PRB_W + 1 - BATCH_PRB_W) {1'b0}}, n_batch} == left_job);
  assign cand_start = (job_taken[ij] == {POS_W{1'b0}});

  // READINESS PIPELINE
  wire disturb = choose_gnt || pf_fault || in_reset;
  reg rd1_valid;
  reg [BATCH_W-1:0] rd1_v;
  reg [BATCH_LLR_BITS_W-1:0] rd1_bits;
  reg [BUSY_W-1:0] rd1_busy;
  reg [ROUND_W-1:0] rd1_round;
  reg [ITER_W-1:0] rd1_iter;
  reg rd1_admm;
  reg rd2_valid;
  reg rd2_avail_ok;
  reg [DEBT_W-10:0] rd2_need;  // beats
  reg [CYC_W-1:0] rd2_cost;
  reg [CYC_W-1:0] rd2_class;
  reg [TILE_OPS_W-1:0] rd2_tiles;
  reg [BATCH_LLR_BITS_W-1:0] rd2_bits;
  reg rd3_valid;
  reg rd3_eval;
  reg rd3_avail_ok;
  reg rd3_room_ok;
  reg rd3_size_ok;
  reg [CYC_W-1:0] rd3_cost;
  reg [CYC_W-1:0] rd3_class;
  reg [TILE_OPS_W-1:0] rd3_tiles;
  reg [BATCH_LLR_BITS_W-1:0] rd3_bits;

  wire [PRB_LLR_BITS_W-1:0] bpv12 = job_bpv12[ij];
  wire [BATCH_LLR_BITS_W-1:0] bits_comb = (n_batch == 3'd1) ? {2'd0, bpv12} : (n_batch == 3'd2) ? {1'b0, bpv12, 1'b0} :
      (n_batch == 3'd3) ? ({2'd0, bpv12} + {1'b0, bpv12, 1'b0}) : {bpv12, 2'b00};
  wire batch_admm = (job_kind[ij] == KIND_ADMM);
  wire [BUSY_W-1:0] batch_busy = ({1'b0, batch_v} > BATCH_SPAN[BUSY_W-1:0]) ? {1'b0, batch_v} :
      BATCH_SPAN[BUSY_W-1:0];

  // TILE TERM
  // A short batch still holds an iteration for the tile round trip, so an iteration counts at least
  // ADM_TILE_RT cycles. AUTO batches carry the term for the charge that follows an ADMM record.
  wire [ROUND_W-1:0] batch_ops = {{(ROUND_W - BATCH_PRB_W) {1'b0}}, n_batch} * PRB_TILE_OPS[ROUND_W-1:0];
  wire [ROUND_W-1:0] batch_round = (batch_ops > ROUND_MIN) ? batch_ops : ROUND_MIN;
  wire [TILE_OPS_W-1:0] rd1_tiles = {{(TILE_OPS_W - ROUND_W) {1'b0}}, rd1_round} *
      {{(TILE_OPS_W - ITER_W) {1'b0}}, rd1_iter};
  wire [DEBT_W-1:0] need_bits = debt + {{(DEBT_W - BATCH_LLR_BITS_W) {1'b0}}, rd1_bits};
  /* verilator lint_off UNUSEDSIGNAL */  // bits below one beat are covered by the slack
  wire [DEBT_W+2:0] need_wide = {1'b0, need_bits, 2'b00} + {2'b00, need_bits, 1'b0};  // 6-bit LLRs
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROOM_W+1:0] room_need = {3'd0, rd2_need} + EGR_SLACK[ROOM_W+1:0];

  // ADMM SLOT READINESS
  // A batch that goes to the demapper directly waits until every ADMM batch of the tenant has
  // drained, so LLRs leave in job order. AUTO batches wait as well because their record kind is
  // known only after the prefetch.
  reg [ASLOTS-1:0] slot_resv;
  wire [ASLOTS-1:0] slot_used = slot_busy | slot_resv;
  wire slot_idle = (slot_used == {ASLOTS{1'b0}});
  wire slot_free = (slot_used != {ASLOTS{1'b1}});
  reg slot_ok;

  always @* begin
    case (job_kind[ij])
      KIND_MMSE: slot_ok = slot_idle;
      KIND_ADMM: slot_ok = slot_free && pf_tready && !tile_wait;
      KIND_AUTO: slot_ok = slot_idle && pf_tready && !tile_wait;
      default:   slot_ok = 1'b1;
    endcase
  end

  assign cand_rdy   = rd3_valid && cand_live && slot_ok;
  assign cand_cost  = rd3_cost;
  assign cand_need  = rd3_class;
  assign cand_kind  = job_kind[ij];
  assign cand_iter  = job_iter[ij];
  assign cand_aslot = slot_used[0];
  assign cand_fresh = rd3_valid;
  assign cand_tiles = {{(CYC_W - TILE_OPS_W) {1'b0}}, rd3_tiles};

  // DRAIN OFFER FACTS
  assign cand_judged     = !cand_live || rd3_eval;
  assign cand_admm_free  = cand_live && (job_kind[ij] == KIND_ADMM) && slot_free;
  assign cand_room_alone = cand_live && rd3_eval && rd3_avail_ok && !rd3_room_ok && slot_ok;
  assign cand_size_short = cand_live && rd3_eval && !rd3_size_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd1_valid <= 1'b0;
      rd2_valid <= 1'b0;
      rd3_valid <= 1'b0;
      rd3_eval  <= 1'b0;
    end else begin
      rd1_valid <= cand_live && !disturb;
      rd2_valid <= rd1_valid && !disturb;
      rd3_valid <= rd2_valid && rd2_avail_ok && (room_need <= {2'd0, egr_room}) && !disturb;
      rd3_eval  <= rd2_valid && !disturb;
    end
  end

  always @(posedge clk) begin
    rd1_v <= batch_v;
    rd1_bits <= bits_comb;
    rd1_busy <= batch_busy;
    rd1_round <= batch_round;
    rd1_iter <= ((job_kind[ij] == KIND_ADMM) || (job_kind[ij] == KIND_AUTO)) ? job_iter[ij] : {ITER_W{1'b0}};
    rd1_admm <= batch_admm;
    rd2_avail_ok <= !free_vec[POS_W-1] && (free_vec >= {{(POS_W - BATCH_W) {1'b0}}, rd1_v});
    rd2_need <= need_wide[BEAT_SHIFT+:DEBT_W-9];
    rd2_cost <= {{(CYC_W - BUSY_W) {1'b0}}, rd1_busy} +
        (rd1_admm ? {{(CYC_W - TILE_OPS_W) {1'b0}}, rd1_tiles} : {CYC_W{1'b0}});
    rd2_tiles <= rd1_tiles;
    // An AUTO batch is reserved only if the deficit also covers its tile term, which is charged
    // when its record turns out ADMM.
    rd2_class <= {{(CYC_W - BUSY_W) {1'b0}}, rd1_busy} + {{(CYC_W - TILE_OPS_W) {1'b0}}, rd1_tiles};
    rd2_bits <= rd1_bits;
    rd3_avail_ok <= rd2_avail_ok;
    rd3_room_ok <= (room_need <= {2'd0, egr_room});
    rd3_size_ok <= (room_need <= {2'd0, egr_size});
    rd3_cost <= rd2_cost;
    rd3_tiles <= rd2_tiles;
    rd3_class <= rd2_class;
    rd3_bits <= rd2_bits;
  end

  // DEADLINE FLAGS
  wire alloc_e = job_valid[0] ? 1'b1 : 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_late <= 2'd0;
    end else begin
      // A new entry is checked from the cycle after its fields are written.
      job_late <= {
        job_is_late(job_tsym[1], job_limit[1]) && job_valid[1] && !(alloc && alloc_e),
        job_is_late(job_tsym[0], job_limit[0]) && job_valid[0] && !(alloc && !alloc_e)
      };
    end
  end

  assign table_free = !(job_valid[0] && job_valid[1]);

  // UL JOB EVENTS
  wire [1:0] closed_hit;
  wire [1:0] lasti_hit;
  wire [1:0] term_ok;
  generate
    for (ge = 0; ge < 2; ge = ge + 1) begin : g_hit
      assign closed_hit[ge] = closed && !in_reset && job_valid[ge] && !job_zombie[ge] &&
          !job_closed[ge] && (job_jid[ge] == closed_jid);
      assign lasti_hit[ge] = lastj_issued && job_valid[ge] && (job_jid[ge] == lastj_jid);
      // io only honours a term for the tenant's oldest open packet.
      assign term_ok[ge] = job_term[ge] && !job_closed[ge] &&
          ((ge == old) || !job_valid[old] || job_closed[old]);
    end
  endgenerate

  wire term_pick = term_ok[old] ? old : !old;
  assign term_req    = (term_ok != 2'd0) && !in_reset_q;
  assign term_jid    = job_jid[term_pick];
  assign term_status = job_tstat[term_pick];

  wire rel_pick = job_rel[old] ? old : !old;
  assign rel_req  = (job_rel != 2'd0);
  assign rel_bank = job_bank[rel_pick];

  // SKIP
  // The skip works from the occupancy of the cycle before, and the request is registered, to keep
  // the ingress port and the job table off the skip arbiter. The occupancy copy misses the pop or
  // skip of its own cycle, so it is not used after one, and a registered request is dropped when
  // the tenant's skip is granted in the cycle it is made.
  reg [POS_W-1:0] skip_avail;
  reg skip_fresh;
  reg skip_req_q;
  reg [POS_W-1:0] skip_cnt_q;
  reg skip_e;  // table entry of the registered request

  // Skip only behind the tenant's last reserved vector, so a pop never meets a skip.
  wire [POS_W-1:0] job_rest = job_total[ij] - job_taken[ij];
  wire [POS_W-1:0] skip_room = (job_rxd[ij] && (job_rest < skip_avail)) ? job_rest : skip_avail;
  wire skip_want = ij_valid && job_abt[ij] && (resv == {POS_W{1'b0}}) && skip_fresh &&
      (skip_room != {POS_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_avail <= {POS_W{1'b0}};
      skip_fresh <= 1'b0;
      skip_req_q <= 1'b0;
      in_reset_q <= 1'b0;
    end else begin
      skip_avail <= avail;
      skip_fresh <= !pop && !skip_gnt && !in_reset;
      skip_req_q <= skip_want && !skip_gnt && !in_reset;
      in_reset_q <= in_reset;
    end
  end

  always @(posedge clk) begin
    skip_cnt_q <= skip_room;
    skip_e     <= ij;
  end

  // A skip in the first cycle of a soft reset is dropped by mtr_io, which empties the ring then, so
  // it is not counted.
  assign skip_req = skip_req_q;
  assign skip_cnt = skip_cnt_q;

  // RECEIVING JOBS
  // A job whose receive was cut short stays the current one for the cycle in which its vectors
  // are counted, so the report of its last vector is not taken for the next job.
  wire [1:0] rx_live = job_rx | job_rx_fin;
  wire rx_cur = rx_live[old] ? old : !old;
  wire rx_nxt = !rx_cur;
  wire [1:0] rx_hit;
  wire [1:0] rx_soon;
  generate
    for (ge = 0; ge < 2; ge = ge + 1) begin : g_rx
      assign rx_hit[ge] = rx_done && job_rx[ge] && (rx_cur == ge);
      // The other job's receive ends now, so io may take this job's first vector in this cycle.
      assign rx_soon[ge] = job_rx[ge] && (rx_nxt == ge) && ((rx_hit != 2'd0) || job_rx_fin[rx_cur]);
    end
  endgenerate

  assign rx_act = job_rx[rx_cur];
  assign rx_slot = job_slot[rx_cur];
  assign rx_sym = job_sym[rx_cur];
  // A job count fits JOB_NVEC_W, and the ring position that also holds it is at least as wide.
  assign rx_nvec = job_total[rx_cur][JOB_NVEC_W-1:0];
  assign rx_jid = job_jid[rx_cur];
  assign rx_next_act = job_rx[rx_nxt];
  assign rx_next_slot = job_slot[rx_nxt];
  assign rx_next_sym = job_sym[rx_nxt];
  assign rx_next_nvec = job_total[rx_nxt][JOB_NVEC_W-1:0];
  assign rx_next_jid = job_jid[rx_nxt];

  assign status_jobs = {1'b0, job_valid[0]} + {1'b0, job_valid[1]};

  integer e;
  reg [ST_CODE_W-1:0] abort_status[0:1];
  reg [1:0] abort_now;

  // ABORT CAUSES
  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      abort_now[e]    = job_late[e] && !job_lasti[e];
      abort_status[e] = ST_DEADLINE;
      if (rx_hit[e] && (rx_status != ST_OK)) begin
        abort_now[e]    = 1'b1;
        abort_status[e] = rx_status;
      end
      if (pf_fault && (last_e == e[0])) begin
        abort_now[e]    = 1'b1;
        abort_status[e] = ST_PARTITION;
      end
    end
  end

  reg [1:0] abort_new;

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      abort_new[e] = job_valid[e] && abort_now[e] && !job_abt[e] && !job_closed[e] &&
          !closed_hit[e] && !job_zombie[e] && !ten_rst;
    end
  end

  assign abort_set = (abort_new != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old         <= 1'b0;
      job_valid   <= 2'd0;
      job_rx      <= 2'd0;
      job_rx_fin  <= 2'd0;
      job_rxd     <= 2'd0;
      job_abt     <= 2'd0;
      job_term    <= 2'd0;
      job_lasti   <= 2'd0;
      job_closed  <= 2'd0;
      job_rel     <= 2'd0;
      job_zombie  <= 2'd0;
      job_wdone   <= 2'd0;
      upost_valid <= 1'b0;
      for (e = 0; e < 2; e = e + 1) begin
        job_tstat[e] <= {ST_CODE_W{1'b0}};
        job_total[e] <= {POS_W{1'b0}};
        job_taken[e] <= {POS_W{1'b0}};
      end
    end else begin
      // DL closes made before a soft reset are reported during it and keep their status.
      upost_valid <= (closed_hit != 2'd0) || ((DL != 0) && closed && in_reset);
      for (e = 0; e < 2; e = e + 1) begin
        if (ten_rst && job_valid[e] && !job_zombie[e]) begin
          job_zombie[e] <= 1'b1;
          job_rel[e]    <= !job_closed[e] || job_rel[e];
          job_rx[e]     <= 1'b0;
          job_rx_fin[e] <= 1'b0;
          job_term[e]   <= 1'b0;
        end else if (alloc && (alloc_e == e[0])) begin
          job_valid[e]  <= 1'b1;
          job_rx[e]     <= 1'b1;
          job_rx_fin[e] <= 1'b0;
          job_rxd[e]    <= 1'b0;
          job_abt[e]    <= 1'b0;
          job_term[e]   <= 1'b0;
          job_lasti[e]  <= 1'b0;
          job_closed[e] <= 1'b0;
          job_rel[e]    <= 1'b0;
          job_zombie[e] <= 1'b0;
          job_wdone[e]  <= 1'b0;
          job_total[e]  <= {alloc_nprb, 3'd0} + {1'b0, alloc_nprb, 2'd0};
          job_taken[e]  <= {POS_W{1'b0}};
          if (!job_valid[!e[0]]) begin
            old <= e[0];
          end
        end else if (job_valid[e]) begin
          // receive end
          if (rx_hit[e]) begin
            job_rx[e]  <= 1'b0;
            job_rxd[e] <= 1'b1;
            if (rx_status != ST_OK) begin
              job_total[e] <= wr_pos - job_start[e];
            end
          end else if (job_rx_fin[e]) begin
            job_rx_fin[e] <= 1'b0;
            job_rxd[e]    <= 1'b1;
            job_total[e]  <= wr_pos - job_start[e];
          end
          if (abort_new[e]) begin
            job_abt[e]   <= 1'b1;
            job_term[e]  <= 1'b1;
            job_tstat[e] <= abort_status[e];
            // The abort ends the receive at once, mtr_io discards the rest of the symbol. A next
            // job that io has not begun owns no vector yet.
            if (job_rx[e] && !rx_hit[e]) begin
              job_rx[e] <= 1'b0;
              if ((rx_cur == e[0]) || rx_soon[e]) begin
                job_rx_fin[e] <= 1'b1;
              end else begin
                job_rxd[e]   <= 1'b1;
                job_total[e] <= {POS_W{1'b0}};
              end
            end
          end
          // batch choice, skip and fault give-back
          if (choose_gnt && (ij == e[0])) begin
            job_taken[e] <= job_taken[e] + {{(POS_W - BATCH_W) {1'b0}}, batch_v};
            if (cand_lastj) begin
              job_wdone[e] <= 1'b1;
            end
          end else if (skip_gnt && (skip_e == e[0])) begin
            job_taken[e] <= job_taken[e] + skip_cnt;
          end else if (pf_fault && (last_e == e[0])) begin
            job_taken[e] <= job_taken[e] - {{(POS_W - BATCH_W) {1'b0}}, last_v};
          end
          if (lasti_hit[e]) begin
            job_lasti[e] <= 1'b1;
          end
          if (term_gnt && (term_pick == e[0])) begin
            job_term[e] <= 1'b0;
          end
          if (closed_hit[e]) begin
            job_closed[e] <= 1'b1;
            job_term[e]   <= 1'b0;
            job_rel[e]    <= 1'b1;
          end else if (rel_gnt && (rel_pick == e[0])) begin
            job_rel[e] <= 1'b0;
          end
          // retire
          if (job_zombie[e] && !job_rel[e]) begin
            job_valid[e]  <= 1'b0;
            job_zombie[e] <= 1'b0;
            if (old == e[0]) begin
              old <= !e[0];
            end
          end else if (job_closed[e] && !job_rel[e] && job_rxd[e] && (job_taken[e] == job_total[e])) begin
            job_valid[e] <= 1'b0;
            if (old == e[0]) begin
              old <= !e[0];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      job_jid[alloc_e]    <= alloc_jid;
      job_mod[alloc_e]    <= alloc_mod;
      job_lay[alloc_e]    <= alloc_layers;
      job_kind[alloc_e]   <= alloc_kind;
      job_iter[alloc_e]   <= alloc_iter;
      job_bank[alloc_e]   <= alloc_bank;
      job_tsym[alloc_e]   <= alloc_tsym;
      job_limit[alloc_e]  <= alloc_limit;
      job_slot[alloc_e]   <= alloc_slot;
      job_sym[alloc_e]    <= alloc_sym;
      job_p1[alloc_e]     <= alloc_p1;
      job_bundle[alloc_e] <= alloc_bundle;
      job_cur[alloc_e]    <= alloc_prb0;
      job_addr[alloc_e]   <= alloc_addr;
      job_bpv12[alloc_e]  <= alloc_bpv12;
      job_start[alloc_e]  <= wr_pos;
    end
    // A job activated behind a receiving one starts where that receive ends.
    for (e = 0; e < 2; e = e + 1) begin
      if (rx_soon[e]) begin
        job_start[e] <= wr_pos;
      end
    end
    if (choose_gnt) begin
      job_cur[ij] <= job_cur[ij] + {{(PRB_W - BATCH_PRB_W) {1'b0}}, n_batch};
      if (batch_new_group) begin
        job_addr[ij] <= job_addr[ij] + REC_WORDS[AW-1:0];
      end
    end
    upost_jid    <= closed_jid;
    upost_status <= closed_status;
  end

  // RING, EGRESS AND DEFICIT
  wire [DEBT_W-1:0] debt_add = choose_gnt ? {{(DEBT_W - BATCH_LLR_BITS_W) {1'b0}}, rd3_bits} : {DEBT_W{1'b0}};
  wire [DEBT_W-1:0] debt_sub = (dm_valid ? {{(DEBT_W - PRB_LLR_BITS_W) {1'b0}}, dm_bits} : {DEBT_W{1'b0}}) +
      (pf_fault ? {{(DEBT_W - BATCH_LLR_BITS_W) {1'b0}}, last_bits} : {DEBT_W{1'b0}});
  // An AUTO record that turns out ADMM costs its tile term on top.
  assign auto_extra = {{(CYC_W - TILE_OPS_W) {1'b0}}, last_tiles};
  wire [DEBT_W:0] debt_next = {1'b0, debt} + {1'b0, debt_add} - {1'b0, debt_sub};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_pos   <= {POS_W{1'b0}};
      resv       <= {POS_W{1'b0}};
      debt       <= {DEBT_W{1'b0}};
      slot_resv  <= {ASLOTS{1'b0}};
      last_e     <= 1'b0;
      last_v     <= {BATCH_W{1'b0}};
      last_tiles <= {TILE_OPS_W{1'b0}};
      last_bits  <= {BATCH_LLR_BITS_W{1'b0}};
    end else begin
      cons_pos <= cons_pos + {{(POS_W - 1) {1'b0}}, pop} +
          ((skip_gnt && !in_reset) ? skip_cnt : {POS_W{1'b0}});
      if (ten_rst) begin
        resv <= {POS_W{1'b0}};
        debt <= {DEBT_W{1'b0}};
      end else begin
        resv <= resv + (choose_gnt ? {{(POS_W - BATCH_W) {1'b0}}, batch_v} : {POS_W{1'b0}}) - {{(POS_W - 1) {1'b0}}, pop} -
            (pf_fault ? {{(POS_W - BATCH_W) {1'b0}}, last_v} : {POS_W{1'b0}});
        // Ops of a reset tenant may still pass the demapper, so the debt stops at zero.
        debt <= debt_next[DEBT_W] ? {DEBT_W{1'b0}} : debt_next[DEBT_W-1:0];
      end
      if (ten_rst) begin
        slot_resv <= {ASLOTS{1'b0}};
      end else begin
        if (choose_gnt && ((job_kind[ij] == KIND_ADMM) || (job_kind[ij] == KIND_AUTO))) begin
          slot_resv[slot_used[0]] <= 1'b1;
        end
        if (slot_rel) begin
          slot_resv[slot_rel_slot] <= 1'b0;
        end
      end
      if (choose_gnt) begin
        last_e    <= ij;
        last_v    <= batch_v;
        last_tiles <= rd3_tiles;
        last_bits <= rd3_bits;
      end
    end
  end

endmodule
