// Bound assertions for the LDL unit.

module mtr_ldl_chk #(
    parameter LAY = 16,
    parameter TEN = 4
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     gr_ldl_valid,
    input wire                                     ldl_gr_ready,
    input wire                                     ldl_flt_valid,
    input wire                                     flt_ldl_ready,
    input wire [((LAY > 1) ? $clog2(LAY) : 1)-1:0] ldl_flt_row,
    input wire                                     ldl_flt_last,
    input wire [                       LAY*48-1:0] ldl_flt_linv,
    input wire [                             23:0] ldl_flt_dinv_mant,
    input wire [                             23:0] ldl_flt_minpiv,
    input wire [                          TEN-1:0] ldl_csr_cnt_floor,
    input wire                                     ldl_csr_ev_valid,
    input wire                                     busy,
    input wire                                     iss_v,
    input wire                                     w_v_s2,
    input wire                                     wnext_v,
    input wire                                     rcp_out_v,
    input wire                                     op_v_s3,
    input wire                                     discard,
    input wire                                     compute_drop,
    input wire                                     ldl_gr_hb_free
);

  localparam IDX_W = (LAY > 1) ? $clog2(LAY) : 1;

  wire take = gr_ldl_valid && ldl_gr_ready;
  wire beat = ldl_flt_valid && flt_ldl_ready;

  // HAND-OFF FROM GRAM
  a_gram_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) gr_ldl_valid && !ldl_gr_ready |=> gr_ldl_valid);
  a_no_take_while_output :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !ldl_flt_valid);

  // FILTER BOUNDARY
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldl_flt_valid && !flt_ldl_ready |=> ldl_flt_valid && $stable(
      ldl_flt_row
  ) && $stable(
      ldl_flt_linv
  ) && $stable(
      ldl_flt_dinv_mant
  ) && $stable(
      ldl_flt_minpiv
  ));
  a_row_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && !ldl_flt_last |=> ldl_flt_valid && ldl_flt_row == $past(
      ldl_flt_row
  ) + IDX_W'(1));
  a_last_is_top_row :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_flt_last == (ldl_flt_row == IDX_W'(LAY - 1)));
  // SOFT RESET
  a_discard_stays_idle :
  assert property (@(posedge clk) disable iff (!rst_n) discard |=> !busy && !ldl_flt_valid);
  a_dropped_group_sends_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) compute_drop |=> !busy && !ldl_flt_valid);
  a_free_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_gr_hb_free |-> $past(discard || compute_drop));
  a_valid_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_flt_valid |-> busy);

  // PIPELINE INVARIANTS
  a_issue_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) iss_v |-> busy && !ldl_flt_valid);
  a_writeback_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) op_v_s3 |-> busy);
  a_recip_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rcp_out_v |-> busy);
  a_row_of_lh_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) w_v_s2 |-> !wnext_v);

  // COUNTERS AND EVENTS
  a_floor_pulse_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ldl_csr_cnt_floor));
  a_floor_pulse_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) (ldl_csr_cnt_floor != '0) == ldl_csr_ev_valid);

endmodule

bind mtr_ldl mtr_ldl_chk #(
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_ldl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gr_ldl_valid(gr_ldl_valid),
    .ldl_gr_ready(ldl_gr_ready),
    .ldl_flt_valid(ldl_flt_valid),
    .flt_ldl_ready(flt_ldl_ready),
    .ldl_flt_row(ldl_flt_row),
    .ldl_flt_last(ldl_flt_last),
    .ldl_flt_linv(ldl_flt_linv),
    .ldl_flt_dinv_mant(ldl_flt_dinv_mant),
    .ldl_flt_minpiv(ldl_flt_minpiv),
    .ldl_csr_cnt_floor(ldl_csr_cnt_floor),
    .ldl_csr_ev_valid(ldl_csr_ev_valid),
    .busy(busy),
    .iss_v(iss_v),
    .w_v_s2(w_v_s2),
    .wnext_v(wnext_v),
    .rcp_out_v(rcp_out_v),
    .op_v_s3(op_v_s3),
    .discard(discard),
    .compute_drop(compute_drop),
    .ldl_gr_hb_free(ldl_gr_hb_free)
);
