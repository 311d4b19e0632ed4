// Batch choice of the scheduler: classes, round-robin order and the wait bound.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_arb_order_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    parameter QW  = 3
) (
    input wire           clk,
    input wire           rst_n,
    input wire [TEN*QW-1:0] quantum,
    input wire [TEN-1:0] cand_rdy,
    input wire [TEN-1:0] cand_rsv,
    input wire [TEN-1:0] gate,
    input wire [TEN-1:0] choose_gnt,
    input wire           choose_rsv,
    input wire           sch_ap_pf_valid,
    input wire           ap_sch_pf_ready,
    input wire           ap_sch_pf_done,
    input wire           ap_sch_pf_fault,
    input wire           sch_ap_pf_drop,
    input wire           sch_ap_op_valid,
    input wire           op_first,
    input wire           adm_sch_tile_next
);

  localparam REC_WORDS = 3 * ANT / 8 + 1;
  localparam SLOT_WORDS = (3 * LAY + 7) / 8;
  localparam P_ADMM = REC_WORDS + 1 + SLOT_WORDS;
  localparam TURN = (P_ADMM + 8 > 48) ? P_ADMM + 8 : 48;
  localparam TURN_STEP_INT = TURN + 1;
  localparam [15:0] TURN_STEP = TURN_STEP_INT[15:0];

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

  // ROUND ROBIN IN TURNS
  // The tenant chosen last keeps the choice while it requests and its turn of quantum choices
  // lasts (a quantum of zero acts as one). Otherwise the first requester after it is chosen.
  reg [TEN-1:0] last_choice;
  reg [QW-1:0] turn_used;
  reg turn_more;
  reg [TEN-1:0] expect_choice;
  reg [QW-1:0] choice_quantum;
  reg found;
  integer i;
  integer k;
  always @* begin
    expect_choice = {TEN{1'b0}};
    found = 1'b0;
    if (turn_more && ((requests & last_choice) != {TEN{1'b0}})) begin
      expect_choice = last_choice;
      found = 1'b1;
    end
    for (i = 0; i < TEN; i = i + 1) begin
      if (last_choice[i]) begin
        for (k = 1; k <= TEN; k = k + 1) begin
          if (!found && requests[(i+k)%TEN]) begin
            expect_choice[(i+k)%TEN] = 1'b1;
            found = 1'b1;
          end
        end
      end
    end
    choice_quantum = {QW{1'b0}};
    for (i = 0; i < TEN; i = i + 1) begin
      if (choose_gnt[i]) begin
        choice_quantum = quantum[i*QW+:QW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_choice <= {1'b1, {(TEN - 1) {1'b0}}};
      turn_used   <= {QW{1'b0}};
      turn_more   <= 1'b0;
    end else if (chosen) begin
      last_choice <= choose_gnt;
      if (choose_gnt == last_choice) begin
        if (turn_used != {QW{1'b1}}) begin
          turn_used <= turn_used + 1'b1;
        end
        turn_more <= ((turn_used + 1'b1) < choice_quantum) && (turn_used != {QW{1'b1}});
      end else begin
        turn_used <= {{(QW - 1) {1'b0}}, 1'b1};
        turn_more <= ({{(QW - 1) {1'b0}}, 1'b1} < choice_quantum);
      end
    end
  end

  // A turn of more than one choice while another tenant requests.
  c_turn_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      chosen && (choose_gnt == last_choice) && ((requests & ~last_choice) != {TEN{1'b0}}));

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

  // CLASSES
  a_one_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      (choose_gnt & (choose_gnt - {{(TEN - 1) {1'b0}}, 1'b1})) == {TEN{1'b0}});
  a_choice_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (choose_gnt & ~ready) == {TEN{1'b0}});
  a_class_flag :
  assert property (@(posedge clk) disable iff (!rst_n) !chosen || (choose_rsv == any_work));
  a_reserved_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(chosen && any_work) || ((choose_gnt & ~offer_rsv) == {TEN{1'b0}}));
  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) !chosen || (choose_gnt == expect_choice));

  // TURN
  // While any tenant requests, a choice follows the previous one within TURN counted cycles.
  localparam [15:0] TURN_MAX = TURN[15:0];
  reg [15:0] turn_cycles;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_cycles <= 16'd0;
    end else if (chosen) begin
      turn_cycles <= 16'd0;
    end else if (ready != {TEN{1'b0}}) begin
      turn_cycles <= turn_cycles + {15'd0, !tile_now && !apply_held};
    end
  end
  a_turn_bound :
  assert property (@(posedge clk) disable iff (!rst_n) turn_cycles <= TURN_MAX);
  c_long_turn :
  cover property (@(posedge clk) disable iff (!rst_n) turn_cycles >= TURN_MAX - 16'd1);

  // WAIT BOUND PER TENANT
  // Every other tenant takes at most one turn while this one waits with work, so the wait is at
  // most the other tenants' quanta in choices and W = (2 + their quanta) x TURN in counted cycles.
  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_ten
      reg [7:0] others;
      integer u;
      always @* begin
        others = 8'd0;
        for (u = 0; u < TEN; u = u + 1) begin
          if (u != gt) begin
            others = others + ((quantum[u*QW+:QW] == {QW{1'b0}}) ? 8'd1 :
                {{(8 - QW) {1'b0}}, quantum[u*QW+:QW]});
          end
        end
      end
      wire [15:0] wait_max = ({8'd0, others} + 16'd2) * TURN_MAX;

      reg [15:0] wait_cycles;
      reg [ 7:0] passed_over;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_cycles <= 16'd0;
          passed_over <= 8'd0;
        end else if (work[gt] && !choose_gnt[gt]) begin
          wait_cycles <= wait_cycles + {15'd0, !tile_now && !apply_held};
          passed_over <= passed_over + {7'd0, chosen};
        end else begin
          wait_cycles <= 16'd0;
          passed_over <= 8'd0;
        end
      end

      a_passed_over :
      assert property (@(posedge clk) disable iff (!rst_n) passed_over <= others);

      // The wait so far is the turns already passed plus the turn in progress. Each passed turn
      // adds its choice cycle, which the turn count leaves out. With the turn bound this makes the
      // wait bound inductive.
      a_wait_split :
      assert property (@(posedge clk) disable iff (!rst_n)
          {8'd0, passed_over} * TURN_STEP + turn_cycles >= wait_cycles);
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= wait_max);
    end
  endgenerate

`ifndef FORMAL
  a_reserved_first_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      chosen && any_work |-> (choose_gnt & ~offer_rsv) == '0);
  a_round_robin_seq :
  assert property (@(posedge clk) disable iff (!rst_n) chosen |-> choose_gnt == expect_choice);
`endif

endmodule

bind mtr_sched_issue mtr_sched_arb_order_chk #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN),
    .QW (QUANTUM_W)
) u_mtr_sched_arb_order_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .quantum          (quantum),
    .cand_rdy         (cand_rdy),
    .cand_rsv         (cand_rsv),
    .gate             (gate),
    .choose_gnt       (choose_gnt),
    .choose_rsv       (choose_rsv),
    .sch_ap_pf_valid  (sch_ap_pf_valid),
    .ap_sch_pf_ready  (ap_sch_pf_ready),
    .ap_sch_pf_done   (ap_sch_pf_done),
    .ap_sch_pf_fault  (ap_sch_pf_fault),
    .sch_ap_pf_drop   (sch_ap_pf_drop),
    .sch_ap_op_valid  (sch_ap_op_valid),
    .op_first         (sch_ap_op_meta[OPM_FIRST_BIT]),
    .adm_sch_tile_next(adm_sch_tile_next)
);
