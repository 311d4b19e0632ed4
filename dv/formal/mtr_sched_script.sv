// Push times, jobs, strobes and packet closes of the deep scheduler runs, one flow per run.

module mtr_sched_script #(
    parameter TEN  = 2,
    parameter FLOW = 0,  // FLOW_EST or FLOW_OPS
    parameter PIN  = 0   // covers: one job run to its last op
) (
    input wire              clk,
    input wire              rst_n,
    input wire              sym_stb,
    input wire              push_valid,
    input wire [       1:0] push_type,
    input wire [       1:0] push_kind,
    input wire              cq_pop,
    input wire [       1:0] bind_kind,
    input wire              closed_valid,
    input wire [       3:0] closed_status,
    input wire              dclosed_valid,
    input wire [       3:0] dclosed_status,
    input wire [TEN*32-1:0] sch_csr_cq_head
);

  localparam FLOW_EST = 0;
  localparam FLOW_OPS = 1;
  localparam [1:0] JOB_EST = 2'd0;
  localparam [1:0] JOB_UL = 2'd1;
  localparam [1:0] JOB_DL = 2'd2;
  localparam [1:0] KIND_ADMM = 2'd1;
  localparam [1:0] KIND_ZF = 2'd3;
  localparam [3:0] ST_OK = 4'd0;
  localparam [3:0] PUSH_FIRST = 4'd1;
  localparam [3:0] PUSH_SECOND = 4'd8;

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;

  reg [3:0] step;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= 4'd0;
    end else if (step != 4'hf) begin
      step <= step + 4'd1;
    end
  end

  wire head_est = sch_csr_cq_head[31] && (sch_csr_cq_head[13:12] == JOB_EST);

  // LEGAL DESCRIPTORS
  always @* begin
    if (push_valid) begin
      assume (push_type != 2'd3);
      if (push_type != JOB_EST) assume ((push_type == JOB_DL) == (push_kind == KIND_ZF));
    end
  end

  // PUSHES
  // Tenant 0 pushes in the first cycle after reset and may push again seven cycles later. In the
  // EST flow both jobs are free, and software pops EST entries as they appear. In the ops flow the
  // first job is an ADMM UL job or a DL job.
  always @* begin
    if (step == PUSH_FIRST) begin
      assume (push_valid);
    end else if ((step != PUSH_SECOND) || PIN) begin
      assume (!push_valid);
    end
    if (FLOW == FLOW_EST) assume (cq_pop == head_est);
    if ((FLOW == FLOW_OPS) && (step == PUSH_FIRST)) begin
      assume (((push_type == JOB_UL) && (push_kind == KIND_ADMM)) || (push_type == JOB_DL));
    end
  end

  // OPS FLOW
  // No symbol strobe comes and reset stays off after the first cycle, so the first job runs to its
  // last op without a deadline abort. For the covers it is the only job, its bank matches it, and io
  // closes its packet with ST_OK.
  reg [1:0] job_kind;
  always @(posedge clk) if (push_valid) job_kind <= push_kind;

  generate
    if (FLOW == FLOW_OPS) begin : g_ops
      always @* begin
        if (!init) assume (rst_n);
        assume (!sym_stb);
      end
    end
    if (PIN) begin : g_pin
      always @* begin
        if (step > PUSH_FIRST) assume (bind_kind == job_kind);
        assume (!cq_pop);
        if (closed_valid) assume (closed_status == ST_OK);
        if (dclosed_valid) assume (dclosed_status == ST_OK);
      end
    end
  endgenerate

endmodule

bind mtr_sched_fv mtr_sched_script #(
    .TEN (TEN),
    .FLOW(FLOW),
    .PIN (PIN)
) u_mtr_sched_script (
    .clk            (clk),
    .rst_n          (rst_n),
    .sym_stb        (sym_stb),
    .push_valid     (push_valid),
    .push_type      (push_type),
    .push_kind      (push_kind),
    .cq_pop         (cq_pop),
    .bind_kind      (bind_kind),
    .closed_valid   (closed_valid),
    .closed_status  (closed_status),
    .dclosed_valid  (dclosed_valid),
    .dclosed_status (dclosed_status),
    .sch_csr_cq_head(sch_csr_cq_head)
);
