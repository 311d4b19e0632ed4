// ADMM budgets of AUTO jobs: every bank an AUTO UL job binds is covered by the budget of its cost.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_budget_chk #(
    parameter TEN = 4,
    parameter QE_W = 136,
    parameter GROUP_W = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [        TEN-1:0] act_gnt,
    input wire [        TEN-1:0] act_est,
    input wire [   TEN*QE_W-1:0] head_data,
    input wire                   cm_sch_bind_ok,
    input wire                   cm_sch_bind_bank,
    input wire [            1:0] cm_sch_bind_kind,
    input wire [        TEN-1:0] sch_gr_est_act,
    input wire [        TEN-1:0] sch_gr_est_bank,
    input wire [      TEN*2-1:0] sch_gr_est_kind,
    input wire [TEN*GROUP_W-1:0] sch_gr_est_budget
);

  // QUEUE ENTRY FIELDS
  // Type on top, then from the low end: budget, group count, bundle, iterations, modulation and
  // kind.
  localparam [1:0] TYPE_UL = 2'd1;
  localparam [1:0] KIND_AUTO = 2'd2;
  localparam KIND_LSB = 2 * GROUP_W + 2 + 4 + 2;

  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_ten
      wire [QE_W-1:0] entry = head_data[gt*QE_W+:QE_W];
      wire [GROUP_W-1:0] entry_budget = entry[GROUP_W-1:0];
      wire entry_auto = (entry[KIND_LSB+:2] == KIND_AUTO);
      wire bind_auto_ul = act_gnt[gt] && !act_est[gt] && cm_sch_bind_ok && (cm_sch_bind_kind == KIND_AUTO) &&
          (entry[QE_W-1-:2] == TYPE_UL) && entry_auto;
      wire est_auto = sch_gr_est_act[gt] && (sch_gr_est_kind[gt*2+:2] == KIND_AUTO);
      wire [GROUP_W-1:0] est_budget = sch_gr_est_budget[gt*GROUP_W+:GROUP_W];

      // BANK BUDGETS
      // The budget an AUTO bank was built with is the one its EST job showed the filter build.
      reg [GROUP_W-1:0] bank_built[0:1];
      reg [GROUP_W-1:0] own_at_claim;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_built[0] <= {GROUP_W{1'b0}};
          bank_built[1] <= {GROUP_W{1'b0}};
          own_at_claim  <= {GROUP_W{1'b0}};
        end else begin
          if (sch_gr_est_act[gt]) begin
            bank_built[sch_gr_est_bank[gt]] <= est_auto ? est_budget : {GROUP_W{1'b0}};
          end
          if (act_gnt[gt] && act_est[gt]) begin
            own_at_claim <= entry_budget;
          end
        end
      end

      // COVERAGE OF THE BOUND BANK
      a_auto_bank_covered :
      assert property (@(posedge clk) disable iff (!rst_n)
          !bind_auto_ul || (entry_budget >= bank_built[cm_sch_bind_bank]));

`ifdef FORMAL
      // The harness pushes for tenant 0 only.
      if (gt == 0) begin : g_cover
        c_auto_bank_bind :
        cover property (@(posedge clk) disable iff (!rst_n)
            bind_auto_ul && (bank_built[cm_sch_bind_bank] != {GROUP_W{1'b0}}));
      end
`endif

      // The side area was sized for the own budget of the push.
      a_est_within_own :
      assert property (@(posedge clk) disable iff (!rst_n) !est_auto || (est_budget <= own_at_claim));
    end
  endgenerate

endmodule

bind mtr_sched_jobs mtr_sched_budget_chk #(
    .TEN    (TEN),
    .QE_W   (QE_W),
    .GROUP_W(GROUP_W)
) u_mtr_sched_budget_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .act_gnt          (act_gnt),
    .act_est          (act_est),
    .head_data        (head_data),
    .cm_sch_bind_ok   (cm_sch_bind_ok),
    .cm_sch_bind_bank (cm_sch_bind_bank),
    .cm_sch_bind_kind (cm_sch_bind_kind),
    .sch_gr_est_act   (sch_gr_est_act),
    .sch_gr_est_bank  (sch_gr_est_bank),
    .sch_gr_est_kind  (sch_gr_est_kind),
    .sch_gr_est_budget(sch_gr_est_budget)
);
