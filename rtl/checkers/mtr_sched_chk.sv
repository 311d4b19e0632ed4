// Bound assertions for the scheduler: ops, prefetch order, push handshake, queues, completions, turns and share.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    csr_sch_push_valid,
    sch_csr_push_done,
    sch_ap_op_valid,
    sch_ap_op_meta,
    sch_io_rd_valid,
    sch_io_rd_tenant,
    sch_io_lrd_valid,
    sch_io_lrd_tenant,
    sch_io_skip_valid,
    sch_io_skip_tenant,
    sch_io_lskip_valid,
    sch_io_lskip_tenant,
    sch_ap_pf_valid,
    sch_ap_pf_ul,
    ap_sch_pf_done,
    ap_sch_pf_fault,
    ap_sch_pf_ready,
    sch_ap_pf_drop,
    queue_count,
    cq_alloc_count,
    cq_pending,
    sch_csr_cq_count,
    sch_csr_cnt_admit,
    sch_csr_cnt_done,
    sch_csr_cnt_abort,
    sch_io_rx_act,
    sch_io_rx_jid,
    sch_io_rx_next_act,
    sch_io_rx_next_jid,
    io_sch_rx_done,
    sym_stb,
    gate,
    cand_rdy,
    cand_rsv,
    choose_gnt,
    choose_rsv,
    tile_next,
    csr_host_rsv,
    sch_csr_status,
    cand_n,
    cand_kind,
    cand_iter,
    auto_admm,
    sch_adm_start_valid,
    sch_adm_start_tenant,
    sch_adm_start_aslot,
    adm_sch_slot_busy,
    adm_sch_tile_wait,
    io_sch_dlq_room,
    dl_commit,
    turn_credit,
    turn_quantum,
    turn_round,
    turn_late,
    turn_late_ops,
    choose_slot,
    sch_gr_est_act,
    sch_gr_est_jid,
    sch_gr_est_budget,
    cand_drain,
    cand_cost,
    drain_jid,
    drain_egress,
    admit_term,
    admit_jid,
    sch_adm_own_valid,
    hold_take,
    hold_enter,
    hold_enter_ten,
    hold_ten,
    items_waiting,
    item_committed
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire csr_sch_push_valid;
  input wire sch_csr_push_done;
  input wire sch_ap_op_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // tenant and first bit only
  input wire [OPM_W-1:0] sch_ap_op_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sch_io_rd_valid;
  input wire [TEN_W-1:0] sch_io_rd_tenant;
  input wire sch_io_lrd_valid;
  input wire [TEN_W-1:0] sch_io_lrd_tenant;
  input wire sch_io_skip_valid;
  input wire [TEN_W-1:0] sch_io_skip_tenant;
  input wire sch_io_lskip_valid;
  input wire [TEN_W-1:0] sch_io_lskip_tenant;
  input wire sch_ap_pf_valid;
  input wire sch_ap_pf_ul;
  input wire ap_sch_pf_done;
  input wire ap_sch_pf_fault;
  input wire ap_sch_pf_ready;
  input wire sch_ap_pf_drop;
  input wire [TEN*DESCQ_CNT_W-1:0] queue_count;
  input wire [TEN*CPLQ_CNT_W-1:0] cq_alloc_count;
  input wire [TEN*CPLQ_CNT_W-1:0] cq_pending;
  input wire [TEN*CPLQ_CNT_W-1:0] sch_csr_cq_count;
  input wire [TEN-1:0] sch_csr_cnt_admit;
  input wire [TEN-1:0] sch_csr_cnt_done;
  input wire [TEN-1:0] sch_csr_cnt_abort;
  input wire [TEN-1:0] sch_io_rx_act;
  input wire [TEN*TAG_JID_W-1:0] sch_io_rx_jid;
  input wire [TEN-1:0] sch_io_rx_next_act;
  input wire [TEN*TAG_JID_W-1:0] sch_io_rx_next_jid;
  input wire [TEN-1:0] io_sch_rx_done;
  input wire sym_stb;
  input wire [TEN-1:0] gate;
  input wire [TEN-1:0] cand_rdy;
  input wire [TEN-1:0] cand_rsv;
  input wire [TEN-1:0] choose_gnt;
  input wire choose_rsv;
  input wire tile_next;
  input wire [TEN*CYC_W-1:0] csr_host_rsv;
  /* verilator lint_off UNUSEDSIGNAL */  // the deficit field only
  input wire [TEN*SCH_STATUS_W-1:0] sch_csr_status;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TEN*BATCH_PRB_W-1:0] cand_n;
  input wire [TEN*D2_KIND_W-1:0] cand_kind;
  input wire [TEN*ITER_W-1:0] cand_iter;
  input wire [TEN-1:0] auto_admm;
  input wire sch_adm_start_valid;
  input wire [TEN_W-1:0] sch_adm_start_tenant;
  input wire sch_adm_start_aslot;
  input wire [TEN*ASLOTS-1:0] adm_sch_slot_busy;
  input wire [TEN-1:0] adm_sch_tile_wait;
  input wire [DLQ_AW:0] io_sch_dlq_room;
  input wire [DL_COMMIT_W-1:0] dl_commit;
  input wire [TEN*CREDIT_W-1:0] turn_credit;
  input wire [TEN*TURN_Q_W-1:0] turn_quantum;
  input wire turn_round;
  input wire [TEN-1:0] turn_late;
  input wire [CYC_W-1:0] turn_late_ops;
  input wire choose_slot;
  input wire [TEN-1:0] sch_gr_est_act;
  input wire [TEN*TAG_JID_W-1:0] sch_gr_est_jid;
  input wire [TEN*GROUP_W-1:0] sch_gr_est_budget;
  input wire [TEN-1:0] cand_drain;
  input wire [TEN*CYC_W-1:0] cand_cost;
  input wire [TEN*TAG_JID_W-1:0] drain_jid;
  input wire [TEN-1:0] drain_egress;
  input wire [CYC_W-1:0] admit_term;
  input wire [TEN*TAG_JID_W-1:0] admit_jid;
  input wire sch_adm_own_valid;
  input wire hold_take;  // the current hold item takes the slot of the next cycle
  input wire hold_enter;  // a hold item becomes the current item
  input wire [TEN_W-1:0] hold_enter_ten;
  input wire [TEN_W-1:0] hold_ten;  // tenant of the current item
  /* verilator lint_off UNUSEDSIGNAL */  // never above six
  input wire [3:0] items_waiting;  // committed item and a batch before its first op
  input wire item_committed;  // a batch or drain turn waits behind the current item
  /* verilator lint_on UNUSEDSIGNAL */

  localparam SLOT_WORDS = TREC_WORDS;
  localparam [15:0] CQ_AGE = 64;  // strobes from admission to a visible entry

  // ONE OP PER CYCLE, POP WITH EVERY OP
  a_op_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid == (sch_io_rd_valid || sch_io_lrd_valid));
  a_one_ring :
  assert property (@(posedge clk) disable iff (!rst_n) !(sch_io_rd_valid && sch_io_lrd_valid));
  a_dl_pop_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid |-> (sch_io_lrd_valid == (sch_ap_op_meta[OPM_PATH_LSB+:OPM_PATH_W] == PATH_DL)));
  a_op_tenant :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid |-> (sch_ap_op_meta[TEN_W-1:0] ==
      (sch_io_lrd_valid ? sch_io_lrd_tenant : sch_io_rd_tenant)));

  // NO SKIP WITH A POP OF ITS TENANT
  a_skip_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_io_skip_valid && sch_io_rd_valid) |-> (sch_io_skip_tenant != sch_io_rd_tenant));
  a_lskip_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_io_lskip_valid && sch_io_lrd_valid) |-> (sch_io_lskip_tenant != sch_io_lrd_tenant));

  // FIRST OP ONLY AFTER ITS PREFETCH
  reg pf_ready_for_first;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_ready_for_first <= 1'b0;
    end else if (ap_sch_pf_done && !ap_sch_pf_fault) begin
      pf_ready_for_first <= 1'b1;
    end else if (sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]) begin
      pf_ready_for_first <= 1'b0;
    end
  end
  a_first_after_pf :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]) |-> pf_ready_for_first);

  // ONE PREFETCH IN FLIGHT
  reg pf_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy <= 1'b0;
    end else if (sch_ap_pf_valid) begin
      pf_busy <= 1'b1;
    end else if (ap_sch_pf_done) begin
      pf_busy <= 1'b0;
    end
  end
  a_one_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ap_pf_valid |-> !pf_busy);

  // DIRECTION OF A PREFETCH
  // No batch is chosen between a promote and its first op, so the first op belongs to the last
  // prefetch.
  reg pf_ul;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_ul <= 1'b0;
    end else if (sch_ap_pf_valid) begin
      pf_ul <= sch_ap_pf_ul;
    end
  end
  a_first_op_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]) |->
      ((sch_ap_op_meta[OPM_PATH_LSB+:OPM_PATH_W] == PATH_DL) == !pf_ul));

  // PUSH HANDSHAKE
  reg push_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_busy <= 1'b0;
    end else if (csr_sch_push_valid) begin
      push_busy <= 1'b1;
    end else if (sch_csr_push_done) begin
      push_busy <= 1'b0;
    end
  end
  a_push_single :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sch_push_valid |-> !push_busy);
  a_done_after_push :
  assert property (@(posedge clk) disable iff (!rst_n) sch_csr_push_done |-> push_busy);

  // CLASSES
  wire [TEN-1:0] work = cand_rdy & cand_rsv & ~gate;
  a_slack_without_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((choose_gnt != {TEN{1'b0}}) && !choose_rsv) |-> (work == {TEN{1'b0}}));
  a_one_choice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(choose_gnt));
  // A charge shows in the registered credits and offers two cycles after its choice.
  a_one_committed :
  assert property (@(posedge clk) disable iff (!rst_n) (choose_gnt != {TEN{1'b0}}) |-> !item_committed);
  a_choice_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (choose_gnt != {TEN{1'b0}}) |=> (choose_gnt == {TEN{1'b0}}));
  // Offers are registered, so a tenant may be chosen in the first cycle of its soft reset.
  reg [TEN-1:0] gate_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= {TEN{1'b0}};
    end else begin
      gate_q <= gate;
    end
  end
  a_choice_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((choose_gnt & ~(cand_rdy & ~gate_q)) == {TEN{1'b0}}));

  reg [TEN*TURN_Q_W-1:0] quanta_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quanta_q <= {TEN{{(TURN_Q_W - 1) {1'b0}}, 1'b1}};
    end else begin
      quanta_q <= turn_quantum;
    end
  end
  wire quanta_moved = (turn_quantum != quanta_q);

  // NO IDLE CHOICE SLOT
  // The array can take a batch when no batch waits for its prefetch or its first op, the prefetch
  // port is ready and spaced from the last accept, and the current batch, if any, has issued its
  // first op and has at most PF_LEAD ops left. A ready offer is then always chosen.
  a_no_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (choose_slot && (cand_rdy != {TEN{1'b0}})) |-> (choose_gnt != {TEN{1'b0}}));
  a_round_with_choice :
  assert property (@(posedge clk) disable iff (!rst_n) turn_round |-> (choose_gnt != {TEN{1'b0}}));

  reg tile_now;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_now <= 1'b0;
    end else begin
      tile_now <= tile_next;
    end
  end

  // The bound holds while mtr_apply frees its shadow set as its contract says. A cycle in which
  // the shadow set is held with no prefetch, no waiting record and no swap just before is not counted.
  reg rec_wait;
  reg swap_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wait <= 1'b0;
      swap_q   <= 1'b0;
    end else begin
      swap_q <= sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT];
      if (ap_sch_pf_done && !ap_sch_pf_fault) begin
        rec_wait <= 1'b1;
      end else if ((sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]) || sch_ap_pf_drop) begin
        rec_wait <= 1'b0;
      end
    end
  end
  wire apply_held = !ap_sch_pf_ready && !pf_busy && !rec_wait && !swap_q &&
      !(sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]);

  // ADMM SLOTS
  // The slot inputs reach the offers a cycle late, so a start must still find its slot free.
  a_start_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_adm_start_valid |-> !adm_sch_slot_busy[sch_adm_start_tenant*ASLOTS+sch_adm_start_aslot]);

  // DL FIFO ROOM
  // A DL vector is in the room count from its FIFO write (11 cycles after the op) and in the
  // commitment until 14 cycles after the op, so the overlap is added back before the compare.
  localparam DL_SEEN = 11;
  localparam DL_GONE = 14;
  reg [DL_GONE-1:0] dl_age;
  integer age;
  integer dl_both;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_age <= {DL_GONE{1'b0}};
    end else begin
      dl_age <= {dl_age[DL_GONE-2:0], sch_io_lrd_valid};
    end
  end
  always @* begin
    dl_both = 0;
    for (age = DL_SEEN; age < DL_GONE; age = age + 1) begin
      dl_both = dl_both + dl_age[age-1];
    end
  end
  a_dl_room_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({24'd0, io_sch_dlq_room} + dl_both) >= {{(32 - DL_COMMIT_W) {1'b0}}, dl_commit});

  // RESERVED SHARE PER INTERVAL
  // Costs are recomputed here from the offers: max(v, SPAN) plus the tile term
  // K max(v / TILES, TILE_RT) for ADMM. X is the array time of an interval that no charge of that
  // interval covers.
  localparam OFFER_GAP = 8;  // cycles without an offer after a tenant's own choice
  function integer full_cost;
    input [BATCH_PRB_W-1:0] n;
    begin
      full_cost = (12 * n > BATCH_SPAN) ? 12 * n : BATCH_SPAN;
    end
  endfunction

  function integer tile_ops;
    input [BATCH_PRB_W-1:0] n;
    input [ITER_W-1:0] iter;
    integer per_iter;
    begin
      per_iter = (12 * n + TILES - 1) / TILES;
      if (per_iter < ADM_TILE_RT) per_iter = ADM_TILE_RT;
      tile_ops = per_iter * iter;
    end
  endfunction

  integer pick;
  integer k;
  always @* begin
    pick = 0;
    for (k = 0; k < TEN; k = k + 1) begin
      if (choose_gnt[k]) begin
        pick = k;
      end
    end
  end
  wire chosen = (choose_gnt != {TEN{1'b0}});
  wire [BATCH_PRB_W-1:0] pick_n = cand_n[pick*BATCH_PRB_W+:BATCH_PRB_W];
  wire pick_admm = (cand_kind[pick*D2_KIND_W+:D2_KIND_W] == KIND_ADMM);
  wire [ITER_W-1:0] pick_iter = cand_iter[pick*ITER_W+:ITER_W];
  wire first_op = sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT];
  wire pick_drain = cand_drain[pick];
  wire [31:0] pick_len = {{(32 - CYC_W) {1'b0}}, cand_cost[pick*CYC_W+:CYC_W]};
  wire [31:0] choice_cost = pick_drain ? pick_len : full_cost(pick_n) + (pick_admm ? tile_ops(pick_n, pick_iter) : 0);
  wire [31:0] choice_hold = pick_drain ? pick_len : full_cost(pick_n);
  wire [31:0] choice_tiles = pick_drain ? 0 : tile_ops(pick_n, pick_iter);

  // FIRST TILE OP WAIT
  // mtr_admm shows a started batch from the cycle after its start to its first tile op. A batch of
  // an ADMM or AUTO bank is chosen only when no batch of its tenant waits, in the cycle of the offer
  // and in that of the choice.
  wire [TEN-1:0] start_one = sch_adm_start_valid ? ({{(TEN - 1) {1'b0}}, 1'b1} << sch_adm_start_tenant) :
      {TEN{1'b0}};
  wire [TEN-1:0] waiting = start_one | adm_sch_tile_wait;
  reg [TEN-1:0] start_one_q;
  reg [TEN-1:0] waiting_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_one_q <= {TEN{1'b0}};
      waiting_q   <= {TEN{1'b0}};
    end else begin
      start_one_q <= start_one;
      waiting_q   <= waiting;
    end
  end
  wire [D2_KIND_W-1:0] pick_kind = cand_kind[pick*D2_KIND_W+:D2_KIND_W];
  wire pick_slotted = !pick_drain && ((pick_kind == KIND_ADMM) || (pick_kind == KIND_AUTO));

  a_wait_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) (start_one_q & ~adm_sch_tile_wait) == {TEN{1'b0}});
  a_no_choice_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      chosen && pick_slotted |-> !waiting[pick] && !waiting_q[pick]);
  wire [31:0] deficit[0:TEN-1];
  wire [31:0] rsv_now[0:TEN-1];
  genvar gd;
  generate
    for (gd = 0; gd < TEN; gd = gd + 1) begin : g_deficit
      assign deficit[gd] = {16'd0, sch_csr_status[gd*SCH_STATUS_W+16+:16]};
      assign rsv_now[gd] = {{(32 - CYC_W) {1'b0}}, csr_host_rsv[gd*CYC_W+:CYC_W]};
    end
  endgenerate

  // Items chosen and not started, so the first slot of an item chosen after a strobe is known. A
  // batch starts with its first op and a hold item when it becomes the current item.
  wire [2:0] unstarted = items_waiting[2:0];
  reg hold_enter_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_enter_q <= 1'b0;
    end else begin
      hold_enter_q <= hold_enter;
    end
  end
  wire item_start = first_op || hold_enter_q;

  // REQUESTS OF THE CLASS BEING CHOSEN, ADMM SLOTS IN USE
  wire [TEN-1:0] class_req = ((cand_rdy & cand_rsv) != {TEN{1'b0}}) ? (cand_rdy & cand_rsv) : cand_rdy;
  // TURN RULE
  // The choice against a reference of the round-end raise and the holder rule.
  reg [TEN-1:0] turn_holder;
  reg [TEN-1:0] turn_pos;
  reg [TEN-1:0] turn_raised;
  reg [TEN-1:0] turn_elig;
  reg [TEN-1:0] turn_expect;
  reg turn_none;
  reg turn_found;
  integer tt;
  integer ts;
  integer tk;
  always @* begin
    for (tt = 0; tt < TEN; tt = tt + 1) begin
      turn_pos[tt] = (int'($signed(turn_credit[tt*CREDIT_W+:CREDIT_W])) > 0);
    end
    turn_none = ((class_req & turn_pos) == {TEN{1'b0}});
    turn_raised = {TEN{1'b0}};
    turn_found = 1'b0;
    for (ts = 0; ts <= RAISE_MAX; ts = ts + 1) begin
      if (!turn_found) begin
        for (tt = 0; tt < TEN; tt = tt + 1) begin
          turn_raised[tt] = class_req[tt] && ((int'($signed(turn_credit[tt*CREDIT_W+:CREDIT_W])) +
              (int'(turn_quantum[tt*TURN_Q_W+:TURN_Q_W]) << ts)) > 0);
        end
        turn_found = (turn_raised != {TEN{1'b0}});
      end
    end
    turn_elig = turn_none ? turn_raised : (class_req & turn_pos);
    turn_expect = {TEN{1'b0}};
    if ((turn_elig & turn_holder) != {TEN{1'b0}}) begin
      turn_expect = turn_holder;
    end else begin
      for (tt = 0; tt < TEN; tt = tt + 1) begin
        if (turn_holder[tt]) begin
          for (tk = TEN; tk >= 1; tk = tk - 1) begin
            if (turn_elig[(tt+tk)%TEN]) begin
              turn_expect = {{(TEN - 1) {1'b0}}, 1'b1} << ((tt + tk) % TEN);
            end
          end
        end
      end
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_holder <= {1'b1, {(TEN - 1) {1'b0}}};
    end else if (chosen) begin
      turn_holder <= choose_gnt;
    end
  end
  a_round_exact :
  assert property (@(posedge clk) disable iff (!rst_n) chosen |-> (turn_round == turn_none));
  a_raise_found :
  assert property (@(posedge clk) disable iff (!rst_n) chosen && turn_none |-> turn_found);
  a_turn_order :
  assert property (@(posedge clk) disable iff (!rst_n) chosen |-> (choose_gnt == turn_expect));

  integer busy_slots;
  integer slot_bit;
  always @* begin
    busy_slots = 0;
    for (slot_bit = 0; slot_bit < TEN * ASLOTS; slot_bit = slot_bit + 1) begin
      busy_slots = busy_slots + (adm_sch_slot_busy[slot_bit] ? 1 : 0);
    end
  end
  // Batches of ADMM and AUTO banks chosen and not started hold reserved slots. A dropped batch or
  // an AUTO record found MMSE is not taken off, so the count only errs high until no chosen
  // batch waits.
  integer slot_pend;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pend <= 0;
    end else if ((unstarted == 3'd0) && !chosen) begin
      slot_pend <= 0;
    end else begin
      slot_pend <= slot_pend + ((chosen && !pick_drain && ((cand_kind[pick*D2_KIND_W+:D2_KIND_W] == KIND_ADMM) ||
          (cand_kind[pick*D2_KIND_W+:D2_KIND_W] == KIND_AUTO))) ? 1 : 0) -
          ((sch_adm_start_valid && (slot_pend > 0)) ? 1 : 0);
    end
  end

  reg share_on;  // a strobe was seen and the interval is clean
  reg share_skip;  // drop, fault or soft reset in the interval
  reg pre;  // before the first op of a batch chosen after the strobe
  reg [2:0] pre_starts;  // first ops still owed to batches chosen before the strobe
  integer cycles;
  integer x_pre;
  integer x_slack;
  integer tiles_run;
  integer tiles_charged;
  integer rsv_loaded[0:TEN-1];
  integer offer_max[0:TEN-1];
  integer since_choice[0:TEN-1];
  integer tile_cost_last[0:TEN-1];
  reg [TEN-1:0] lapsed;
  integer charged_sum;
  integer rsv_sum;
  integer x_total;
  integer u;

  always @* begin
    charged_sum = 0;
    rsv_sum = 0;
    for (u = 0; u < TEN; u = u + 1) begin
      charged_sum = charged_sum + rsv_loaded[u] - deficit[u];
      rsv_sum = rsv_sum + rsv_loaded[u];
    end
    x_total = x_pre + x_slack + tiles_run - tiles_charged;
  end

  // The interval ends with the strobe cycle, whose choice the strobe leaves uncharged.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_on <= 1'b0;
      share_skip <= 1'b0;
      pre <= 1'b0;
      pre_starts <= 3'd0;
      cycles <= 0;
      x_pre <= 0;
      x_slack <= 0;
      tiles_run <= 0;
      tiles_charged <= 0;
      lapsed <= {TEN{1'b0}};
      for (u = 0; u < TEN; u = u + 1) begin
        rsv_loaded[u] <= 0;
        offer_max[u] <= 0;
        since_choice[u] <= 0;
        tile_cost_last[u] <= 0;
      end
    end else if (sym_stb) begin
      share_on <= 1'b1;
      share_skip <= 1'b0;
      pre <= 1'b1;
      pre_starts <= unstarted + {2'd0, chosen};
      cycles <= 0;
      x_pre <= 0;
      x_slack <= 0;
      tiles_run <= 0;
      tiles_charged <= 0;
      lapsed <= {TEN{1'b0}};
      for (u = 0; u < TEN; u = u + 1) begin
        rsv_loaded[u] <= rsv_now[u];
        offer_max[u] <= 0;
        since_choice[u] <= choose_gnt[u] ? 0 : since_choice[u] + 1;
      end
    end else begin
      cycles <= cycles + 1;
      if (sch_ap_pf_drop || ap_sch_pf_fault || (gate != {TEN{1'b0}})) begin
        share_skip <= 1'b1;
      end
      if (pre && item_start) begin
        if (pre_starts == 3'd0) begin
          pre <= 1'b0;
        end else begin
          pre_starts <= pre_starts - 1'b1;
        end
      end
      if (pre && !(item_start && (pre_starts == 3'd0))) begin
        x_pre <= x_pre + 1;
      end else if (tile_now) begin
        tiles_run <= tiles_run + 1;
      end
      if (apply_held && !pre) begin
        x_slack <= x_slack + 1;
      end
      if (chosen && !choose_rsv) begin
        x_slack <= x_slack + choice_hold + (apply_held && !pre ? 1 : 0);
      end
      if (chosen && choose_rsv && pick_admm && !pick_drain) begin
        tiles_charged <= tiles_charged + choice_tiles;
      end
      for (u = 0; u < TEN; u = u + 1) begin
        since_choice[u] <= choose_gnt[u] ? 0 : since_choice[u] + 1;
        if (choose_gnt[u]) begin
          tile_cost_last[u] <= choice_tiles;
        end
        if (auto_admm[u]) begin
          tiles_charged <= tiles_charged + ((deficit[u] > tile_cost_last[u]) ?
              tile_cost_last[u] : deficit[u]);
        end
        if (cand_rdy[u] && cand_drain[u]) begin
          if (int'(cand_cost[u*CYC_W+:CYC_W]) > offer_max[u]) begin
            offer_max[u] <= int'(cand_cost[u*CYC_W+:CYC_W]);
          end
        end else if (cand_rdy[u]) begin
          if (full_cost(cand_n[u*BATCH_PRB_W+:BATCH_PRB_W]) + ((cand_kind[u*D2_KIND_W+:D2_KIND_W] == KIND_ADMM) ||
              (cand_kind[u*D2_KIND_W+:D2_KIND_W] == KIND_AUTO) ?
              tile_ops(cand_n[u*BATCH_PRB_W+:BATCH_PRB_W], cand_iter[u*ITER_W+:ITER_W]) : 0) > offer_max[u]) begin
            offer_max[u] <= full_cost(cand_n[u*BATCH_PRB_W+:BATCH_PRB_W]) +
                ((cand_kind[u*D2_KIND_W+:D2_KIND_W] == KIND_ADMM) || (cand_kind[u*D2_KIND_W+:D2_KIND_W] == KIND_AUTO) ?
                tile_ops(cand_n[u*BATCH_PRB_W+:BATCH_PRB_W], cand_iter[u*ITER_W+:ITER_W]) : 0);
          end
        end else if ((since_choice[u] >= OFFER_GAP) && (cycles >= 2) && !auto_admm[u]) begin
          lapsed[u] <= 1'b1;
        end
      end
    end
  end

  // CHOICE HOOK
  // A testbench that defines MTR_CHOICE_HOOK sees every choice with its class, its cost and whether
  // it is a drain turn.
`ifdef MTR_CHOICE_HOOK
  import "DPI-C" function void mtr_sched_choice(
    input int tenant,
    input int reserved,
    input int cost,
    input int deficit_before,
    input int drain
  );
  always @(posedge clk) begin
    if (rst_n && chosen) begin
      mtr_sched_choice(pick, int'(choose_rsv), choice_cost, deficit[pick], int'(pick_drain));
    end
  end
`endif

  // ISSUE HOOK
  // A unit testbench that defines MTR_ISSUE_HOOK sees the choice of the current cycle before its clock
  // edge (-1 without one), so that it can drive an input in the cycle of a choice, and the tenant of
  // every hold slot at the edge before it.
`ifdef MTR_ISSUE_HOOK
  import "DPI-C" function void mtr_sched_choice_now(
    input int tenant,
    input int drain
  );
  import "DPI-C" function void mtr_sched_hold_slot(input int tenant);
  always @* begin
    mtr_sched_choice_now((rst_n && chosen) ? pick : -1, int'(pick_drain));
  end
  always @(posedge clk) begin
    if (rst_n && hold_take) begin
      mtr_sched_hold_slot(int'(hold_ten));
    end
  end
`endif

  // TURN HOOK
  // A testbench that defines MTR_TURN_HOOK sees, at every choice, the credits and quanta before it,
  // the requests of the class being chosen and whether the choice ends a round.
`ifdef MTR_TURN_HOOK
  import "DPI-C" function void mtr_sched_turn_credit(
    input int tenant,
    input int credit,
    input int quantum
  );
  import "DPI-C" function void mtr_sched_turn_choice(
    input int tenant,
    input int requests,
    input int round_end,
    input int reserved
  );
  integer h;
  always @(posedge clk) begin
    if (rst_n && chosen) begin
      for (h = 0; h < TEN; h = h + 1) begin
        mtr_sched_turn_credit(h, int'($signed(turn_credit[h*CREDIT_W+:CREDIT_W])),
                              int'(turn_quantum[h*TURN_Q_W+:TURN_Q_W]));
      end
      mtr_sched_turn_choice(pick, int'(class_req), int'(turn_round), int'(choose_rsv));
    end
  end
`endif

  // Cost covers occupancy: with any tenant ready throughout, the array was never idle beyond the
  // costs charged in the interval and X.
  a_share_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sym_stb && share_on && !share_skip && (lapsed != {TEN{1'b1}})) |-> (cycles + 1 <= x_total + charged_sum));

  genvar gs;
  generate
    for (gs = 0; gs < TEN; gs = gs + 1) begin : g_share
      a_share_reserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sym_stb && share_on && !share_skip && !lapsed[gs] && (cycles + 1 >= rsv_sum)) |->
          ((deficit[gs] < offer_max[gs]) ||
           (deficit[gs] <= x_total)));
    end
  endgenerate

  // STROBE COUNT FOR COMPLETION AGES
  reg [15:0] strobes;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobes <= 16'd0;
    end else if (sym_stb) begin
      strobes <= strobes + 1'b1;
    end
  end

  // QUEUE BOUNDS AND COMPLETION ACCOUNTING PER TENANT
  genvar t;
  generate
    for (t = 0; t < TEN; t = t + 1) begin : g_ten
      // The retire pulses come one cycle after the retire pointer moves.
      reg [7:0] open_jobs;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_jobs <= 8'd0;
        end else begin
          open_jobs <= open_jobs + {7'd0, sch_csr_cnt_admit[t]} -
              {7'd0, sch_csr_cnt_done[t] | sch_csr_cnt_abort[t]};
        end
      end
      a_queue_bound :
      assert property (@(posedge clk) disable iff (!rst_n) queue_count[t*DESCQ_CNT_W+:DESCQ_CNT_W] <= DESCQ_DEPTH);
      a_cq_bound :
      assert property (@(posedge clk) disable iff (!rst_n) cq_alloc_count[t*CPLQ_CNT_W+:CPLQ_CNT_W] <= CPLQ_DEPTH);
      a_queue_in_cq :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_count[t*DESCQ_CNT_W+:DESCQ_CNT_W] <= cq_pending[t*CPLQ_CNT_W+:CPLQ_CNT_W]);
      a_visible_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_csr_cq_count[t*CPLQ_CNT_W+:CPLQ_CNT_W] + cq_pending[t*CPLQ_CNT_W+:CPLQ_CNT_W] == cq_alloc_count[t*CPLQ_CNT_W+:CPLQ_CNT_W]);
      a_nothing_lost :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_jobs == {{(8 - CPLQ_CNT_W) {1'b0}}, cq_pending[t*CPLQ_CNT_W+:CPLQ_CNT_W]} + {7'd0, sch_csr_cnt_done[t] | sch_csr_cnt_abort[t]});
      a_one_retire :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(sch_csr_cnt_done[t] && sch_csr_cnt_abort[t]));

      // EST JOB BUDGET
      // The filter build reads the effective budget of the job, so the value must not move in any
      // cycle after the job start.
      a_est_budget_held :
      assert property (@(posedge clk) disable iff (!rst_n) sch_gr_est_act[t] && $past(
          sch_gr_est_act[t]
      ) && (sch_gr_est_jid[t*TAG_JID_W+:TAG_JID_W] == $past(
          sch_gr_est_jid[t*TAG_JID_W+:TAG_JID_W]
      )) |-> $stable(
          sch_gr_est_budget[t*GROUP_W+:GROUP_W]
      ));

      // COMPLETION AGE
      // Entries retire in admission order, so the oldest open entry carries the largest age.
      reg [15:0] admitted_at[0:CPLQ_DEPTH-1];
      reg [TAG_JID_W-1:0] adm_ptr;
      reg [TAG_JID_W-1:0] ret_ptr;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adm_ptr <= {TAG_JID_W{1'b0}};
          ret_ptr <= {TAG_JID_W{1'b0}};
        end else begin
          if (sch_csr_cnt_admit[t]) begin
            adm_ptr <= adm_ptr + 1'b1;
          end
          if (sch_csr_cnt_done[t] || sch_csr_cnt_abort[t]) begin
            ret_ptr <= ret_ptr + 1'b1;
          end
        end
      end
      always @(posedge clk) begin
        if (sch_csr_cnt_admit[t]) begin
          admitted_at[adm_ptr] <= strobes;
        end
      end
      a_completion_age :
      assert property (@(posedge clk) disable iff (!rst_n)
          (open_jobs != 8'd0) |-> ((strobes - admitted_at[ret_ptr]) <= CQ_AGE));

      // TURN CREDIT
      // The credit stays within [-(COST_MAX - 1), Q], so between two round ends a tenant is charged
      // at most Q + COST_MAX - 1. A new quantum restarts the count.
      wire signed [CREDIT_W-1:0] credit = turn_credit[t*CREDIT_W+:CREDIT_W];
      wire [TURN_Q_W-1:0] quantum = turn_quantum[t*TURN_Q_W+:TURN_Q_W];
      reg [TURN_Q_W-1:0] quantum_q;
      integer charged;
      integer charge_now;
      integer late_cost;  // tile ops of the tenant's last choice
      always @* begin
        charge_now = (choose_gnt[t] ? int'(choice_cost) : 0) + (turn_late[t] ? late_cost : 0);
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quantum_q <= {{(TURN_Q_W - 1) {1'b0}}, 1'b1};
          charged <= 0;
          late_cost <= 0;
        end else begin
          quantum_q <= quantum;
          if (choose_gnt[t]) begin
            late_cost <= choice_tiles;
          end
          if (turn_round || (quantum != quantum_q)) begin
            charged <= charge_now;
          end else begin
            charged <= charged + charge_now;
          end
        end
      end
      // WAIT BOUND
      // From the first cycle c0 in which the tenant offers in the class being chosen, every cycle
      // until its choice counts, except those in which mtr_apply holds its shadow set outside its
      // contract. The bound is fixed at c0 from k0, D and A0 and grows by one with every strobe. A
      // cycle whose offer a strobe or the tenant's own reserved AUTO charge withheld counts as offered.
      // A new quantum of any tenant, which the host page allows only for a tenant without jobs,
      // ends the wait unchecked.
      reg excused;
      reg auto_wait;  // an AUTO batch of the tenant waits for its prefetch report
      reg waiting;
      integer wait_len;
      integer wait_bound;
      wire offered = class_req[t] || excused;
      integer k0;
      integer rounds;
      integer e_debt;
      integer bound_c0;
      integer u;
      always @* begin
        k0 = int'(credit) - (auto_wait ? late_cost : 0) - (turn_late[t] ? late_cost : 0);
        rounds = (k0 > 0) ? 0 : (-k0) / int'(quantum) + 1;
        e_debt = (k0 > -int'(quantum)) ? 1 : rounds + 1;
        bound_c0 = 2 * BATCH_HOLD + TILE_MAX * (busy_slots + ((slot_pend > 2) ? 2 : slot_pend));
        for (u = 0; u < TEN; u = u + 1) begin
          if (u != t) begin
            bound_c0 = bound_c0 + (rounds + 1) * int'(turn_quantum[u*TURN_Q_W+:TURN_Q_W]) +
                e_debt * (COST_MAX - 1);
          end
        end
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          excused <= 1'b0;
          auto_wait <= 1'b0;
          waiting <= 1'b0;
          wait_len <= 0;
          wait_bound <= 0;
        end else begin
          excused <= sym_stb || auto_admm[t];
          if (choose_gnt[t] && (cand_kind[t*D2_KIND_W+:D2_KIND_W] == KIND_AUTO)) begin
            auto_wait <= 1'b1;
          end else if (ap_sch_pf_done || sch_ap_pf_drop) begin
            auto_wait <= 1'b0;
          end
          if (!waiting) begin
            if (offered && !choose_gnt[t] && !gate[t]) begin
              waiting <= 1'b1;
              wait_len <= apply_held ? 0 : 1;
              wait_bound <= bound_c0 + (sym_stb ? 1 : 0);
            end
          end else if (choose_gnt[t] || !offered || gate[t] || quanta_moved) begin
            waiting <= 1'b0;
          end else begin
            wait_len <= wait_len + (apply_held ? 0 : 1);
            wait_bound <= wait_bound + (sym_stb ? 1 : 0);
          end
        end
      end
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) waiting |-> (wait_len <= wait_bound));

      a_credit_low :
      assert property (@(posedge clk) disable iff (!rst_n) int'(credit) >= 1 - COST_MAX);
      a_credit_high :
      assert property (@(posedge clk) disable iff (!rst_n) int'(credit) <= int'(quantum));
      a_round_charge :
      assert property (@(posedge clk) disable iff (!rst_n)
          (quantum == quantum_q) |-> (charged <= int'(quantum) + COST_MAX - 1));
      a_late_ops :
      assert property (@(posedge clk) disable iff (!rst_n) turn_late[t] |-> (int'(turn_late_ops) == late_cost));

      // RECEIVING JOBS
      // mtr_io matches the next job in the cycle of the report, so the ended job must be gone after it.
      reg [TAG_JID_W-1:0] rx_jid_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rx_jid_q <= {TAG_JID_W{1'b0}};
        end else begin
          rx_jid_q <= sch_io_rx_jid[t*TAG_JID_W+:TAG_JID_W];
        end
      end
      a_rx_leaves_after_done :
      assert property (@(posedge clk) disable iff (!rst_n)
          io_sch_rx_done[t] && sch_io_rx_act[t] |=>
          !sch_io_rx_act[t] || (sch_io_rx_jid[t*TAG_JID_W+:TAG_JID_W] != rx_jid_q));
      a_rx_next_other_job :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_io_rx_next_act[t] |-> sch_io_rx_next_jid[t*TAG_JID_W+:TAG_JID_W] != sch_io_rx_jid[t*TAG_JID_W+:TAG_JID_W]);
    end
  endgenerate


  // DRAIN TURNS
  // A drain offer is L slots long and carries no tile ops, so its choice charges exactly L. Holds
  // become current in the order of their choices, a tenant has at most one, and a hold slot issues no
  // op and carries the tenant's tag.
  localparam HQ = TEN + 1;
  reg [TEN_W-1:0] hq_ten[0:HQ-1];
  reg [HQ-1:0] hq_live;
  reg [TEN-1:0] hold_own;  // tenants with a hold chosen and not yet current or dropped
  reg hold_slot;  // the slot of this cycle belongs to a hold item
  integer hq;
  integer hq_head;
  reg hq_hit;
  // Entries enter at index 0 and shift up, so the oldest pending hold is the highest live index.
  always @* begin
    hq_head = HQ;
    for (hq = 0; hq < HQ; hq = hq + 1) begin
      if (hq_live[hq]) begin
        hq_head = hq;
      end
    end
    hq_hit = (hq_head < HQ) ? (hq_ten[hq_head] == hold_enter_ten) :
        (chosen && pick_drain && (pick[TEN_W-1:0] == hold_enter_ten));
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hq_live  <= {HQ{1'b0}};
      hold_own <= {TEN{1'b0}};
      hold_slot <= 1'b0;
      for (hq = 0; hq < HQ; hq = hq + 1) begin
        hq_ten[hq] <= {TEN_W{1'b0}};
      end
    end else begin
      hold_slot <= hold_take;
      if (hold_enter && (hq_head < HQ)) begin
        hq_live[hq_head] <= 1'b0;
        hold_own[hq_ten[hq_head]] <= 1'b0;
      end
      for (hq = 0; hq < HQ; hq = hq + 1) begin
        if (hq_live[hq] && gate_q[hq_ten[hq]]) begin
          hq_live[hq] <= 1'b0;
          hold_own[hq_ten[hq]] <= 1'b0;
        end
      end
      // push at index 0
      if (chosen && pick_drain && !(hold_enter && (hq_head == HQ))) begin
        for (hq = HQ - 1; hq > 0; hq = hq - 1) begin
          hq_ten[hq]  <= hq_ten[hq-1];
          hq_live[hq] <= hq_live[hq-1] && !(hold_enter && (hq - 1 == hq_head)) && !gate_q[hq_ten[hq-1]];
        end
        hq_ten[0]  <= pick[TEN_W-1:0];
        hq_live[0] <= 1'b1;
        hold_own[pick] <= 1'b1;
      end
    end
  end
  a_drain_one_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (chosen && pick_drain) |-> !hold_own[pick]);
  a_hold_order :
  assert property (@(posedge clk) disable iff (!rst_n) hold_enter |-> hq_hit);
  a_hold_no_op :
  assert property (@(posedge clk) disable iff (!rst_n) hold_slot |-> !sch_ap_op_valid);
  a_hold_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) hold_slot |-> sch_adm_own_valid);
  a_hold_cut :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> !gate_q[hold_ten]);
  a_own_mmse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_ap_op_valid && (sch_ap_op_meta[OPM_PATH_LSB+:OPM_PATH_W] == PATH_MMSE)) |-> !sch_adm_own_valid);
  a_own_tile :
  assert property (@(posedge clk) disable iff (!rst_n) tile_now |-> !sch_adm_own_valid);
  a_drain_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chosen && pick_drain) |-> ((choice_cost == pick_len) && (pick_len >= 1) && (pick_len <= BATCH_MAX)));

  // DRAIN COUNTED
  // The drain cycles charged to a job, egress turns aside, never exceed the drain term of its
  // admission. The job is the one of the draining slot named with the offer.
  localparam JOBS = 1 << TAG_JID_W;
  genvar gj;
  generate
    for (gj = 0; gj < TEN; gj = gj + 1) begin : g_drain
      integer term_of[0:JOBS-1];
      integer spent[0:JOBS-1];
      integer j;
      wire [TAG_JID_W-1:0] d_jid = drain_jid[gj*TAG_JID_W+:TAG_JID_W];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (j = 0; j < JOBS; j = j + 1) begin
            term_of[j] <= 0;
            spent[j] <= 0;
          end
        end else begin
          if (sch_csr_cnt_admit[gj]) begin
            term_of[admit_jid[gj*TAG_JID_W+:TAG_JID_W]] <= int'(admit_term);
            spent[admit_jid[gj*TAG_JID_W+:TAG_JID_W]] <= 0;
          end
          if (choose_gnt[gj] && cand_drain[gj] && !drain_egress[gj]) begin
            spent[d_jid] <= spent[d_jid] + int'(cand_cost[gj*CYC_W+:CYC_W]);
          end
        end
      end
      a_drain_counted :
      assert property (@(posedge clk) disable iff (!rst_n)
          (choose_gnt[gj] && cand_drain[gj] && !drain_egress[gj]) |->
          (spent[d_jid] + int'(cand_cost[gj*CYC_W+:CYC_W]) <= term_of[d_jid]));
    end
  endgenerate

endmodule

bind mtr_sched mtr_sched_chk #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_sched_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_sch_push_valid  (csr_sch_push_valid),
    .sch_csr_push_done   (sch_csr_push_done),
    .sch_ap_op_valid     (sch_ap_op_valid),
    .sch_ap_op_meta      (sch_ap_op_meta),
    .sch_io_rd_valid     (sch_io_rd_valid),
    .sch_io_rd_tenant    (sch_io_rd_tenant),
    .sch_io_lrd_valid    (sch_io_lrd_valid),
    .sch_io_lrd_tenant   (sch_io_lrd_tenant),
    .sch_io_skip_valid   (sch_io_skip_valid),
    .sch_io_skip_tenant  (sch_io_skip_tenant),
    .sch_io_lskip_valid  (sch_io_lskip_valid),
    .sch_io_lskip_tenant (sch_io_lskip_tenant),
    .sch_ap_pf_valid     (sch_ap_pf_valid),
    .sch_ap_pf_ul        (sch_ap_pf_ul),
    .ap_sch_pf_done      (ap_sch_pf_done),
    .ap_sch_pf_fault     (ap_sch_pf_fault),
    .ap_sch_pf_ready     (ap_sch_pf_ready),
    .sch_ap_pf_drop      (sch_ap_pf_drop),
    .queue_count         (queue_count),
    .cq_alloc_count      (cq_alloc_count),
    .cq_pending          (cq_pending),
    .sch_csr_cq_count    (sch_csr_cq_count),
    .sch_csr_cnt_admit   (sch_csr_cnt_admit),
    .sch_csr_cnt_done    (sch_csr_cnt_done),
    .sch_csr_cnt_abort   (sch_csr_cnt_abort),
    .sch_io_rx_act       (sch_io_rx_act),
    .sch_io_rx_jid       (sch_io_rx_jid),
    .sch_io_rx_next_act  (sch_io_rx_next_act),
    .sch_io_rx_next_jid  (sch_io_rx_next_jid),
    .io_sch_rx_done      (io_sch_rx_done),
    .sym_stb             (sym_stb),
    .gate                (gate),
    .cand_rdy            (cand_rdy),
    .cand_rsv            (cand_rsv),
    .choose_gnt          (choose_gnt),
    .choose_rsv          (choose_rsv),
    .tile_next           (adm_sch_tile_next),
    .csr_host_rsv        (csr_host_rsv),
    .sch_csr_status      (sch_csr_status),
    .cand_n              (cand_n),
    .cand_kind           (cand_kind),
    .cand_iter           (cand_iter),
    .auto_admm           (auto_admm),
    .sch_adm_start_valid (sch_adm_start_valid),
    .sch_adm_start_tenant(sch_adm_start_tenant),
    .sch_adm_start_aslot (sch_adm_start_aslot),
    .adm_sch_slot_busy   (adm_sch_slot_busy),
    .adm_sch_tile_wait   (adm_sch_tile_wait),
    .io_sch_dlq_room     (io_sch_dlq_room),
    .dl_commit           (dl_commit),
    .turn_credit         (turn_credit),
    .turn_quantum        (turn_quantum),
    .turn_round          (turn_round),
    .turn_late           (turn_late),
    .turn_late_ops       (turn_late_ops),
    .choose_slot         (choose_slot),
    .sch_gr_est_act      (sch_gr_est_act),
    .sch_gr_est_jid      (sch_gr_est_jid),
    .sch_gr_est_budget   (sch_gr_est_budget),
    .cand_drain          (cand_drain),
    .cand_cost           (cand_cost),
    .drain_jid           (drain_jid),
    .drain_egress        (drain_egress),
    .admit_term          (admit_term),
    .admit_jid           (admit_jid),
    .sch_adm_own_valid   (sch_adm_own_valid),
    .hold_take           (u_issue.hold_take),
    .hold_enter          (u_issue.tail_promote || u_issue.hold_promote || u_issue.hold_direct),
    .hold_enter_ten      (u_issue.tail_promote ? u_issue.tail_ten : u_issue.hold_promote ? u_issue.nxt_ten : u_issue.pick),
    .hold_ten            (u_issue.cur_ten),
    .items_waiting       (u_issue.items_waiting),
    .item_committed      (u_issue.nxt_valid)
);
