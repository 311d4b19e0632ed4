// Reachability of completions in the scheduler proof.

module mtr_sched_cover #(
    parameter TEN = 4
) (
    input wire           clk,
    input wire           rst_n,
    input wire [TEN-1:0] sch_csr_cnt_admit,
    input wire [TEN-1:0] sch_csr_cnt_abort
);

  c_admit :
  cover property (@(posedge clk) disable iff (!rst_n) sch_csr_cnt_admit[0]);
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) sch_csr_cnt_abort[0]);

endmodule

bind mtr_sched mtr_sched_cover #(
    .TEN(TEN)
) u_mtr_sched_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_csr_cnt_admit(sch_csr_cnt_admit),
    .sch_csr_cnt_abort(sch_csr_cnt_abort)
);
