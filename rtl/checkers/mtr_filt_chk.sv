// Bound assertions for the filter build.

module mtr_filt_chk #(
    parameter CMEM_AW    = 13,
    parameter CMEM_W     = 1024,
    parameter CMEM_SUB_W = 5,
    parameter TEN_W      = 2,
    parameter TEN        = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               ldl_flt_valid,
    input wire               flt_ldl_ready,
    input wire               flt_cm_wr_valid,
    input wire               ap_cm_rd_valid,
    input wire [CMEM_AW-1:0] ap_cm_rd_addr,
    input wire [  TEN_W-1:0] flt_cm_wr_tenant,
    input wire [CMEM_AW-1:0] flt_cm_wr_addr,
    input wire [ CMEM_W-1:0] flt_cm_wr_data,
    input wire               wq_in_valid,
    input wire               wq_in_ready,
    input wire               prod_start,
    input wire               prod_busy,
    input wire               inv_u_we,
    input wire               out_start,
    input wire               out_busy,
    input wire               head_push,
    input wire               read_valid,
    input wire               chunk_valid,
    input wire [    TEN-1:0] rst_hit,
    input wire               gain_done,
    input wire               gain_done_tag,
    input wire [        1:0] w_full,
    input wire               flt_csr_auto_valid,
    input wire               side_push,
    input wire               out_admm,
    input wire               head_push_any
);

  // WRITE HANDSHAKE
  // A write transfers unless a read of the same cycle addresses its sub-bank. A waiting word is
  // withdrawn only when its tenant enters soft reset.
  wire flt_cm_wr_ready = !(ap_cm_rd_valid &&
      (ap_cm_rd_addr[CMEM_SUB_W-1:0] == flt_cm_wr_addr[CMEM_SUB_W-1:0]));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_cm_wr_valid && !flt_cm_wr_ready |=> rst_hit[$past(
      flt_cm_wr_tenant
  )] || flt_cm_wr_valid && $stable(
      flt_cm_wr_addr
  ) && $stable(
      flt_cm_wr_tenant
  ) && $stable(
      flt_cm_wr_data
  ));

  // A taken word is not presented again.
  a_wr_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_cm_wr_valid && flt_cm_wr_ready |=> !flt_cm_wr_valid || !$stable(
      flt_cm_wr_addr
  ) || !$stable(
      flt_cm_wr_data
  ));

  // WRITE QUEUE NEVER OVERFLOWS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_in_valid |-> wq_in_ready);

  // STAGE HAND-OFFS
  a_prod_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prod_start |-> !prod_busy);
  a_out_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> !out_busy);

  // HEADER AFTER THE LAST COEFFICIENT WORD
  a_header_last :
  assert property (@(posedge clk) disable iff (!rst_n) head_push |-> !read_valid && !chunk_valid);

  // ZF GAIN LANDS IN A HALF THAT IS BEING FILLED
  a_gain_half_free :
  assert property (@(posedge clk) disable iff (!rst_n) gain_done |-> !w_full[gain_done_tag]);

  // ADMM AND AUTO
  // The AUTO count follows a written header, three cycles after its accept.
  a_auto_pulse_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) flt_csr_auto_valid |-> $past(
      flt_cm_wr_valid && flt_cm_wr_ready, 3
  ));
  a_side_words_only_admm :
  assert property (@(posedge clk) disable iff (!rst_n) side_push |-> out_admm && !head_push_any);

  // LDL BEATS HELD UNTIL TAKEN
  a_ldl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldl_flt_valid && !flt_ldl_ready |=> ldl_flt_valid);

  // CONTROL KNOWN
  a_u_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(inv_u_we));

endmodule

bind mtr_filt mtr_filt_chk #(
    .CMEM_AW   (CMEM_AW),
    .CMEM_W    (CMEM_W),
    .CMEM_SUB_W(CMEM_SUB_W),
    .TEN_W     (TEN_W),
    .TEN       (TEN)
) u_mtr_filt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ldl_flt_valid(ldl_flt_valid),
    .flt_ldl_ready(flt_ldl_ready),
    .flt_cm_wr_valid(flt_cm_wr_valid),
    .ap_cm_rd_valid(ap_cm_rd_valid),
    .ap_cm_rd_addr(ap_cm_rd_addr),
    .flt_cm_wr_tenant(flt_cm_wr_tenant),
    .flt_cm_wr_addr(flt_cm_wr_addr),
    .flt_cm_wr_data(flt_cm_wr_data),
    .wq_in_valid(u_out.wq_in_valid),
    .wq_in_ready(u_out.wq_in_ready),
    .prod_start(prod_start),
    .prod_busy(prod_busy),
    .inv_u_we(inv_u_we),
    .out_start(out_start),
    .out_busy(out_busy),
    .head_push(u_out.head_push),
    .read_valid(u_out.read_valid),
    .chunk_valid(u_out.chunk_valid),
    .rst_hit(rst_hit),
    .gain_done(gain_done),
    .gain_done_tag(gain_done_tag),
    .w_full(w_full),
    .flt_csr_auto_valid(flt_csr_auto_valid),
    .side_push(u_out.side_push),
    .out_admm(u_out.admm),
    .head_push_any(u_out.head_push)
);
