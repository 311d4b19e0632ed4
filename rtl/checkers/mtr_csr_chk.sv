// Bound assertions of the APB slave and the descriptor push handshake.

module mtr_csr_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic csr_sch_push_valid,
    input logic sch_csr_push_done,
    input logic [1:0] csr_state,
    input logic csr_dlo_rd_valid
);

  localparam logic [1:0] ST_PUSH = 2'd1;

  // APB RESPONSE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // PUSH HANDSHAKE
  a_push_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sch_push_valid |=> !csr_sch_push_valid);

  a_push_waits :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sch_push_valid |=> (csr_state == ST_PUSH));

  a_done_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) sch_csr_push_done |-> (csr_state == ST_PUSH));

  // DL COUNTER READS, in the first access cycle
  a_dl_read_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dlo_rd_valid |-> psel && penable && (csr_state == 2'd3));

endmodule

bind mtr_csr mtr_csr_chk u_mtr_csr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pready            (pready),
    .pslverr           (pslverr),
    .csr_sch_push_valid(csr_sch_push_valid),
    .sch_csr_push_done (sch_csr_push_done),
    .csr_state         (csr_state),
    .csr_dlo_rd_valid  (csr_dlo_rd_valid)
);
