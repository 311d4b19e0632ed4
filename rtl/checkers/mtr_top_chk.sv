// Bound assertions that the units evaluating one rule or holding one state agree.

module mtr_top_chk #(
    parameter TEN = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flt_take,
    input logic cm_take,
    input logic [TEN-1:0] csr_ten_rst,
    input logic [TEN-1:0] csr_ten_in_rst,
    input logic [TEN-1:0] flt_rst_hit,
    input logic [TEN-1:0] flt_out_rst_hit,
    input logic [TEN-1:0] io_ten_rst,
    input logic [TEN-1:0] io_out_ten_rst
);

  // mtr_io sets its copy in the first cycle after reset as well
  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // WRITE COLLISION RULE, mtr_filt against mtr_cmem
  a_write_take_agree :
  assert property (@(posedge clk) disable iff (!rst_n) flt_take == cm_take);

  // SOFT RESET COPIES
  a_filt_reset_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_rst_hit == (csr_ten_rst | csr_ten_in_rst) &&
      flt_out_rst_hit == (csr_ten_rst | csr_ten_in_rst));
  a_io_reset_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      live |-> io_ten_rst == (csr_ten_rst | csr_ten_in_rst) &&
      io_out_ten_rst == (csr_ten_rst | csr_ten_in_rst));

endmodule

bind mtr_top mtr_top_chk #(
    .TEN(TEN)
) u_mtr_top_chk (
    .clk            (clk),
    .rst_n          (rst_n_sync),
    .flt_take       (flt_cm_wr_valid && u_filt.u_out.flt_cm_wr_ready),
    .cm_take        (u_cmem.wr_take),
    .csr_ten_rst    (csr_ten_rst),
    .csr_ten_in_rst (csr_ten_in_rst),
    .flt_rst_hit    (u_filt.rst_hit),
    .flt_out_rst_hit(u_filt.u_out.rst_hit),
    .io_ten_rst     (u_io.ten_rst),
    .io_out_ten_rst (u_io.u_out.ten_rst)
);
