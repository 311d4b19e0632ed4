// Bound assertions for one tenant's deficit: load at the strobe, charge by class, no other change.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_arb_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sym_stb,
    cfg_rsv,
    deficit,
    cost,
    need,
    cand_rdy,
    cand_rsv,
    choose_gnt,
    choose_rsv,
    extra,
    drain
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire sym_stb;
  input wire [CYC_W-1:0] cfg_rsv;
  input wire [CYC_W-1:0] deficit;
  input wire [CYC_W-1:0] cost;
  input wire [CYC_W-1:0] need;  // deficit that makes the offer reserved
  input wire cand_rdy;
  input wire cand_rsv;
  input wire choose_gnt;
  input wire choose_rsv;
  input wire [CYC_W-1:0] extra;
  input wire drain;  // the offer is a drain turn

  reg past_valid;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // CLASS OF A CHOICE
  a_chosen_ready :
  assert property (@(posedge clk) disable iff (!rst_n) choose_gnt |-> cand_rdy);
  a_class_matches_deficit :
  assert property (@(posedge clk) disable iff (!rst_n) choose_gnt |-> (choose_rsv == cand_rsv));
  a_rsv_is_covered :
  assert property (@(posedge clk) disable iff (!rst_n) cand_rdy |-> (cand_rsv == (deficit >= need)));
  a_need_covers_cost :
  assert property (@(posedge clk) disable iff (!rst_n) cand_rdy |-> (need >= cost));

  // DRAIN OFFERS
  // A drain turn of L slots is charged L and reserved exactly when the deficit covers L.
  a_drain_cost :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cand_rdy && drain) |-> ((cost == need) && (cost != {CYC_W{1'b0}}) && (cost <= BATCH_MAX)));

  // DEFICIT CHANGES
  a_load :
  assert property (@(posedge clk) disable iff (!rst_n) sym_stb |=> deficit == $past(cfg_rsv));
  a_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!sym_stb && choose_gnt && choose_rsv) |=> deficit == $past(
      deficit
  ) - $past(
      cost
  ));
  a_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!sym_stb && !(choose_gnt && choose_rsv) && (extra != {CYC_W{1'b0}})) |=>
      deficit == (($past(
      deficit
  ) > $past(
      extra
  )) ? $past(
      deficit
  ) - $past(
      extra
  ) : {CYC_W{1'b0}}));
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (past_valid && !sym_stb && !(choose_gnt && choose_rsv) && (extra == {CYC_W{1'b0}})) |=>
      deficit == $past(
      deficit
  ));

endmodule

bind mtr_sched_ten mtr_sched_arb_chk #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_sched_arb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sym_stb   (sym_stb),
    .cfg_rsv   (cfg_rsv),
    .deficit   (deficit),
    .cost      (cand_cost),
    .need      (off_need),
    .cand_rdy  (cand_rdy),
    .cand_rsv  (cand_rsv),
    .choose_gnt(choose_gnt),
    .choose_rsv(choose_rsv),
    .extra     (auto_admm ? auto_extra : {CYC_W{1'b0}}),
    .drain     (cand_drain)
);
