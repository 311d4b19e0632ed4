// Jobs of one tenant: queue head, UL and DL job tables, batch offer and deficit.

module mtr_sched_ten #(
    parameter ANT   = 64,
    parameter LAY   = 16,
    parameter TEN   = 4,
    parameter IDX_W = 12,
    parameter EL_W  = 17,
    parameter SPAN  = 8,
    parameter AW    = 13,  // cmem word address
    parameter POS_W = 12,  // antenna ring position
    parameter ROOM_W = 13,  // egress room
    parameter QE_W  = 136  // queue entry
) (
    clk,
    rst_n,
    cfg_rsv,
    host_sym_cycles,
    ten_rst,
    ten_in_rst,
    sym_stb,
    time_idx,
    time_cyc,
    time_elapsed,
    head_valid,
    head_entry,
    head_pop,
    act_req,
    act_est,
    act_gnt,
    claim_ok,
    claim_bank,
    claim_base,
    bind_ok,
    bind_bank,
    bind_base,
    bind_kind,
    bind_layers,
    bind_mask,
    bind_bundle,
    bind_prb0,
    bind_nprb,
    est_act,
    est_slot,
    est_ngroups,
    est_budget,
    est_hold,
    est_effective,
    est_layers,
    est_mask,
    est_kind,
    est_bank,
    est_base,
    est_jid,
    est_done,
    est_done_jid,
    est_done_nfloor,
    est_done_fault,
    note_req,
    note_cancel,
    note_bank,
    note_gnt,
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
    open,
    open_jid,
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
    cand_rsv,
    cand_dl,
    cand_kind,
    cand_iter,
    cand_aslot,
    cand_cost,
    cand_tiles,
    cand_drain,
    choose_gnt,
    choose_rsv,
    slot_busy,
    pf_tready,
    tile_wait,
    slot_rel,
    slot_rel_slot,
    auto_admm,
    drain_cnt,
    drain_aslot,
    hold_busy,
    ten_item,
    adm_start,
    adm_start_aslot,
    adm_start_jid,
    drain_jid,
    drain_egress,
    pop,
    lastj_issued,
    lastj_jid,
    pf_fault,
    dm_valid,
    dm_bits,
    hpost_valid,
    hpost_jid,
    hpost_status,
    epost_valid,
    epost_jid,
    epost_status,
    epost_info,
    upost_valid,
    upost_jid,
    upost_status,
    dpost_valid,
    dpost_jid,
    dpost_status,
    lrx_act,
    lrx_slot,
    lrx_sym,
    lrx_nvec,
    lrx_jid,
    lrx_next_act,
    lrx_next_slot,
    lrx_next_sym,
    lrx_next_nvec,
    lrx_next_jid,
    lrx_done,
    lrx_status,
    lavail,
    dopen,
    dopen_jid,
    dopen_slot,
    dopen_sym,
    dlq_open_ok,
    dlq_room,
    dl_commit,
    lskip_req,
    lskip_cnt,
    lskip_gnt,
    dterm_req,
    dterm_jid,
    dterm_status,
    dterm_gnt,
    dclosed,
    dclosed_jid,
    dclosed_status,
    lpop,
    dl_lastj_issued,
    status_rx,
    status_jobs,
    deficit
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire [CYC_W-1:0] cfg_rsv;
  input wire [CYC_W-1:0] host_sym_cycles;
  input wire ten_rst;
  input wire ten_in_rst;

  // TIME
  input wire sym_stb;
  input wire [IDX_W-1:0] time_idx;
  input wire [EL_W-1:0] time_cyc;
  input wire [SPAN*EL_W-1:0] time_elapsed;

  // QUEUE HEAD
  input wire head_valid;
  input wire [QE_W-1:0] head_entry;
  output wire head_pop;

  // ACTIVATION
  output wire act_req;
  output wire act_est;
  input wire act_gnt;
  input wire claim_ok;
  input wire claim_bank;
  input wire [AW-1:0] claim_base;
  input wire bind_ok;
  input wire bind_bank;
  input wire [AW-1:0] bind_base;
  input wire [1:0] bind_kind;
  input wire [D2_LAY_W-1:0] bind_layers;
  input wire [D2_MASK_W-1:0] bind_mask;
  input wire [1:0] bind_bundle;
  input wire [PRB_W-1:0] bind_prb0;
  input wire [PRB_W-1:0] bind_nprb;

  // EST JOB
  output wire est_act;
  output wire [SLOT_W-1:0] est_slot;
  output wire [GROUP_W-1:0] est_ngroups;
  output wire [GROUP_W-1:0] est_budget;
  input wire est_hold;
  input wire [GROUP_W-1:0] est_effective;
  output wire [D2_LAY_W-1:0] est_layers;
  output wire [D2_MASK_W-1:0] est_mask;
  output wire [1:0] est_kind;
  output wire est_bank;
  output wire [AW-1:0] est_base;
  output wire [TAG_JID_W-1:0] est_jid;
  input wire est_done;
  input wire [TAG_JID_W-1:0] est_done_jid;
  input wire [GROUP_W-1:0] est_done_nfloor;
  input wire est_done_fault;

  // BANK REQUESTS
  output wire note_req;
  output wire note_cancel;
  output wire note_bank;
  input wire note_gnt;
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
  input wire [ROOM_W-1:0] egr_size;  // registered partition size
  output wire open;
  output wire [TAG_JID_W-1:0] open_jid;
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
  output wire cand_start;
  output wire cand_rsv;
  output wire cand_dl;  // the candidate is a DL batch
  output wire [1:0] cand_kind;
  output wire [ITER_W-1:0] cand_iter;
  output wire cand_aslot;
  output wire [CYC_W-1:0] cand_cost;  // charge at the choice
  output wire [CYC_W-1:0] cand_tiles;  // tile term of the batch
  output wire cand_drain;  // the offer is a drain turn of cand_cost slots
  input wire choose_gnt;
  input wire choose_rsv;
  input wire [ASLOTS-1:0] slot_busy;
  input wire pf_tready;
  input wire tile_wait;  // mtr_admm level, from the cycle after a batch start
  input wire slot_rel;
  input wire slot_rel_slot;
  input wire auto_admm;

  // DRAIN TURNS
  input wire [BATCH_W-1:0] drain_cnt;  // net vectors of the oldest draining slot
  input wire drain_aslot;
  input wire hold_busy;
  input wire ten_item;
  input wire adm_start;  // a batch of the tenant starts in an ADMM slot
  input wire adm_start_aslot;
  input wire [TAG_JID_W-1:0] adm_start_jid;
  output reg [TAG_JID_W-1:0] drain_jid;  // job of the batch that the offered drain serves
  output reg drain_egress;  // the offered drain is an egress turn

  // ISSUE FEEDBACK
  input wire pop;
  input wire lastj_issued;
  input wire [TAG_JID_W-1:0] lastj_jid;
  input wire pf_fault;
  input wire dm_valid;
  input wire [PRB_LLR_BITS_W-1:0] dm_bits;

  // COMPLETIONS
  output wire hpost_valid;
  output wire [TAG_JID_W-1:0] hpost_jid;
  output wire [ST_CODE_W-1:0] hpost_status;
  output wire epost_valid;
  output wire [TAG_JID_W-1:0] epost_jid;
  output wire [ST_CODE_W-1:0] epost_status;
  output wire [CQ_INFO_W-1:0] epost_info;
  output wire upost_valid;
  output wire [TAG_JID_W-1:0] upost_jid;
  output wire [ST_CODE_W-1:0] upost_status;
  output wire dpost_valid;
  output wire [TAG_JID_W-1:0] dpost_jid;
  output wire [ST_CODE_W-1:0] dpost_status;

  // DOWNLINK
  output wire lrx_act;
  output wire [SLOT_W-1:0] lrx_slot;
  output wire [SYM_W-1:0] lrx_sym;
  output wire [JOB_NVEC_W-1:0] lrx_nvec;
  output wire [TAG_JID_W-1:0] lrx_jid;
  output wire lrx_next_act;
  output wire [SLOT_W-1:0] lrx_next_slot;
  output wire [SYM_W-1:0] lrx_next_sym;
  output wire [JOB_NVEC_W-1:0] lrx_next_nvec;
  output wire [TAG_JID_W-1:0] lrx_next_jid;
  input wire lrx_done;
  input wire [ST_CODE_W-1:0] lrx_status;
  input wire [POS_W-1:0] lavail;
  output wire dopen;
  output wire [TAG_JID_W-1:0] dopen_jid;
  output wire [SLOT_W-1:0] dopen_slot;
  output wire [SYM_W-1:0] dopen_sym;
  input wire dlq_open_ok;  // the DL FIFO has room for a new packet
  input wire [DLQ_AW + 1-1:0] dlq_room;
  input wire [DL_COMMIT_W-1:0] dl_commit;  // DL vectors chosen and not yet in the FIFO
  output wire lskip_req;
  output wire [POS_W-1:0] lskip_cnt;
  input wire lskip_gnt;
  output wire dterm_req;
  output wire [TAG_JID_W-1:0] dterm_jid;
  output wire [ST_CODE_W-1:0] dterm_status;
  input wire dterm_gnt;
  input wire dclosed;
  input wire [TAG_JID_W-1:0] dclosed_jid;
  input wire [ST_CODE_W-1:0] dclosed_status;
  input wire lpop;
  input wire dl_lastj_issued;

  // STATUS
  output wire status_rx;
  output wire [JOB_CNT_W-1:0] status_jobs;
  output reg [CYC_W-1:0] deficit;

  // QUEUE HEAD
  wire table_free;
  wire dl_table_free;
  wire ul_rel_req;
  wire ul_rel_bank;
  wire dl_rel_req;
  wire dl_rel_bank;
  wire mrel_req;
  wire mrel_bank;
  wire alloc_ul;
  wire alloc_dl;
  wire [TAG_JID_W-1:0] alloc_jid;
  wire [1:0] alloc_mod;
  wire [D2_LAY_W-1:0] alloc_layers;
  wire [1:0] alloc_kind;
  wire [ITER_W-1:0] alloc_iter;
  wire alloc_bank;
  wire [IDX_W-1:0] alloc_tsym;
  wire [SLOT_W-1:0] alloc_slot;
  wire [SYM_W-1:0] alloc_sym;
  wire [PRB_W-1:0] alloc_prb0;
  wire [PRB_W-1:0] alloc_nprb;
  wire [PRB_W-1:0] alloc_p1;
  wire [1:0] alloc_bundle;
  wire [AW-1:0] alloc_addr;
  wire [PRB_LLR_BITS_W-1:0] alloc_bpv12;
  wire [CYC_W-1:0] alloc_deadline;
  wire [CYC_W-1:0] alloc_lead;

  mtr_sched_head #(
      .ANT   (ANT),
      .LAY   (LAY),
      .TEN   (TEN),
      .IDX_W (IDX_W),
      .EL_W  (EL_W),
      .SPAN  (SPAN),
      .AW    (AW),
      .ROOM_W(ROOM_W),
      .QE_W  (QE_W)
  ) u_head (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_sym_cycles(host_sym_cycles),
      .ten_rst        (ten_rst),
      .ten_in_rst     (ten_in_rst),
      .time_idx       (time_idx),
      .time_cyc       (time_cyc),
      .time_elapsed   (time_elapsed),
      .head_valid     (head_valid),
      .head_entry     (head_entry),
      .head_pop       (head_pop),
      .act_req        (act_req),
      .act_est        (act_est),
      .act_gnt        (act_gnt),
      .claim_ok       (claim_ok),
      .claim_bank     (claim_bank),
      .claim_base     (claim_base),
      .bind_ok        (bind_ok),
      .bind_bank      (bind_bank),
      .bind_base      (bind_base),
      .bind_kind      (bind_kind),
      .bind_layers    (bind_layers),
      .bind_mask      (bind_mask),
      .bind_bundle    (bind_bundle),
      .bind_prb0      (bind_prb0),
      .bind_nprb      (bind_nprb),
      .table_free     (table_free),
      .dl_table_free  (dl_table_free),
      .egr_room       (egr_room),
      .dlq_open_ok    (dlq_open_ok),
      .est_act        (est_act),
      .est_slot       (est_slot),
      .est_ngroups    (est_ngroups),
      .est_budget     (est_budget),
      .est_hold       (est_hold),
      .est_effective  (est_effective),
      .est_layers     (est_layers),
      .est_mask       (est_mask),
      .est_kind       (est_kind),
      .est_bank       (est_bank),
      .est_base       (est_base),
      .est_jid        (est_jid),
      .est_done       (est_done),
      .est_done_jid   (est_done_jid),
      .est_done_nfloor(est_done_nfloor),
      .est_done_fault (est_done_fault),
      .note_req       (note_req),
      .note_cancel    (note_cancel),
      .note_bank      (note_bank),
      .note_gnt       (note_gnt),
      .mrel_req       (mrel_req),
      .mrel_bank      (mrel_bank),
      .rel_gnt        (rel_gnt),
      .hpost_valid    (hpost_valid),
      .hpost_jid      (hpost_jid),
      .hpost_status   (hpost_status),
      .epost_valid    (epost_valid),
      .epost_jid      (epost_jid),
      .epost_status   (epost_status),
      .epost_info     (epost_info),
      .open           (open),
      .open_jid       (open_jid),
      .dopen          (dopen),
      .dopen_jid      (dopen_jid),
      .dopen_slot     (dopen_slot),
      .dopen_sym      (dopen_sym),
      .alloc_ul       (alloc_ul),
      .alloc_dl       (alloc_dl),
      .alloc_jid      (alloc_jid),
      .alloc_mod      (alloc_mod),
      .alloc_layers   (alloc_layers),
      .alloc_kind     (alloc_kind),
      .alloc_iter     (alloc_iter),
      .alloc_bank     (alloc_bank),
      .alloc_tsym     (alloc_tsym),
      .alloc_slot     (alloc_slot),
      .alloc_sym      (alloc_sym),
      .alloc_prb0     (alloc_prb0),
      .alloc_nprb     (alloc_nprb),
      .alloc_p1       (alloc_p1),
      .alloc_bundle   (alloc_bundle),
      .alloc_addr     (alloc_addr),
      .alloc_bpv12    (alloc_bpv12),
      .alloc_deadline (alloc_deadline),
      .alloc_lead     (alloc_lead)
  );

  // BANK RELEASE AND STATUS
  assign rel_req   = mrel_req || ul_rel_req || dl_rel_req;
  assign rel_bank  = mrel_req ? mrel_bank : ul_rel_req ? ul_rel_bank : dl_rel_bank;
  assign status_rx = rx_act;

  // CANDIDATE OF THE TENANT
  // UL and DL batches of one tenant take turns when both are ready, so the UL tail of one slot and
  // the DL head of the next run side by side.
  wire ul_rdy;
  wire dl_rdy;
  wire [TAG_JID_W-1:0] ul_jid;
  wire [TAG_JID_W-1:0] dl_jid;
  wire [1:0] ul_mod;
  wire [1:0] dl_mod;
  wire [D2_LAY_W-1:0] ul_lay;
  wire [D2_LAY_W-1:0] dl_lay;
  wire [BATCH_PRB_W-1:0] ul_n;
  wire [BATCH_PRB_W-1:0] dl_n;
  wire [AW-1:0] ul_addr;
  wire [AW-1:0] dl_addr;
  wire ul_lastj;
  wire dl_lastj;
  wire ul_start;
  wire dl_start;
  wire [CYC_W-1:0] ul_cost;
  wire [CYC_W-1:0] dl_cost;
  wire [CYC_W-1:0] ul_need;
  wire [CYC_W-1:0] dl_need;
  wire [1:0] ul_kind;
  wire [1:0] dl_kind;
  wire [ITER_W-1:0] ul_iter;
  wire [ITER_W-1:0] dl_iter;
  wire ul_aslot;
  wire dl_aslot;
  wire [CYC_W-1:0] auto_extra;
  wire [CYC_W-1:0] ul_tiles;
  wire [CYC_W-1:0] dl_tiles;
  /* verilator lint_off UNUSEDSIGNAL */  // the status word counts UL jobs only
  wire [JOB_CNT_W-1:0] dl_jobs;
  wire [CYC_W-1:0] dl_extra_unused;
  wire dl_judged_unused;
  wire dl_admm_free_unused;
  wire dl_room_alone_unused;
  wire dl_size_short_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  reg turn_dl;
  reg last_dl;  // the batch chosen last was a DL batch

  // A DL batch waits for FIFO room on its own, so DL backpressure never holds the tenant's UL batches.
  wire dl_rdy_raw;
  wire ul_fresh;
  wire dl_fresh;
  wire ul_abort_set;
  wire dl_abort_set;
  wire [BATCH_W-1:0] dl_v = {dl_n, 3'd0} + {1'b0, dl_n, 2'd0};
  wire dl_room = ({1'b0, dlq_room} >= (dl_commit + {{(DL_COMMIT_W - BATCH_W) {1'b0}}, dl_v}));
  assign dl_rdy = dl_rdy_raw && dl_room;
  wire sel_dl = dl_rdy && (!ul_rdy || turn_dl);
  wire [CYC_W-1:0] sel_cost = sel_dl ? dl_cost : ul_cost;
  wire [CYC_W-1:0] sel_need = sel_dl ? dl_need : ul_need;

  // DRAIN OFFER
  // The ops of an item in the issue stage own slots whose tags the drain count shows two cycles
  // later, so the count is trusted only two cycles after the tenant's last item left.
  wire ul_judged;
  wire ul_admm_free;
  wire ul_room_alone;
  wire ul_size_short;
  reg item_q;
  reg [TAG_JID_W-1:0] slot_jid[0:ASLOTS-1];
  wire in_reset = ten_rst || ten_in_rst;
  wire same_job_free = ul_admm_free && (ul_jid == slot_jid[drain_aslot]);
  wire drain_want = !in_reset && (drain_cnt != {BATCH_W{1'b0}}) && !hold_busy && !ten_item && !item_q &&
      !ul_rdy && !dl_rdy && ul_judged && (ul_size_short || (!same_job_free && !ul_room_alone));
  wire [CYC_W-1:0] drain_len = {{(CYC_W - BATCH_W) {1'b0}}, drain_cnt};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q <= 1'b0;
    end else begin
      item_q <= ten_item;
    end
  end

  always @(posedge clk) begin
    if (adm_start) begin
      slot_jid[adm_start_aslot] <= adm_start_jid;
    end
  end

  // OFFER
  // The arbiter works on the candidate of the cycle before, which cuts the loop from the job table
  // through the class test and the grant back into the table. No offer is made after a change of
  // deficit, turn or abort, so a chosen offer is still the current candidate.
  reg off_rdy;
  reg off_rsv;
  reg off_dl;
  reg off_drain;

  reg [CYC_W-1:0] off_cost;
  reg [CYC_W-1:0] off_tiles;
  /* verilator lint_off UNUSEDSIGNAL */  // the class of the offer, kept for the bound checker
  reg [CYC_W-1:0] off_need;
  /* verilator lint_on UNUSEDSIGNAL */
  wire off_quiet = !choose_gnt && !sym_stb && !auto_admm && !ul_abort_set && !dl_abort_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_rdy   <= 1'b0;
      off_drain <= 1'b0;
    end else begin
      off_rdy   <= (ul_rdy || dl_rdy || drain_want) && off_quiet;
      off_drain <= !ul_rdy && !dl_rdy && drain_want;
    end
  end

  wire batch_rdy = ul_rdy || dl_rdy;
  always @(posedge clk) begin
    off_rsv <= batch_rdy ? (deficit >= sel_need) : (deficit >= drain_len);
    off_dl <= sel_dl;
    off_cost <= batch_rdy ? sel_cost : drain_len;
    off_tiles <= !batch_rdy ? {CYC_W{1'b0}} : sel_dl ? dl_tiles : ul_tiles;
    off_need <= batch_rdy ? sel_need : drain_len;
    drain_egress <= ul_size_short;
    drain_jid <= slot_jid[drain_aslot];
  end

  assign cand_cost  = off_cost;
  assign cand_tiles = off_tiles;

  assign cand_rdy   = off_rdy && (off_drain || (off_dl ? dl_fresh : ul_fresh));
  assign cand_dl    = off_dl && !off_drain;
  assign cand_drain = off_drain;
  assign cand_jid   = off_dl ? dl_jid : ul_jid;
  assign cand_mod   = off_dl ? dl_mod : ul_mod;
  assign cand_lay   = off_dl ? dl_lay : ul_lay;
  assign cand_n     = off_dl ? dl_n : ul_n;
  assign cand_addr  = off_dl ? dl_addr : ul_addr;
  assign cand_lastj = off_dl ? dl_lastj : ul_lastj;
  assign cand_start = off_dl ? dl_start : ul_start;
  assign cand_kind  = off_dl ? dl_kind : ul_kind;
  assign cand_iter  = off_dl ? dl_iter : ul_iter;
  assign cand_aslot = off_dl ? dl_aslot : ul_aslot;
  assign cand_rsv   = off_rsv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_dl <= 1'b0;
      last_dl <= 1'b0;
      deficit <= {CYC_W{1'b0}};
    end else begin
      if (choose_gnt && !off_drain) begin
        turn_dl <= !off_dl;
        last_dl <= off_dl;
      end
      if (sym_stb) begin
        deficit <= cfg_rsv;
      end else if (choose_gnt && choose_rsv) begin
        deficit <= deficit - cand_cost;
      end else if (auto_admm) begin
        deficit <= (deficit > auto_extra) ? deficit - auto_extra : {CYC_W{1'b0}};
      end
    end
  end

  // The wait level of mtr_admm rises in the cycle after a start, so the start covers its own cycle.
  wire tile_hold = tile_wait || adm_start;

  mtr_sched_ul #(
      .ANT   (ANT),
      .LAY   (LAY),
      .TEN   (TEN),
      .DL    (0),
      .IDX_W (IDX_W),
      .EL_W  (EL_W),
      .SPAN  (SPAN),
      .AW    (AW),
      .POS_W (POS_W),
      .ROOM_W(ROOM_W)
  ) u_ul (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_sym_cycles(host_sym_cycles),
      .ten_rst        (ten_rst),
      .ten_in_rst     (ten_in_rst),
      .time_idx       (time_idx),
      .time_cyc       (time_cyc),
      .time_elapsed   (time_elapsed),
      .alloc          (alloc_ul),
      .alloc_jid      (alloc_jid),
      .alloc_mod      (alloc_mod),
      .alloc_layers   (alloc_layers),
      .alloc_kind     (alloc_kind),
      .alloc_iter     (alloc_iter),
      .alloc_bank     (alloc_bank),
      .alloc_tsym     (alloc_tsym),
      .alloc_slot     (alloc_slot),
      .alloc_sym      (alloc_sym),
      .alloc_prb0     (alloc_prb0),
      .alloc_nprb     (alloc_nprb),
      .alloc_p1       (alloc_p1),
      .alloc_bundle   (alloc_bundle),
      .alloc_addr     (alloc_addr),
      .alloc_bpv12    (alloc_bpv12),
      .alloc_limit    (alloc_deadline),
      .table_free     (table_free),
      .rel_req        (ul_rel_req),
      .rel_bank       (ul_rel_bank),
      .rel_gnt        (rel_gnt && !mrel_req),
      .rx_act         (rx_act),
      .rx_slot        (rx_slot),
      .rx_sym         (rx_sym),
      .rx_nvec        (rx_nvec),
      .rx_jid         (rx_jid),
      .rx_next_act    (rx_next_act),
      .rx_next_slot   (rx_next_slot),
      .rx_next_sym    (rx_next_sym),
      .rx_next_nvec   (rx_next_nvec),
      .rx_next_jid    (rx_next_jid),
      .rx_done        (rx_done),
      .rx_status      (rx_status),
      .avail          (avail),
      .egr_room       (egr_room),
      .egr_size       (egr_size),
      .skip_req       (skip_req),
      .skip_cnt       (skip_cnt),
      .skip_gnt       (skip_gnt),
      .term_req       (term_req),
      .term_jid       (term_jid),
      .term_status    (term_status),
      .term_gnt       (term_gnt),
      .closed         (closed),
      .closed_jid     (closed_jid),
      .closed_status  (closed_status),
      .cand_rdy       (ul_rdy),
      .cand_jid       (ul_jid),
      .cand_mod       (ul_mod),
      .cand_lay       (ul_lay),
      .cand_n         (ul_n),
      .cand_addr      (ul_addr),
      .cand_lastj     (ul_lastj),
      .cand_start     (ul_start),
      .cand_cost      (ul_cost),
      .cand_need      (ul_need),
      .cand_kind      (ul_kind),
      .cand_iter      (ul_iter),
      .cand_aslot     (ul_aslot),
      .cand_tiles     (ul_tiles),
      .cand_fresh     (ul_fresh),
      .cand_judged    (ul_judged),
      .cand_admm_free (ul_admm_free),
      .cand_room_alone(ul_room_alone),
      .cand_size_short(ul_size_short),
      .abort_set      (ul_abort_set),
      .choose_gnt     (choose_gnt && !off_dl && !off_drain),
      .slot_busy      (slot_busy),
      .pf_tready      (pf_tready),
      .tile_wait      (tile_hold),
      .slot_rel       (slot_rel),
      .slot_rel_slot  (slot_rel_slot),
      .auto_extra     (auto_extra),
      .pop            (pop),
      .lastj_issued   (lastj_issued),
      .lastj_jid      (lastj_jid),
      .pf_fault       (pf_fault && !last_dl),
      .dm_valid       (dm_valid),
      .dm_bits        (dm_bits),
      .upost_valid    (upost_valid),
      .upost_jid      (upost_jid),
      .upost_status   (upost_status),
      .status_jobs    (status_jobs)
  );

  mtr_sched_ul #(
      .ANT   (ANT),
      .LAY   (LAY),
      .TEN   (TEN),
      .DL    (1),
      .IDX_W (IDX_W),
      .EL_W  (EL_W),
      .SPAN  (SPAN),
      .AW    (AW),
      .POS_W (POS_W),
      .ROOM_W(ROOM_W)
  ) u_dl (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_sym_cycles(host_sym_cycles),
      .ten_rst        (ten_rst),
      .ten_in_rst     (ten_in_rst),
      .time_idx       (time_idx),
      .time_cyc       (time_cyc),
      .time_elapsed   (time_elapsed),
      .alloc          (alloc_dl),
      .alloc_jid      (alloc_jid),
      .alloc_mod      (alloc_mod),
      .alloc_layers   (alloc_layers),
      .alloc_kind     (alloc_kind),
      .alloc_iter     (alloc_iter),
      .alloc_bank     (alloc_bank),
      .alloc_tsym     (alloc_tsym),
      .alloc_slot     (alloc_slot),
      .alloc_sym      (alloc_sym),
      .alloc_prb0     (alloc_prb0),
      .alloc_nprb     (alloc_nprb),
      .alloc_p1       (alloc_p1),
      .alloc_bundle   (alloc_bundle),
      .alloc_addr     (alloc_addr),
      .alloc_bpv12    ({PRB_LLR_BITS_W{1'b0}}),
      .alloc_limit    (alloc_lead),
      .table_free     (dl_table_free),
      .rel_req        (dl_rel_req),
      .rel_bank       (dl_rel_bank),
      .rel_gnt        (rel_gnt && !mrel_req && !ul_rel_req),
      .rx_act         (lrx_act),
      .rx_slot        (lrx_slot),
      .rx_sym         (lrx_sym),
      .rx_nvec        (lrx_nvec),
      .rx_jid         (lrx_jid),
      .rx_next_act    (lrx_next_act),
      .rx_next_slot   (lrx_next_slot),
      .rx_next_sym    (lrx_next_sym),
      .rx_next_nvec   (lrx_next_nvec),
      .rx_next_jid    (lrx_next_jid),
      .rx_done        (lrx_done),
      .rx_status      (lrx_status),
      .avail          (lavail),
      .egr_room       ({ROOM_W{1'b1}}),
      .egr_size       ({ROOM_W{1'b1}}),
      .skip_req       (lskip_req),
      .skip_cnt       (lskip_cnt),
      .skip_gnt       (lskip_gnt),
      .term_req       (dterm_req),
      .term_jid       (dterm_jid),
      .term_status    (dterm_status),
      .term_gnt       (dterm_gnt),
      .closed         (dclosed),
      .closed_jid     (dclosed_jid),
      .closed_status  (dclosed_status),
      .cand_rdy       (dl_rdy_raw),
      .cand_jid       (dl_jid),
      .cand_mod       (dl_mod),
      .cand_lay       (dl_lay),
      .cand_n         (dl_n),
      .cand_addr      (dl_addr),
      .cand_lastj     (dl_lastj),
      .cand_start     (dl_start),
      .cand_cost      (dl_cost),
      .cand_need      (dl_need),
      .cand_kind      (dl_kind),
      .cand_iter      (dl_iter),
      .cand_aslot     (dl_aslot),
      .cand_tiles     (dl_tiles),
      .cand_fresh     (dl_fresh),
      .cand_judged    (dl_judged_unused),
      .cand_admm_free (dl_admm_free_unused),
      .cand_room_alone(dl_room_alone_unused),
      .cand_size_short(dl_size_short_unused),
      .abort_set      (dl_abort_set),
      .choose_gnt     (choose_gnt && off_dl && !off_drain),
      .slot_busy      ({ASLOTS{1'b0}}),
      .pf_tready      (1'b1),
      .tile_wait      (1'b0),
      .slot_rel       (1'b0),
      .slot_rel_slot  (1'b0),
      .auto_extra     (dl_extra_unused),
      .pop            (lpop),
      .lastj_issued   (dl_lastj_issued),
      .lastj_jid      (lastj_jid),
      .pf_fault       (pf_fault && last_dl),
      .dm_valid       (1'b0),
      .dm_bits        (dm_bits),
      .upost_valid    (dpost_valid),
      .upost_jid      (dpost_jid),
      .upost_status   (dpost_status),
      .status_jobs    (dl_jobs)
  );

endmodule
