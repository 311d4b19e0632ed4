// Array issue: next-batch choice, record prefetch and one full op per cycle.

module mtr_sched_issue #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    cand_rdy,
    cand_rsv,
    cand_kind,
    cand_iter,
    cand_aslot,
    cand_dl,
    cand_jid,
    cand_mod,
    cand_lay,
    cand_n,
    cand_addr,
    cand_lastj,
    cand_start,
    cand_drain,
    choose_gnt,
    choose_rsv,
    gate,
    host_rsv,
    cand_cost,
    cand_tiles,
    turn_credit,
    turn_quantum,
    turn_round,
    turn_late,
    turn_late_ops,
    choose_slot,
    sch_ap_pf_valid,
    sch_ap_pf_tenant,
    sch_ap_pf_job_start,
    sch_ap_pf_ul,
    sch_ap_pf_addr,
    sch_ap_pf_aslot,
    ap_sch_pf_ready,
    ap_sch_pf_done,
    ap_sch_pf_fault,
    ap_sch_pf_kind,
    sch_ap_pf_drop,
    pf_fault_ten,
    slot_rel,
    slot_rel_slot,
    auto_admm,
    adm_sch_tile_next,
    sch_adm_start_valid,
    sch_adm_start_tenant,
    sch_adm_start_aslot,
    sch_adm_start_iter,
    sch_adm_start_nvec,
    sch_adm_start_meta,
    sch_ap_op_valid,
    sch_ap_op_meta,
    sch_io_rd_valid,
    sch_io_rd_tenant,
    sch_io_lrd_valid,
    sch_io_lrd_tenant,
    sch_adm_own_valid,
    sch_adm_own_tenant,
    hold_busy,
    ten_item,
    dl_commit
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = CMEM_AW;
  localparam SLOT_WORDS = TREC_WORDS;
  localparam PF_LEAD_INT = REC_WORDS + SLOT_WORDS + 5;
  localparam AGE_W = 6;  // cycles since an accept, saturating
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [BATCH_W-1:0] LAST_OP = 1;  // ops left in the last op of a batch
  localparam DL_LAT = 13;  // op issue to DL FIFO room, with margin
  // The demapper needs LAY / 2 + 11 cycles from a header to its parameters, which a short record
  // prefetch at small sizes does not cover. Space accepts and hold the first op to keep it ahead.
  localparam DM_PROMOTE_INT = LAY / 2 + 7;  // accept to the promote of its batch
  localparam DM_CHOOSE_INT = LAY / 2 + 10;  // accept to the next choice
  localparam [AGE_W-1:0] DM_PROMOTE = DM_PROMOTE_INT[AGE_W-1:0];
  localparam [AGE_W-1:0] DM_CHOOSE = DM_CHOOSE_INT[AGE_W-1:0];
  localparam AHEAD_W = BATCH_W + 1;  // slots of the current item and the hold behind it
  localparam [AHEAD_W-1:0] AHEAD_LEAD = PF_LEAD_INT[AHEAD_W-1:0];
  localparam [AHEAD_W-1:0] MERGE_LEAD = AHEAD_LEAD + 1'b1;

  input wire clk;
  input wire rst_n;

  // CANDIDATES
  input wire [TEN-1:0] cand_rdy;
  input wire [TEN-1:0] cand_rsv;  // deficit covers the candidate's cost
  input wire [TEN*D2_KIND_W-1:0] cand_kind;  // bank kind
  input wire [TEN*ITER_W-1:0] cand_iter;
  input wire [TEN-1:0] cand_aslot;
  input wire [TEN-1:0] cand_dl;
  input wire [TEN*TAG_JID_W-1:0] cand_jid;
  input wire [TEN*D2_MOD_W-1:0] cand_mod;
  input wire [TEN*D2_LAY_W-1:0] cand_lay;
  input wire [TEN*BATCH_PRB_W-1:0] cand_n;
  input wire [TEN*AW-1:0] cand_addr;
  input wire [TEN-1:0] cand_lastj;
  input wire [TEN-1:0] cand_start;  // the offer is the first batch of its job
  input wire [TEN-1:0] cand_drain;  // the offer is a drain turn of cand_cost slots
  output wire [TEN-1:0] choose_gnt;
  output wire choose_rsv;  // class of the choice
  input wire [TEN-1:0] gate;  // tenant in soft reset

  // TURN CREDITS
  input wire [TEN*CYC_W-1:0] host_rsv;
  input wire [TEN*CYC_W-1:0] cand_cost;  // charge of the offer at its choice
  input wire [TEN*CYC_W-1:0] cand_tiles;  // tile term of the offer, charged late for AUTO
  output wire [TEN*CREDIT_W-1:0] turn_credit;
  output wire [TEN*TURN_Q_W-1:0] turn_quantum;
  output wire turn_round;  // a choice in this cycle ends a round
  output reg [TEN-1:0] turn_late;
  output reg [CYC_W-1:0] turn_late_ops;
  output wire choose_slot;  // the array can take a choice in this cycle

  // PREFETCH
  output reg sch_ap_pf_valid;
  output reg [TEN_W-1:0] sch_ap_pf_tenant;
  output reg sch_ap_pf_job_start;
  output reg sch_ap_pf_ul;  // the batch belongs to an UL job
  output reg [AW-1:0] sch_ap_pf_addr;
  output reg sch_ap_pf_aslot;
  input wire ap_sch_pf_ready;
  input wire ap_sch_pf_done;
  input wire ap_sch_pf_fault;
  input wire [1:0] ap_sch_pf_kind;
  output reg sch_ap_pf_drop;  // the loaded record will never be swapped in
  output reg [TEN-1:0] pf_fault_ten;

  // ADMM SLOTS AND BATCHES
  output wire [TEN-1:0] slot_rel;
  output wire [TEN-1:0] slot_rel_slot;
  output reg [TEN-1:0] auto_admm;
  input wire adm_sch_tile_next;
  output wire sch_adm_start_valid;
  output wire [TEN_W-1:0] sch_adm_start_tenant;
  output reg sch_adm_start_aslot;
  output reg [ITER_W-1:0] sch_adm_start_iter;
  output reg [BATCH_W-1:0] sch_adm_start_nvec;
  output reg [OPM_W-1:0] sch_adm_start_meta;

  // OPS
  output wire sch_ap_op_valid;
  output wire [OPM_W-1:0] sch_ap_op_meta;
  output wire sch_io_rd_valid;
  output wire [TEN_W-1:0] sch_io_rd_tenant;
  output wire sch_io_lrd_valid;
  output wire [TEN_W-1:0] sch_io_lrd_tenant;
  output reg [DL_COMMIT_W-1:0] dl_commit;  // DL vectors chosen and not yet in the DL FIFO

  // DRAIN TURNS
  output reg sch_adm_own_valid;
  output reg [TEN_W-1:0] sch_adm_own_tenant;
  output reg [TEN-1:0] hold_busy;  // a drain turn chosen and not yet ended or dropped
  output wire [TEN-1:0] ten_item;  // an item of the tenant is in the issue stage


  // CURRENT ITEM AND NEXT BATCH
  reg cur_valid;
  reg cur_hold;  // the current item is a drain turn
  reg [BATCH_W-1:0] cur_left;
  reg cur_first;
  reg [TEN_W-1:0] cur_ten;
  reg [TAG_JID_W-1:0] cur_jid;
  reg [1:0] cur_mod;
  reg [D2_LAY_W-1:0] cur_lay;
  reg cur_lastj;
  reg [OPM_PATH_W-1:0] cur_path;
  reg cur_aslot;
  reg [ITER_W-1:0] cur_iter;
  reg [BATCH_PRB_W-1:0] cur_n;
  reg cur_dl;

  reg nxt_valid;
  reg nxt_done;
  reg nxt_drop;
  reg [TEN_W-1:0] nxt_ten;
  reg [TAG_JID_W-1:0] nxt_jid;
  reg [1:0] nxt_mod;
  reg [D2_LAY_W-1:0] nxt_lay;
  reg [BATCH_PRB_W-1:0] nxt_n;
  reg nxt_lastj;
  reg nxt_slotted;  // holds an ADMM slot reservation
  reg nxt_auto;
  reg nxt_rsv;
  reg nxt_aslot;
  reg [ITER_W-1:0] nxt_iter;
  reg nxt_admm;  // the prefetched record is an ADMM record
  reg nxt_dl;
  reg [CYC_W-1:0] nxt_tiles;
  reg nxt_hold;  // the committed item is a drain turn
  reg [BATCH_W-1:0] nxt_len;  // slots of a committed drain turn

  reg pf_busy;
  reg [AGE_W-1:0] pf_age;  // cycles since the last accept, saturating

  reg [TEN-1:0] gate_q;  // soft reset as the arbiter sees it
  reg [AHEAD_W-1:0] ahead;  // slots left of the current item and the hold behind it
  reg tail_valid;  // a drain turn that follows the current item, moved from the committed position
  reg [TEN_W-1:0] tail_ten;
  reg [BATCH_W-1:0] tail_len;
  reg choose_q;
  reg own_seen;
  reg [TEN_W-1:0] own_last;

  reg op_valid;
  reg [OPM_W-1:0] op_meta;
  reg start_valid;

  // A tile op claimed in this cycle takes the array in the next one, so no full op issues now.
  wire issue = cur_valid && !cur_hold && !gate[cur_ten] && !adm_sch_tile_next;
  wire cur_end = cur_valid && !cur_hold && (gate[cur_ten] || ((cur_left == LAST_OP) && !adm_sch_tile_next));
  // A hold is cut by the registered reset, so it still takes the slot of the reset cycle.
  wire hold_cut = cur_valid && cur_hold && gate_q[cur_ten];
  wire hold_take = cur_valid && cur_hold && !gate_q[cur_ten] && !adm_sch_tile_next;
  wire hold_end = hold_take && (cur_left == LAST_OP);
  wire cur_free = !cur_valid || cur_end || hold_cut || hold_end;
  wire pf_ok = nxt_done || (pf_busy && ap_sch_pf_done && !ap_sch_pf_fault);
  wire nxt_batch = nxt_valid && !nxt_hold;
  wire nxt_dead = nxt_drop || gate[nxt_ten];
  wire dm_ready = (pf_age >= DM_PROMOTE);

  // COMMITTED ITEM
  // A committed drain turn, like a hold that is current, is cut by the registered reset.
  wire hold_lost = nxt_valid && nxt_hold && gate_q[nxt_ten];
  wire tail_lost = tail_valid && gate_q[tail_ten];
  wire tail_promote = tail_valid && !gate_q[tail_ten] && cur_free;
  wire hold_promote = nxt_valid && nxt_hold && !gate_q[nxt_ten] && cur_free && !tail_valid;
  wire promote = nxt_batch && !nxt_dead && pf_ok && dm_ready && cur_free && !tail_valid;
  // A committed drain turn that fits with the current item in PF_LEAD + 1 slots moves behind it and
  // frees the committed position. The next batch is then chosen as it would be behind a batch, so
  // the array does not idle after a short turn for the prefetch of the batch chosen after it.
  wire merge = nxt_valid && nxt_hold && !gate_q[nxt_ten] && !tail_valid && !cur_free &&
      (({1'b0, cur_left} + {1'b0, nxt_len}) <= MERGE_LEAD);
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  wire [3:0] items_waiting = {3'd0, nxt_valid} + {3'd0, tail_valid} + {3'd0, cur_valid && !cur_hold && cur_first};
  /* verilator lint_on UNUSEDSIGNAL */
  wire pf_fault_now = pf_busy && ap_sch_pf_done && ap_sch_pf_fault;
  wire pf_admm = (ap_sch_pf_kind == KIND_ADMM);
  wire pf_end = pf_busy && ap_sch_pf_done;
  wire drop = nxt_batch && nxt_dead && (nxt_done || (pf_busy && ap_sch_pf_done));
  wire [TEN_W-1:0] op_ten;
  wire cur_lost = cur_valid && !cur_hold && cur_first && gate[cur_ten];
  wire op_lost = op_valid && op_meta[OPM_FIRST_BIT] && gate[op_ten];
  // Choices are at least two cycles apart, so every choice sees the credits of the one before. A hold
  // that becomes current at once leaves no committed item to space them.
  wire slot_free = !nxt_valid && !choose_q && !pf_busy && ap_sch_pf_ready && (pf_age >= DM_CHOOSE);
  wire choose_time = !(cur_valid && !cur_hold && cur_first) && (ahead <= AHEAD_LEAD);
  wire [TEN-1:0] rr_gnt;
  wire choose = slot_free && choose_time && (rr_gnt != {TEN{1'b0}});
  wire pick_drain;
  wire choose_batch = choose && !pick_drain;
  wire choose_hold = choose && pick_drain;
  // A drain chosen while the current position frees becomes the current item at once.
  wire hold_direct = choose_hold && cur_free && !tail_valid;

  assign choose_slot = slot_free && choose_time;

  // CLASSES
  // Slack requests count only when no tenant requests in the reserved class. An offer is never made
  // in a reset cycle, so the gate is left off the requests. A choice in the first cycle of a soft
  // reset is dropped like any batch whose tenant goes into reset before its first op.
  wire [TEN-1:0] req_ready = cand_rdy;
  wire [TEN-1:0] req_rsv = req_ready & cand_rsv;
  wire any_rsv = (req_rsv != {TEN{1'b0}});

  wire round_end;

  mtr_sched_turn #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_turn (
      .clk      (clk),
      .rst_n    (rst_n),
      .host_rsv (host_rsv),
      .req      (any_rsv ? req_rsv : req_ready),
      .advance  (choose),
      .cost     (cand_cost),
      .late     (turn_late),
      .late_ops (turn_late_ops),
      .gnt      (rr_gnt),
      .round_end(round_end),
      .credit   (turn_credit),
      .quantum  (turn_quantum)
  );

  assign turn_round = choose && round_end;

  assign choose_gnt = choose ? rr_gnt : {TEN{1'b0}};
  assign choose_rsv = any_rsv;

  // SLOT RESERVATIONS
  // A reservation ends at the batch start, when mtr_admm marks the slot busy from the next cycle,
  // or when the batch never starts in the slot (MMSE record of an AUTO bank, fault or drop).
  wire rel_nxt = nxt_batch && nxt_slotted && ((pf_end && (ap_sch_pf_fault || !pf_admm || nxt_dead)) ||
      (drop && nxt_done));
  genvar g;
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_rel
      assign slot_rel[g] = (sch_adm_start_valid && (sch_adm_start_tenant == g)) ||
          (rel_nxt && (nxt_ten == g));
      assign slot_rel_slot[g] = (sch_adm_start_valid && (sch_adm_start_tenant == g)) ?
          sch_adm_start_aslot : nxt_aslot;
    end
  endgenerate

  assign pick_drain = ((rr_gnt & cand_drain) != {TEN{1'b0}});

  reg [TEN_W-1:0] pick;
  wire [BATCH_W-1:0] pick_len = cand_cost[pick*CYC_W+:BATCH_W];
  integer i;
  always @* begin
    pick = {TEN_W{1'b0}};
    for (i = 0; i < TEN; i = i + 1) begin
      if (rr_gnt[i]) begin
        pick = i[TEN_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid       <= 1'b0;
      cur_hold        <= 1'b0;
      cur_left        <= {BATCH_W{1'b0}};
      cur_first       <= 1'b0;
      nxt_valid       <= 1'b0;
      nxt_hold        <= 1'b0;
      nxt_done        <= 1'b0;
      nxt_drop        <= 1'b0;
      pf_busy         <= 1'b0;
      pf_age          <= AGE_MAX;
      sch_ap_pf_drop  <= 1'b0;
      sch_ap_pf_valid <= 1'b0;
      pf_fault_ten    <= {TEN{1'b0}};
      op_valid        <= 1'b0;
      start_valid     <= 1'b0;
      auto_admm       <= {TEN{1'b0}};
      turn_late       <= {TEN{1'b0}};
    end else begin
      sch_ap_pf_valid <= choose_batch;
      sch_ap_pf_drop  <= 1'b0;
      pf_fault_ten    <= {TEN{1'b0}};
      op_valid        <= issue;
      start_valid     <= issue && cur_first && (cur_path == PATH_ADMM);
      auto_admm       <= {TEN{1'b0}};
      turn_late       <= {TEN{1'b0}};
      // The deficit takes the tile term of a reserved AUTO batch only, the turn credit of every one,
      // also of a batch that its tenant's soft reset drops.
      if (pf_end && !ap_sch_pf_fault && pf_admm && nxt_batch && nxt_auto) begin
        auto_admm[nxt_ten] <= nxt_rsv && !nxt_dead;
        turn_late[nxt_ten] <= 1'b1;
      end

      // current item
      if (tail_promote || hold_promote || hold_direct) begin
        cur_valid <= 1'b1;
        cur_hold  <= 1'b1;
        cur_left  <= tail_promote ? tail_len : hold_promote ? nxt_len : pick_len;
        cur_first <= 1'b0;
      end else if (promote) begin
        cur_valid <= 1'b1;
        cur_hold  <= 1'b0;
        cur_left  <= {nxt_n, 3'd0} + {1'b0, nxt_n, 2'd0};
        cur_first <= 1'b1;
      end else if (cur_free) begin
        cur_valid <= 1'b0;
        cur_hold  <= 1'b0;
      end else if (issue || hold_take) begin
        cur_left  <= cur_left - 1'b1;
        cur_first <= 1'b0;
      end

      // prefetch state
      if (sch_ap_pf_valid) begin
        pf_age <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end else if (pf_age != AGE_MAX) begin
        pf_age <= pf_age + 1'b1;
      end
      if (choose_batch) begin
        pf_busy <= 1'b1;
      end else if (ap_sch_pf_done) begin
        pf_busy <= 1'b0;
      end
      if (choose_batch || (choose_hold && !hold_direct)) begin
        nxt_valid <= 1'b1;
        nxt_hold  <= choose_hold;
        nxt_done  <= 1'b0;
        nxt_drop  <= 1'b0;
      end else if (promote || hold_promote || hold_lost || merge) begin
        nxt_valid <= 1'b0;
        nxt_hold  <= 1'b0;
      end else if (pf_fault_now && nxt_batch) begin
        nxt_valid <= 1'b0;
        sch_ap_pf_drop <= 1'b1;
        if (!gate[nxt_ten]) begin
          pf_fault_ten[nxt_ten] <= 1'b1;
        end
      end else if (drop) begin
        nxt_valid <= 1'b0;
        sch_ap_pf_drop <= 1'b1;
      end else begin
        if (pf_end) begin
          nxt_done <= 1'b1;
        end
        if (nxt_batch && gate[nxt_ten]) begin
          nxt_drop <= 1'b1;
        end
      end

      // A soft reset that stops a batch before its first op leaves the record in the shadow set.
      if (cur_lost || op_lost) begin
        sch_ap_pf_drop <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (choose_batch) begin
      nxt_ten <= pick;
      nxt_jid <= cand_jid[pick*TAG_JID_W+:TAG_JID_W];
      nxt_mod <= cand_mod[pick*D2_MOD_W+:D2_MOD_W];
      nxt_lay <= cand_lay[pick*D2_LAY_W+:D2_LAY_W];
      nxt_n <= cand_n[pick*BATCH_PRB_W+:BATCH_PRB_W];
      nxt_lastj <= cand_lastj[pick];
      sch_ap_pf_tenant <= pick;
      sch_ap_pf_addr <= cand_addr[pick*AW+:AW];
      sch_ap_pf_aslot <= cand_aslot[pick];
      sch_ap_pf_job_start <= cand_start[pick];
      sch_ap_pf_ul <= !cand_dl[pick];
      nxt_slotted <= (cand_kind[pick*D2_KIND_W+:D2_KIND_W] == KIND_ADMM) || (cand_kind[pick*D2_KIND_W+:D2_KIND_W] == KIND_AUTO);
      nxt_auto <= (cand_kind[pick*D2_KIND_W+:D2_KIND_W] == KIND_AUTO);
      nxt_rsv <= any_rsv;
      nxt_aslot <= cand_aslot[pick];
      nxt_iter <= cand_iter[pick*ITER_W+:ITER_W];
      nxt_admm <= 1'b0;
      nxt_dl <= cand_dl[pick];
      nxt_tiles <= cand_tiles[pick*CYC_W+:CYC_W];
    end else if (choose_hold) begin
      nxt_ten <= pick;
      nxt_len <= pick_len;
    end else if (pf_end) begin
      nxt_admm <= nxt_slotted && pf_admm;
    end
    if (merge) begin
      tail_ten <= nxt_ten;
      tail_len <= nxt_len;
    end
    if (tail_promote) begin
      cur_ten <= tail_ten;
      cur_dl  <= 1'b0;
    end else if (hold_promote) begin
      cur_ten <= nxt_ten;
      cur_dl  <= 1'b0;
    end else if (hold_direct) begin
      cur_ten <= pick;
      cur_dl  <= 1'b0;
    end else if (promote) begin
      cur_ten <= nxt_ten;
      cur_jid <= nxt_jid;
      cur_mod <= nxt_mod;
      cur_lay <= nxt_lay;
      cur_lastj <= nxt_lastj;
      cur_aslot <= nxt_aslot;
      cur_iter <= nxt_iter;
      cur_n <= nxt_n;
      cur_dl <= nxt_dl;
      cur_path  <= nxt_dl ? PATH_DL : (nxt_done ? nxt_admm : (nxt_slotted && pf_admm)) ? PATH_ADMM :
          PATH_MMSE;
    end
    turn_late_ops <= nxt_tiles;
    op_meta <= {OPM_W{1'b0}};
    op_meta[OPM_TEN_LSB+:TID_W] <= {{(TID_W - TEN_W) {1'b0}}, cur_ten};
    op_meta[OPM_JID_LSB+:TAG_JID_W] <= cur_jid;
    op_meta[OPM_MOD_LSB+:D2_MOD_W] <= cur_mod;
    op_meta[OPM_LAY_LSB+:D2_LAY_W] <= cur_lay;
    op_meta[OPM_FIRST_BIT] <= cur_first;
    op_meta[OPM_LASTB_BIT] <= (cur_left == LAST_OP);
    op_meta[OPM_LASTJ_BIT] <= cur_lastj && (cur_left == LAST_OP);
    op_meta[OPM_PATH_LSB+:OPM_PATH_W] <= cur_path;
    op_meta[OPM_ASLOT_BIT] <= cur_aslot && (cur_path == PATH_ADMM);

    // batch start for mtr_admm, with the first matched-filter op
    sch_adm_start_aslot <= cur_aslot;
    sch_adm_start_iter <= cur_iter;
    sch_adm_start_nvec <= {cur_n, 3'd0} + {1'b0, cur_n, 2'd0};
    sch_adm_start_meta <= {OPM_W{1'b0}};
    sch_adm_start_meta[OPM_TEN_LSB+:TID_W] <= {{(TID_W - TEN_W) {1'b0}}, cur_ten};
    sch_adm_start_meta[OPM_JID_LSB+:TAG_JID_W] <= cur_jid;
    sch_adm_start_meta[OPM_MOD_LSB+:D2_MOD_W] <= cur_mod;
    sch_adm_start_meta[OPM_LAY_LSB+:D2_LAY_W] <= cur_lay;
    sch_adm_start_meta[OPM_LASTJ_BIT] <= cur_lastj;
    sch_adm_start_meta[OPM_PATH_LSB+:OPM_PATH_W] <= PATH_ADMM;
    sch_adm_start_meta[OPM_ASLOT_BIT] <= cur_aslot;
  end

  // A soft reset stops the tenant's ops in the cycle it starts.
  assign op_ten = op_meta[OPM_TEN_LSB+:TEN_W];
  assign sch_ap_op_valid = op_valid && !gate[op_ten];
  assign sch_ap_op_meta = op_meta;
  wire op_dl = (op_meta[OPM_PATH_LSB+:OPM_PATH_W] == PATH_DL);
  assign sch_io_rd_valid   = sch_ap_op_valid && !op_dl;
  assign sch_io_rd_tenant  = op_ten;
  assign sch_io_lrd_valid  = sch_ap_op_valid && op_dl;
  assign sch_io_lrd_tenant = op_ten;

  // DL FIFO COMMITMENT
  // A DL op reaches the FIFO DL_LAT cycles after it issues. Chosen vectors count until then, and
  // vectors that will never issue (soft reset, dropped batch) are taken off at once.
  reg [DL_LAT-1:0] dl_pipe;
  wire [BATCH_PRB_W-1:0] cand_n_pick = cand_n[pick*BATCH_PRB_W+:BATCH_PRB_W];
  wire [BATCH_W-1:0] choose_v = {cand_n_pick, 3'd0} + {1'b0, cand_n_pick, 2'd0};
  wire [BATCH_W-1:0] nxt_v = {nxt_n, 3'd0} + {1'b0, nxt_n, 2'd0};
  wire dl_chosen = choose_batch && cand_dl[pick];
  wire dl_cut = cur_valid && !cur_hold && cur_dl && gate[cur_ten];
  wire dl_gated = op_valid && op_dl && gate[op_ten];
  wire dl_dropped = (drop || pf_fault_now) && nxt_batch && nxt_dl;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_pipe   <= {DL_LAT{1'b0}};
      dl_commit <= {DL_COMMIT_W{1'b0}};
    end else begin
      dl_pipe <= {dl_pipe[DL_LAT-2:0], sch_io_lrd_valid};
      dl_commit <= dl_commit + (dl_chosen ? {{(DL_COMMIT_W - BATCH_W) {1'b0}}, choose_v} : {DL_COMMIT_W{1'b0}}) -
          {{(DL_COMMIT_W - 1) {1'b0}}, dl_pipe[DL_LAT-1]} -
          (dl_cut ? {{(DL_COMMIT_W - BATCH_W) {1'b0}}, cur_left} : {DL_COMMIT_W{1'b0}}) -
          {{(DL_COMMIT_W - 1) {1'b0}}, dl_gated} -
          (dl_dropped ? {{(DL_COMMIT_W - BATCH_W) {1'b0}}, nxt_v} : {DL_COMMIT_W{1'b0}});
    end
  end
  assign sch_adm_start_valid  = start_valid && !gate[op_ten];
  assign sch_adm_start_tenant = op_ten;

  // Slots ahead of the next choice, from the next-state of the current item.
  reg cur_valid_n;
  reg [BATCH_W-1:0] cur_left_n;
  wire tail_valid_n = (tail_valid && !tail_promote && !tail_lost) || merge;
  wire [BATCH_W-1:0] tail_len_n = merge ? nxt_len : tail_len;
  always @* begin
    cur_valid_n = cur_valid;
    cur_left_n  = cur_left;
    if (tail_promote) begin
      cur_valid_n = 1'b1;
      cur_left_n  = tail_len;
    end else if (hold_promote) begin
      cur_valid_n = 1'b1;
      cur_left_n  = nxt_len;
    end else if (hold_direct) begin
      cur_valid_n = 1'b1;
      cur_left_n  = pick_len;
    end else if (promote) begin
      cur_valid_n = 1'b1;
      cur_left_n  = {nxt_n, 3'd0} + {1'b0, nxt_n, 2'd0};
    end else if (cur_free) begin
      cur_valid_n = 1'b0;
    end else if (issue || hold_take) begin
      cur_left_n = cur_left - 1'b1;
    end
  end

  genvar h;
  generate
    for (h = 0; h < TEN; h = h + 1) begin : g_item
      assign ten_item[h] = (cur_valid && (cur_ten == h)) || (nxt_valid && (nxt_ten == h)) ||
          (tail_valid && (tail_ten == h)) || hold_busy[h];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q             <= {TEN{1'b0}};
      ahead              <= {AHEAD_W{1'b0}};
      tail_valid         <= 1'b0;
      choose_q           <= 1'b0;
      hold_busy          <= {TEN{1'b0}};
      own_seen           <= 1'b0;
      own_last           <= {TEN_W{1'b0}};
      sch_adm_own_valid  <= 1'b0;
      sch_adm_own_tenant <= {TEN_W{1'b0}};
    end else begin
      gate_q <= gate;
      ahead <= (cur_valid_n ? {1'b0, cur_left_n} : {AHEAD_W{1'b0}}) +
          (tail_valid_n ? {1'b0, tail_len_n} : {AHEAD_W{1'b0}});
      if (tail_promote || tail_lost) begin
        tail_valid <= 1'b0;
      end else if (merge) begin
        tail_valid <= 1'b1;
      end
      choose_q <= choose;
      for (i = 0; i < TEN; i = i + 1) begin
        if (gate_q[i] || ((hold_end || hold_cut) && (cur_ten == i[TEN_W-1:0]))) begin
          hold_busy[i] <= 1'b0;
        end else if (choose_hold && (pick == i[TEN_W-1:0])) begin
          hold_busy[i] <= 1'b1;
        end
      end

      // slot owner
      if (adm_sch_tile_next) begin
        sch_adm_own_valid <= 1'b0;
      end else if (issue) begin
        sch_adm_own_valid  <= (cur_path != PATH_MMSE);
        sch_adm_own_tenant <= cur_ten;
      end else if (hold_take) begin
        sch_adm_own_valid  <= 1'b1;
        sch_adm_own_tenant <= cur_ten;
      end else begin
        sch_adm_own_valid  <= own_seen;
        sch_adm_own_tenant <= own_last;
      end
      if (issue || hold_take) begin
        own_seen <= 1'b1;
        own_last <= cur_ten;
      end
    end
  end

endmodule
