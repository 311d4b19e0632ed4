// Batch choice of the scheduler: classes, turn credits, round ends and progress.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_arb_order_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    host_rsv,
    cand_rdy,
    cand_rsv,
    cand_kind,
    cand_cost,
    cand_tiles,
    cand_drain,
    gate,
    choose_gnt,
    choose_rsv,
    choose_slot,
    turn_credit,
    turn_round,
    turn_late,
    turn_late_ops,
    sch_ap_pf_valid,
    ap_sch_pf_ready,
    ap_sch_pf_done,
    ap_sch_pf_fault,
    sch_ap_pf_drop,
    sch_ap_op_valid,
    op_first,
    adm_sch_tile_next
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P_ADMM = REC_WORDS + 1 + TREC_WORDS;
  localparam TURN_INT = (P_ADMM + 8 > BATCH_MAX) ? P_ADMM + 8 : BATCH_MAX;
  localparam [15:0] TURN = TURN_INT[15:0];
  localparam ACC_W = CYC_W + 1;  // charges of one round, saturating
  localparam WIDE_W = CREDIT_W + RAISE_MAX + 2;  // credit plus a shifted quantum
  localparam [ACC_W-1:0] ACC_MAX = {ACC_W{1'b1}};
  localparam DEBT_INT = COST_MAX - 1;
  localparam [ACC_W-1:0] DEBT_MAX = DEBT_INT[ACC_W-1:0];
  localparam signed [CREDIT_W-1:0] CREDIT_FLOOR = -DEBT_INT[CREDIT_W-1:0];

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */  // the bits below QSHIFT
  input wire [TEN*CYC_W-1:0] host_rsv;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TEN-1:0] cand_rdy;
  input wire [TEN-1:0] cand_rsv;
  input wire [TEN*D2_KIND_W-1:0] cand_kind;
  input wire [TEN*CYC_W-1:0] cand_cost;
  input wire [TEN*CYC_W-1:0] cand_tiles;
  input wire [TEN-1:0] cand_drain;  // the offer is a drain turn of cand_cost slots
  input wire [TEN-1:0] gate;
  input wire [TEN-1:0] choose_gnt;
  input wire choose_rsv;
  input wire choose_slot;
  input wire [TEN*CREDIT_W-1:0] turn_credit;
  input wire turn_round;
  input wire [TEN-1:0] turn_late;
  input wire [CYC_W-1:0] turn_late_ops;
  input wire sch_ap_pf_valid;
  input wire ap_sch_pf_ready;
  input wire ap_sch_pf_done;
  input wire ap_sch_pf_fault;
  input wire sch_ap_pf_drop;
  input wire sch_ap_op_valid;
  input wire op_first;
  input wire adm_sch_tile_next;

  integer i;
  integer k;
  genvar gt;

  // OFFERS
  // Offers are registered and the arbiter sees a soft reset one cycle late, so a tenant may be
  // chosen in the first cycle of its reset. Waiting counts only outside the reset.
  reg [TEN-1:0] gate_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= {TEN{1'b0}};
    end else begin
      gate_q <= gate;
    end
  end
  wire [TEN-1:0] ready = cand_rdy & ~gate_q;
  wire [TEN-1:0] offer_rsv = ready & cand_rsv;
  wire any_work = (offer_rsv != {TEN{1'b0}});
  wire [TEN-1:0] requests = any_work ? offer_rsv : ready;
  wire [TEN-1:0] work = cand_rdy & cand_rsv & ~gate;
  wire chosen = (choose_gnt != {TEN{1'b0}});

  // QUANTA
  // Q = max(1, RSV >> QSHIFT). The arbiter takes a new quantum one cycle after the register
  // changes, so the bounds use the quantum of the cycle before.
  reg [TURN_Q_W-1:0] quantum_q[0:TEN-1];
  wire [TURN_Q_W-1:0] quantum[0:TEN-1];
  wire [TEN-1:0] quantum_new;
  wire signed [CREDIT_W-1:0] credit[0:TEN-1];
  wire [TEN-1:0] positive;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_quantum
      wire [TURN_Q_W-1:0] rsv_q = host_rsv[gt*CYC_W+QSHIFT+:TURN_Q_W];
      assign quantum[gt] = (rsv_q == {TURN_Q_W{1'b0}}) ? {{(TURN_Q_W - 1) {1'b0}}, 1'b1} : rsv_q;
      assign quantum_new[gt] = (quantum[gt] != quantum_q[gt]);
      assign credit[gt] = turn_credit[gt*CREDIT_W+:CREDIT_W];
      assign positive[gt] = (credit[gt] > $signed({CREDIT_W{1'b0}}));
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quantum_q[gt] <= {{(TURN_Q_W - 1) {1'b0}}, 1'b1};
        end else begin
          quantum_q[gt] <= quantum[gt];
        end
      end
    end
  endgenerate

  // ROUND END
  // With no requester positive, every credit is raised by its quantum shifted left by the smallest s
  // that makes some requester positive. The requesters positive after the raise are eligible.
  wire round_due = (requests != {TEN{1'b0}}) && ((requests & positive) == {TEN{1'b0}});
  reg [TEN-1:0] raised_pos[0:RAISE_MAX];
  reg [RAISE_MAX:0] level_hit;
  reg [TEN-1:0] raised_elig;
  reg [3:0] raise_shift;
  reg raise_found;
  reg signed [WIDE_W-1:0] lift;
  always @* begin
    for (k = 0; k <= RAISE_MAX; k = k + 1) begin
      for (i = 0; i < TEN; i = i + 1) begin
        lift = $signed({{(WIDE_W - CREDIT_W) {credit[i][CREDIT_W-1]}}, credit[i]}) +
            $signed({{(WIDE_W - TURN_Q_W) {1'b0}}, quantum_q[i]} << k);
        raised_pos[k][i] = (lift > $signed({WIDE_W{1'b0}}));
      end
      level_hit[k] = ((raised_pos[k] & requests) != {TEN{1'b0}});
    end
    raised_elig = {TEN{1'b0}};
    raise_shift = RAISE_MAX[3:0];
    raise_found = 1'b0;
    for (k = 0; k <= RAISE_MAX; k = k + 1) begin
      if (!raise_found && level_hit[k]) begin
        raised_elig = raised_pos[k] & requests;
        raise_shift = k[3:0];
        raise_found = 1'b1;
      end
    end
  end
  wire [TEN-1:0] eligible = round_due ? raised_elig : (requests & positive);

  // TURN ORDER
  // The tenant holding the turn keeps the choice while eligible, otherwise the next eligible
  // tenant after it is chosen.
  reg [TEN-1:0] holder;
  reg [TEN-1:0] expect_choice;
  reg found;
  always @* begin
    expect_choice = {TEN{1'b0}};
    found = 1'b0;
    if ((eligible & holder) != {TEN{1'b0}}) begin
      expect_choice = holder;
      found = 1'b1;
    end
    for (i = 0; i < TEN; i = i + 1) begin
      if (holder[i]) begin
        for (k = 1; k <= TEN; k = k + 1) begin
          if (!found && eligible[(i+k)%TEN]) begin
            expect_choice[(i+k)%TEN] = 1'b1;
            found = 1'b1;
          end
        end
      end
    end
  end

  reg held;  // the holder was chosen, not set by reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder <= {1'b1, {(TEN - 1) {1'b0}}};
      held   <= 1'b0;
    end else if (chosen) begin
      holder <= choose_gnt;
      held   <= 1'b1;
    end
  end

  // CLASSES
  a_one_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      (choose_gnt & (choose_gnt - {{(TEN - 1) {1'b0}}, 1'b1})) == {TEN{1'b0}});
  a_choice_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (choose_gnt & ~ready) == {TEN{1'b0}});
  // A charge shows in the registered credits two cycles after its choice.
  reg chosen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_q <= 1'b0;
    end else begin
      chosen_q <= chosen;
    end
  end
  a_choice_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !(chosen && chosen_q));
  a_class_flag :
  assert property (@(posedge clk) disable iff (!rst_n) !chosen || (choose_rsv == any_work));
  a_reserved_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chosen && any_work) || ((choose_gnt & ~offer_rsv) == {TEN{1'b0}}));

  // CHOICE
  a_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(choose_slot && (requests != {TEN{1'b0}})) || chosen);
  a_round_in_choice :
  assert property (@(posedge clk) disable iff (!rst_n) turn_round == (chosen && round_due));
  a_raise_found :
  assert property (@(posedge clk) disable iff (!rst_n) !round_due || raise_found);
  a_turn_order :
  assert property (@(posedge clk) disable iff (!rst_n) !chosen || (choose_gnt == expect_choice));

  // The round end in the choice cycle, with and without a shift, and a turn kept after it.
  c_round_end :
  cover property (@(posedge clk) disable iff (!rst_n) chosen && round_due);
  c_round_both :
  cover property (@(posedge clk) disable iff (!rst_n)
      chosen && round_due && (requests == {TEN{1'b1}}));
  c_round_shift :
  cover property (@(posedge clk) disable iff (!rst_n) chosen && round_due && !level_hit[0]);
  c_turn_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      held && chosen && !round_due && (choose_gnt == holder) && ((requests & ~holder) != {TEN{1'b0}}));
  c_passed_for_debt :
  cover property (@(posedge clk) disable iff (!rst_n)
      chosen && round_due && ((requests & ~raised_elig) != {TEN{1'b0}}));

  // CHARGES PER ROUND
  // Each choice is charged its cost, and an AUTO batch its tile ops when its record turns out
  // ADMM. Those tile ops count in the round of their choice, also when they land after the next
  // round end. A new quantum restarts the tenant's count.
  reg round_odd;
  reg [TEN-1:0] late_odd;  // round of the tenant's last choice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_odd <= 1'b0;
      late_odd  <= {TEN{1'b0}};
    end else if (chosen) begin
      round_odd <= round_odd ^ round_due;
      for (i = 0; i < TEN; i = i + 1) begin
        if (choose_gnt[i]) begin
          late_odd[i] <= round_odd ^ round_due;
        end
      end
    end
  end

  function automatic [ACC_W-1:0] add_sat(input [ACC_W-1:0] a, input [ACC_W-1:0] b);
    reg [ACC_W:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      add_sat = sum[ACC_W] ? ACC_MAX : sum[ACC_W-1:0];
    end
  endfunction

  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_ten
      wire [ACC_W-1:0] cost = {1'b0, cand_cost[gt*CYC_W+:CYC_W]};
      wire [ACC_W-1:0] late = turn_late[gt] ? {1'b0, turn_late_ops} : {ACC_W{1'b0}};
      wire late_here = (late_odd[gt] == (round_odd ^ (chosen && round_due)));
      wire [ACC_W-1:0] limit = {{(ACC_W - TURN_Q_W) {1'b0}}, quantum_q[gt]} + DEBT_MAX;
      reg [ACC_W-1:0] charged;
      reg [ACC_W-1:0] charged_last;  // the round before

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          charged      <= {ACC_W{1'b0}};
          charged_last <= {ACC_W{1'b0}};
        end else if (quantum_new[gt]) begin
          charged      <= {ACC_W{1'b0}};
          charged_last <= {ACC_W{1'b0}};
        end else if (chosen && round_due) begin
          charged <= add_sat(choose_gnt[gt] ? cost : {ACC_W{1'b0}}, late_here ? late : {ACC_W{1'b0}});
          charged_last <= add_sat(charged, late_here ? {ACC_W{1'b0}} : late);
        end else begin
          charged <= add_sat(add_sat(charged, choose_gnt[gt] ? cost : {ACC_W{1'b0}}),
                             late_here ? late : {ACC_W{1'b0}});
          charged_last <= add_sat(charged_last, late_here ? {ACC_W{1'b0}} : late);
        end
      end

      a_credit_low :
      assert property (@(posedge clk) disable iff (!rst_n) credit[gt] >= CREDIT_FLOOR);
      a_credit_high :
      assert property (@(posedge clk) disable iff (!rst_n)
          credit[gt] <= $signed({1'b0, quantum_q[gt]}));
      a_round_charge :
      assert property (@(posedge clk) disable iff (!rst_n) charged <= limit);
      a_round_charge_last :
      assert property (@(posedge clk) disable iff (!rst_n) charged_last <= limit);

      c_debt :
      cover property (@(posedge clk) disable iff (!rst_n)
          credit[gt] < $signed({CREDIT_W{1'b0}}));
    end
  endgenerate

  // CREDIT REFERENCE
  // The credit follows the turn credit table: a round end raises every credit to
  // min(Q, credit + (Q << s)) ahead of the charge of its choice, a choice is charged the cost of its
  // offer (L for a drain turn), an AUTO batch found ADMM its tile ops, and a new quantum restarts
  // the credit. A choice shows in the credit from the second cycle after it and a late charge from
  // the cycle after turn_late, and both must land before the next choice.
  reg choice_q;
  reg round_q;
  reg [3:0] shift_q;
  reg [TEN-1:0] gnt_q;
  reg [CYC_W-1:0] cost_q[0:TEN-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_q <= 1'b0;
      round_q  <= 1'b0;
      shift_q  <= 4'd0;
      gnt_q    <= {TEN{1'b0}};
      for (i = 0; i < TEN; i = i + 1) begin
        cost_q[i] <= {CYC_W{1'b0}};
      end
    end else begin
      choice_q <= chosen;
      round_q  <= chosen && round_due;
      shift_q  <= raise_shift;
      gnt_q    <= choose_gnt;
      for (i = 0; i < TEN; i = i + 1) begin
        cost_q[i] <= cand_cost[i*CYC_W+:CYC_W];
      end
    end
  end

  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_reference
      wire signed [WIDE_W-1:0] q_wide = $signed({{(WIDE_W - TURN_Q_W) {1'b0}}, quantum_q[gt]});
      wire signed [WIDE_W-1:0] credit_wide = $signed({{(WIDE_W - CREDIT_W) {credit[gt][CREDIT_W-1]}}, credit[gt]});
      reg signed [WIDE_W-1:0] credit_ref;
      wire signed [WIDE_W-1:0] raised = credit_ref + (q_wide <<< shift_q);
      wire signed [WIDE_W-1:0] after_round = !round_q ? credit_ref : (raised > q_wide) ? q_wide : raised;
      wire signed [WIDE_W-1:0] charge = $signed({{(WIDE_W - CYC_W) {1'b0}}, gnt_q[gt] ? cost_q[gt] : {CYC_W{1'b0}}});
      wire signed [WIDE_W-1:0] late = $signed({{(WIDE_W - CYC_W) {1'b0}}, turn_late[gt] ? turn_late_ops : {CYC_W{1'b0}}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_ref <= {WIDE_W{1'b0}};
        end else if (quantum_new[gt]) begin
          credit_ref <= $signed({{(WIDE_W - TURN_Q_W) {1'b0}}, quantum[gt]});
        end else begin
          credit_ref <= after_round - charge - late;
        end
      end

      a_credit_ref :
      assert property (@(posedge clk) disable iff (!rst_n) credit_wide == credit_ref);
    end
  endgenerate

  a_credit_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chosen || (!choice_q && (turn_late == {TEN{1'b0}})));

  // HELD SHADOW SET
  // As in the scheduler checker, a cycle in which mtr_apply holds its shadow set with no
  // prefetch in flight, no record waiting and no swap just before is not counted.
  reg  pf_busy;
  reg  rec_wait;
  reg  swap_q;
  reg  tile_now;
  wire swap = sch_ap_op_valid && op_first;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy  <= 1'b0;
      rec_wait <= 1'b0;
      swap_q   <= 1'b0;
      tile_now <= 1'b0;
    end else begin
      swap_q   <= swap;
      tile_now <= adm_sch_tile_next;
      if (sch_ap_pf_valid) begin
        pf_busy <= 1'b1;
      end else if (ap_sch_pf_done) begin
        pf_busy <= 1'b0;
      end
      if (ap_sch_pf_done && !ap_sch_pf_fault) begin
        rec_wait <= 1'b1;
      end else if (swap || sch_ap_pf_drop) begin
        rec_wait <= 1'b0;
      end
    end
  end
  wire apply_held = !ap_sch_pf_ready && !pf_busy && !rec_wait && !swap_q && !swap;

  // CHOICE SPACING
  // While any tenant offers, a choice follows the previous one within TURN counted cycles.
  reg [15:0] gap_cycles;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_cycles <= 16'd0;
    end else if (chosen) begin
      gap_cycles <= 16'd0;
    end else if (ready != {TEN{1'b0}}) begin
      gap_cycles <= gap_cycles + {15'd0, !tile_now && !apply_held};
    end
  end
  a_choice_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_cycles <= TURN);
  c_long_gap :
  cover property (@(posedge clk) disable iff (!rst_n) gap_cycles >= TURN - 16'd1);

  // WAIT BOUND
  // Tenant T waits from the first cycle c0 in which it offers in the class being chosen until its
  // choice. A wait whose offer drops, also at a strobe, ends unchecked, so no strobe falls in a
  // checked wait. Tile-op cycles and cycles in which mtr_apply holds its shadow set outside its
  // contract are not counted. At c0 the checker takes k0, T's credit less the tile ops of its
  // AUTO batch whose prefetch has not reported, D, the round ends T needs, and E. A change of the
  // credit shows from the second cycle after its event, so they are taken in the cycle after c0.
  localparam SUM_W = 24;
  localparam HOLD_INT = 2 * BATCH_HOLD;
  localparam DEBT_OTHERS_INT = (TEN - 1) * (COST_MAX - 1);
  localparam [SUM_W-1:0] HOLD_TWICE = HOLD_INT[SUM_W-1:0];
  wire counted = !tile_now && !apply_held;
  reg [TEN-1:0] auto_wait;  // an AUTO batch of the tenant waits for its prefetch report
  reg [CYC_W-1:0] auto_tiles[0:TEN-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auto_wait <= {TEN{1'b0}};
      for (i = 0; i < TEN; i = i + 1) begin
        auto_tiles[i] <= {CYC_W{1'b0}};
      end
    end else begin
      if (ap_sch_pf_done) begin
        auto_wait <= {TEN{1'b0}};
      end
      for (i = 0; i < TEN; i = i + 1) begin
        if (choose_gnt[i]) begin
          auto_wait[i]  <= !cand_drain[i] && (cand_kind[i*D2_KIND_W+:D2_KIND_W] == KIND_AUTO);
          auto_tiles[i] <= cand_tiles[i*CYC_W+:CYC_W];
        end
      end
    end
  end

  // Charges of each tenant in this cycle, at a choice and late
  wire [SUM_W-1:0] charge_now[0:TEN-1];
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_charge
      assign charge_now[gt] = (choose_gnt[gt] ? {{(SUM_W - CYC_W) {1'b0}}, cand_cost[gt*CYC_W+:CYC_W]} :
          {SUM_W{1'b0}}) + (turn_late[gt] ? {{(SUM_W - CYC_W) {1'b0}}, turn_late_ops} : {SUM_W{1'b0}});
    end
  endgenerate

  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_wait
      wire signed [SUM_W-1:0] credit_x = {{(SUM_W - CREDIT_W) {credit[gt][CREDIT_W-1]}}, credit[gt]};
      wire signed [SUM_W-1:0] pending_x = (auto_wait[gt] || turn_late[gt]) ?
          $signed({{(SUM_W - CYC_W) {1'b0}}, auto_tiles[gt]}) : $signed({SUM_W{1'b0}});
      wire signed [SUM_W-1:0] k0_now = credit_x - pending_x;
      wire [SUM_W-1:0] q_own = {{(SUM_W - TURN_Q_W) {1'b0}}, quantum_q[gt]};
      wire [SUM_W-1:0] debt_now = k0_now[SUM_W-1] ? -k0_now : {SUM_W{1'b0}};
      wire [CREDIT_W:0] debt_short = debt_now[CREDIT_W:0];
      wire [CREDIT_W:0] rounds_short = debt_short / {2'b00, quantum_q[gt]};
      wire [SUM_W-1:0] rounds_now = (k0_now > $signed({SUM_W{1'b0}})) ? {SUM_W{1'b0}} :
          {{(SUM_W - CREDIT_W - 1) {1'b0}}, rounds_short} + 1'b1;
      wire deep_now = (k0_now <= -$signed(q_own));
      reg [SUM_W-1:0] quanta_others;
      integer u;
      always @* begin
        quanta_others = {SUM_W{1'b0}};
        for (u = 0; u < TEN; u = u + 1) begin
          if (u != gt) begin
            quanta_others = quanta_others + {{(SUM_W - TURN_Q_W) {1'b0}}, quantum_q[u]};
          end
        end
      end
      wire [SUM_W-1:0] debt_others = DEBT_OTHERS_INT[SUM_W-1:0];
      wire [SUM_W-1:0] bound_now = HOLD_TWICE + (rounds_now + 1'b1) * quanta_others +
          (deep_now ? rounds_now + 1'b1 : {{(SUM_W - 1) {1'b0}}, 1'b1}) * debt_others;

      reg waiting;
      reg fresh;  // first cycle after c0, when the credit shows every event before c0
      reg round_start;  // a round end in c0
      reg deep;  // E = D + 1
      reg signed [SUM_W-1:0] reach;  // k0 plus Q_T for every round end so far
      reg [SUM_W-1:0] wait_len;
      reg [SUM_W-1:0] wait_max;  // the bound of the specification
      reg [SUM_W-1:0] charged_others;
      reg [SUM_W-1:0] charge_max;  // charge rule over the round ends so far
      reg [SUM_W-1:0] others_now;
      integer v;
      always @* begin
        others_now = {SUM_W{1'b0}};
        for (v = 0; v < TEN; v = v + 1) begin
          if (v != gt) begin
            others_now = others_now + charge_now[v];
          end
        end
      end
      wire start = !waiting && requests[gt] && !choose_gnt[gt];
      wire going = waiting && requests[gt] && !choose_gnt[gt] && !quantum_new[gt];
      wire wait_round = chosen && round_due;
      wire [SUM_W-1:0] round_step = quanta_others + (deep_now ? debt_others : {SUM_W{1'b0}});
      wire signed [SUM_W-1:0] reach_fresh = k0_now + (round_start ? $signed(q_own) : $signed({SUM_W{1'b0}}));
      wire signed [SUM_W-1:0] reach_now = fresh ? reach_fresh : reach;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waiting        <= 1'b0;
          fresh          <= 1'b0;
          round_start    <= 1'b0;
          deep           <= 1'b0;
          reach          <= {SUM_W{1'b0}};
          wait_len       <= {SUM_W{1'b0}};
          wait_max       <= {SUM_W{1'b0}};
          charged_others <= {SUM_W{1'b0}};
          charge_max     <= {SUM_W{1'b0}};
        end else if (start) begin
          waiting        <= 1'b1;
          fresh          <= 1'b1;
          round_start    <= wait_round;
          wait_len       <= {{(SUM_W - 1) {1'b0}}, counted};
          charged_others <= others_now;
        end else if (going) begin
          fresh          <= 1'b0;
          wait_len       <= wait_len + {{(SUM_W - 1) {1'b0}}, counted};
          charged_others <= charged_others + others_now;
          reach          <= reach_now + (wait_round ? $signed(q_own) : $signed({SUM_W{1'b0}}));
          if (fresh) begin
            deep       <= deep_now;
            wait_max   <= bound_now;
            charge_max <= quanta_others + debt_others + (round_start ? round_step : {SUM_W{1'b0}}) +
                (wait_round ? round_step : {SUM_W{1'b0}});
          end else begin
            charge_max <= charge_max +
                (wait_round ? quanta_others + (deep ? debt_others : {SUM_W{1'b0}}) : {SUM_W{1'b0}});
          end
        end else begin
          waiting <= 1'b0;
          fresh   <= 1'b0;
        end
      end
      wire checked = waiting && !fresh;

      // Steps of the bound: round ends only while T is not positive, the others charged by the
      // charge rule, and the counted cycles held by the batches of c0 and those charges.
      a_wait_round :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(waiting && requests[gt] && wait_round) || (reach_now <= $signed({SUM_W{1'b0}})));
      a_wait_charge :
      assert property (@(posedge clk) disable iff (!rst_n) !checked || (charged_others <= charge_max));
      a_wait_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          !checked || (wait_len <= HOLD_TWICE + charged_others));
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) !checked || (wait_len <= wait_max));

      c_wait_round :
      cover property (@(posedge clk) disable iff (!rst_n)
          checked && choose_gnt[gt] && (charge_max > quanta_others + debt_others));
    end
  endgenerate

`ifndef FORMAL
  a_reserved_first_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      chosen && any_work |-> (choose_gnt & ~offer_rsv) == '0);
  a_no_idle_seq :
  assert property (@(posedge clk) disable iff (!rst_n) choose_slot && requests != '0 |-> chosen);
  a_round_in_choice_seq :
  assert property (@(posedge clk) disable iff (!rst_n) chosen && round_due |-> turn_round);
  a_turn_order_seq :
  assert property (@(posedge clk) disable iff (!rst_n) chosen |-> choose_gnt == expect_choice);
  a_credit_landed_seq :
  assert property (@(posedge clk) disable iff (!rst_n) chosen |-> !choice_q && turn_late == '0);
`endif

endmodule

bind mtr_sched_issue mtr_sched_arb_order_chk #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_sched_arb_order_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .host_rsv         (host_rsv),
    .cand_rdy         (cand_rdy),
    .cand_rsv         (cand_rsv),
    .cand_kind        (cand_kind),
    .cand_cost        (cand_cost),
    .cand_tiles       (cand_tiles),
    .cand_drain       (cand_drain),
    .gate             (gate),
    .choose_gnt       (choose_gnt),
    .choose_rsv       (choose_rsv),
    .choose_slot      (choose_slot),
    .turn_credit      (turn_credit),
    .turn_round       (turn_round),
    .turn_late        (turn_late),
    .turn_late_ops    (turn_late_ops),
    .sch_ap_pf_valid  (sch_ap_pf_valid),
    .ap_sch_pf_ready  (ap_sch_pf_ready),
    .ap_sch_pf_done   (ap_sch_pf_done),
    .ap_sch_pf_fault  (ap_sch_pf_fault),
    .sch_ap_pf_drop   (sch_ap_pf_drop),
    .sch_ap_op_valid  (sch_ap_op_valid),
    .op_first         (sch_ap_op_meta[OPM_FIRST_BIT]),
    .adm_sch_tile_next(adm_sch_tile_next)
);
