// Formal environment of one completion queue: reset in the first cycle.

module mtr_sched_cq_env (
    input wire clk,
    input wire rst_n
);

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

endmodule

bind mtr_sched_cq mtr_sched_cq_env u_mtr_sched_cq_env (
    .clk  (clk),
    .rst_n(rst_n)
);
