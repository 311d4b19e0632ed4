// Bound assertions for the Gram unit.

module mtr_gram_chk #(
    parameter LAY = 16,
    parameter TEN = 4
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          est_s_tvalid,
    input wire                          est_s_tready,
    input wire                          est_s_tlast,
    input wire [                   1:0] est_s_tid,
    input wire [                  15:0] est_s_tuser,
    input wire [            LAY*32-1:0] est_s_tdata,
    input wire                          gr_ldl_valid,
    input wire                          ldl_gr_ready,
    input wire [                   5:0] gr_ldl_exp,
    input wire [                  23:0] gr_ldl_rho,
    input wire [                   1:0] gr_ldl_hslot,
    input wire [(LAY*(LAY+1)/2)*48-1:0] gr_ldl_gram,
    input wire                          flt_gr_hb_free,
    input wire [                   1:0] flt_gr_hb_free_slot,
    input wire                          ldl_gr_hb_free,
    input wire [                   1:0] ldl_gr_hb_free_slot,
    input wire [               TEN-1:0] gr_csr_rank_valid,
    input wire                          open,
    input wire [                   1:0] open_hslot,
    input wire [                   3:0] hb_busy,
    input wire                          handoff_busy,
    input wire                          act_open,
    input wire                          act_done,
    input wire [                   1:0] pick,
    input wire [                   3:0] freeing
);

  // ESTIMATE STREAM
  a_est_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_s_tvalid && !est_s_tready |=> est_s_tvalid && $stable(
      est_s_tdata
  ) && $stable(
      est_s_tlast
  ) && $stable(
      est_s_tid
  ) && $stable(
      est_s_tuser
  ));

  // H BUFFER SLOTS
  a_open_holds_slot :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> hb_busy[open_hslot]);
  a_pick_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) act_open |-> !hb_busy[pick] || freeing[pick]);
  a_free_of_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) flt_gr_hb_free |-> hb_busy[flt_gr_hb_free_slot]);
  a_free_not_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_gr_hb_free && open |-> flt_gr_hb_free_slot != open_hslot);
  a_ldl_free_of_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_gr_hb_free |-> hb_busy[ldl_gr_hb_free_slot]);
  a_ldl_free_not_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldl_gr_hb_free && open |-> ldl_gr_hb_free_slot != open_hslot);
  a_two_frees_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldl_gr_hb_free && flt_gr_hb_free |-> ldl_gr_hb_free_slot != flt_gr_hb_free_slot);
  a_handoff_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) gr_ldl_valid |-> hb_busy[gr_ldl_hslot]);

  // HAND-OFF
  a_done_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) act_done |-> !handoff_busy);
  a_valid_within_busy :
  assert property (@(posedge clk) disable iff (!rst_n) gr_ldl_valid |-> handoff_busy);
  a_handoff_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gr_ldl_valid && !ldl_gr_ready |=> gr_ldl_valid && $stable(
      gr_ldl_gram
  ) && $stable(
      gr_ldl_exp
  ) && $stable(
      gr_ldl_rho
  ) && $stable(
      gr_ldl_hslot
  ));

  // RANKING
  a_rank_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gr_csr_rank_valid));

endmodule

bind mtr_gram mtr_gram_chk #(
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_gram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .est_s_tvalid(est_s_tvalid),
    .est_s_tready(est_s_tready),
    .est_s_tlast(est_s_tlast),
    .est_s_tid(est_s_tid),
    .est_s_tuser(est_s_tuser),
    .est_s_tdata(est_s_tdata),
    .gr_ldl_valid(gr_ldl_valid),
    .ldl_gr_ready(ldl_gr_ready),
    .gr_ldl_exp(gr_ldl_exp),
    .gr_ldl_rho(gr_ldl_rho),
    .gr_ldl_hslot(gr_ldl_hslot),
    .gr_ldl_gram(gr_ldl_gram),
    .flt_gr_hb_free(flt_gr_hb_free),
    .flt_gr_hb_free_slot(flt_gr_hb_free_slot),
    .ldl_gr_hb_free(ldl_gr_hb_free),
    .ldl_gr_hb_free_slot(ldl_gr_hb_free_slot),
    .gr_csr_rank_valid(gr_csr_rank_valid),
    .open(open),
    .open_hslot(open_hslot),
    .hb_busy(hb_busy),
    .handoff_busy(handoff_busy),
    .act_open(act_open),
    .act_done(act_done),
    .pick(pick),
    .freeing(freeing)
);
