// Bound assertions for the pivot and L^H row stage of the LDL unit.
module mtr_ldl_pivot_chk #(
    parameter LAY = 16
) (
    input wire clk,
    input wire rst_n,
    input wire piv_load,
    input wire rcp_out_v,
    input wire w_start,
    input wire w_v_s2,
    input wire piv_wnext_v,
    input wire piv_wnext_take,
    input wire piv_last
);
  // ROW OF L^H
  a_row_of_lh_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) w_v_s2 |-> !piv_wnext_v);
  a_take_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) piv_wnext_take |-> piv_wnext_v);
  a_row_or_last :
  assert property (@(posedge clk) disable iff (!rst_n) rcp_out_v |-> (w_start != piv_last));
  // GROUP
  a_no_load_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) piv_load |-> !rcp_out_v && !piv_wnext_v);
endmodule
bind mtr_ldl_pivot mtr_ldl_pivot_chk #(
    .LAY(LAY)
) u_mtr_ldl_pivot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .piv_load(piv_load),
    .rcp_out_v(rcp_out_v),
    .w_start(w_start),
    .w_v_s2(w_v_s2),
    .piv_wnext_v(piv_wnext_v),
    .piv_wnext_take(piv_wnext_take),
    .piv_last(piv_last)
);
