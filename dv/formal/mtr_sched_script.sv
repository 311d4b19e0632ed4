// Push times, EST ends and pops of the deep scheduler runs.

module mtr_sched_script #(
    parameter TEN   = 4,
    parameter TEN_W = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              csr_sch_push_valid,
    input wire [   TEN-1:0] csr_sch_cq_pop,
    input wire [TEN*32-1:0] sch_csr_cq_head,
    input wire [   TEN-1:0] sch_gr_est_act,
    input wire              flt_sch_est_done,
    input wire [TEN_W-1:0]  flt_sch_est_tenant
);

  localparam [1:0] JOB_EST = 2'd0;
  localparam [3:0] PUSH_FIRST = 4'd1;
  localparam [3:0] PUSH_SECOND = 4'd8;

  reg [3:0] step;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= 4'd0;
    end else if (step != 4'hf) begin
      step <= step + 4'd1;
    end
  end
  wire head_est = sch_csr_cq_head[31] && (sch_csr_cq_head[13:12] == JOB_EST);

  // Tenant 0 pushes in the first cycle after reset and seven cycles later. The filter ends an EST
  // job at once, and software pops EST entries as they appear.
  always @* begin
    assume (csr_sch_push_valid == ((step == PUSH_FIRST) || (step == PUSH_SECOND)));
    assume (flt_sch_est_done == sch_gr_est_act[0]);
    if (flt_sch_est_done) assume (flt_sch_est_tenant == {TEN_W{1'b0}});
    assume (csr_sch_cq_pop[0] == head_est);
  end

endmodule

bind mtr_sched mtr_sched_script #(
    .TEN  (TEN),
    .TEN_W(TEN_W)
) u_mtr_sched_script (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_sch_push_valid(csr_sch_push_valid),
    .csr_sch_cq_pop    (csr_sch_cq_pop),
    .sch_csr_cq_head   (sch_csr_cq_head),
    .sch_gr_est_act    (sch_gr_est_act),
    .flt_sch_est_done  (flt_sch_est_done),
    .flt_sch_est_tenant(flt_sch_est_tenant)
);
