// Batch choice of the scheduler: classes, round-robin order and the wait bound.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_arb_order_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    input wire           clk,
    input wire           rst_n,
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
  localparam WAIT_INT = (TEN + 1) * TURN;
  localparam [15:0] WAIT_MAX = WAIT_INT[15:0];
  localparam PASS_INT = TEN - 1;
  localparam [3:0] PASS_MAX = PASS_INT[3:0];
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

  // ROUND ROBIN FROM THE LAST CHOICE
  reg [TEN-1:0] last_choice;
  reg [TEN-1:0] expect_choice;
  reg found;
  integer i;
  integer k;
  always @* begin
    expect_choice = {TEN{1'b0}};
    found = 1'b0;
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
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_choice <= {1'b1, {(TEN - 1) {1'b0}}};
    end else if (chosen) begin
      last_choice <= choose_gnt;
    end
  end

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
  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_ten
      reg [15:0] wait_cycles;
      reg [ 3:0] passed_over;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_cycles <= 16'd0;
          passed_over <= 4'd0;
        end else if (work[gt] && !choose_gnt[gt]) begin
          wait_cycles <= wait_cycles + {15'd0, !tile_now && !apply_held};
          passed_over <= passed_over + {3'd0, chosen};
        end else begin
          wait_cycles <= 16'd0;
          passed_over <= 4'd0;
        end
      end

      // Every other tenant is chosen at most once while this one waits with work.
      a_passed_over :
      assert property (@(posedge clk) disable iff (!rst_n) passed_over <= PASS_MAX);

      // The wait so far is the turns already passed plus the turn in progress. Each passed turn
      // adds its choice cycle, which the turn count leaves out. With the turn bound this makes the
      // wait bound inductive.
      a_wait_split :
      assert property (@(posedge clk) disable iff (!rst_n)
          {12'd0, passed_over} * TURN_STEP + turn_cycles >= wait_cycles);
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= WAIT_MAX);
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
    .TEN(TEN)
) u_mtr_sched_arb_order_chk (
    .clk              (clk),
    .rst_n            (rst_n),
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
