// Bound assertions for the pivot and reciprocal stage of the LDL unit.
module mtr_ldl_pivot_chk #(
    parameter LAY = 16
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   piv_load,
    input wire                                   rcp_in_v,
    input wire                                   rcp_out_v,
    input wire [                           23:0] piv_floor,
    input wire [                           23:0] piv_min,
    input wire                                   piv_floored,
    input wire [((LAY > 1) ? $clog2(LAY) : 1):0] piv_floor_count,
    input wire [((LAY > 1) ? $clog2(LAY) : 1):0] piv_layers
);
  // GROUP START
  a_no_reciprocal_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) piv_load |-> !rcp_in_v && !rcp_out_v);
  // FLOOR STATISTICS
  a_floored_has_count :
  assert property (@(posedge clk) disable iff (!rst_n) piv_floored |-> piv_floor_count != 0);
  a_count_within_layers :
  assert property (@(posedge clk) disable iff (!rst_n) piv_floor_count <= piv_layers);
  a_floored_min_at_floor :
  assert property (@(posedge clk) disable iff (!rst_n) piv_floored |-> piv_min <= piv_floor);
endmodule
bind mtr_ldl_pivot mtr_ldl_pivot_chk #(
    .LAY(LAY)
) u_mtr_ldl_pivot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .piv_load(piv_load),
    .rcp_in_v(piv_rcp_in_valid),
    .rcp_out_v(rcp_out_v),
    .piv_floor(piv_floor),
    .piv_min(piv_min),
    .piv_floored(piv_floored),
    .piv_floor_count(piv_floor_count),
    .piv_layers(piv_layers)
);
