// Bound assertions of the fixed mtr_dlout latency and its register read port.

module mtr_dlout_chk #(
    parameter OPM_W = 19
) (
    input wire             clk,
    input wire             rst_n,
    input wire             ap_dl_valid,
    input wire [OPM_W-1:0] ap_dl_meta,
    input wire             dlo_io_valid,
    input wire [OPM_W-1:0] dlo_io_meta,
    input wire             csr_dlo_rd_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // THREE CYCLES, NO STALL
  a_vector_leaves :
  assert property (ap_dl_valid |-> ##3 dlo_io_valid && dlo_io_meta == $past(ap_dl_meta, 3));
  a_no_vector_from_nowhere :
  assert property (!ap_dl_valid |-> ##3 !dlo_io_valid);

  // READ PORT, one APB access at a time
  a_read_one_cycle :
  assert property (csr_dlo_rd_valid |=> !csr_dlo_rd_valid);

endmodule

bind mtr_dlout mtr_dlout_chk #(
    .OPM_W(OPM_W)
) u_mtr_dlout_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ap_dl_valid     (ap_dl_valid),
    .ap_dl_meta      (ap_dl_meta),
    .dlo_io_valid    (dlo_io_valid),
    .dlo_io_meta     (dlo_io_meta),
    .csr_dlo_rd_valid(csr_dlo_rd_valid)
);
