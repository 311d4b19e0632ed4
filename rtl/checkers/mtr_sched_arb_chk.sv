// Bound assertions for one tenant's deficit: load at the strobe, charge by class, no other change.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_arb_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        sym_stb,
    input wire [15:0] cfg_rsv,
    input wire [15:0] deficit,
    input wire [15:0] cost,
    input wire        cand_rdy,
    input wire        cand_rsv,
    input wire        choose_gnt,
    input wire        choose_rsv,
    input wire [15:0] extra
);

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
  assert property (@(posedge clk) disable iff (!rst_n) cand_rdy |-> (cand_rsv == (deficit >= cost)));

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
      (!sym_stb && !(choose_gnt && choose_rsv) && (extra != 16'd0)) |=>
      deficit == (($past(
      deficit
  ) > $past(
      extra
  )) ? $past(
      deficit
  ) - $past(
      extra
  ) : 16'd0));
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (past_valid && !sym_stb && !(choose_gnt && choose_rsv) && (extra == 16'd0)) |=>
      deficit == $past(
      deficit
  ));

endmodule

bind mtr_sched_ten mtr_sched_arb_chk u_mtr_sched_arb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sym_stb   (sym_stb),
    .cfg_rsv   (cfg_rsv),
    .deficit   (deficit),
    .cost      (cand_cost),
    .cand_rdy  (cand_rdy),
    .cand_rsv  (cand_rsv),
    .choose_gnt(choose_gnt),
    .choose_rsv(choose_rsv),
    .extra     (auto_admm ? auto_extra : 16'd0)
);
