// Reachability of completions, array ops, tile ops and DL jobs in the scheduler proofs.

module mtr_sched_cover #(
    parameter TEN = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire [   TEN-1:0] sch_csr_cnt_admit,
    input wire [   TEN-1:0] sch_csr_cnt_abort,
    input wire [TEN*32-1:0] sch_csr_cq_head,
    input wire              sch_io_rd_valid,
    input wire              sch_io_lrd_valid,
    input wire              sch_adm_start_valid,
    input wire              adm_sch_tile_next,
    input wire              sch_ap_op_valid,
    input wire [      18:0] sch_ap_op_meta,
    input wire [   TEN-1:0] sch_io_open,
    input wire [   TEN-1:0] sch_io_dopen
);

  localparam [1:0] JOB_EST = 2'd0;
  localparam [1:0] JOB_UL = 2'd1;
  localparam [1:0] JOB_DL = 2'd2;
  localparam [3:0] ST_OK = 4'd0;
  localparam LASTJ_BIT = 15;

  // HEAD ENTRY OF TENANT 0
  wire head_valid = sch_csr_cq_head[31];
  wire [1:0] head_type = sch_csr_cq_head[13:12];
  wire head_ok = head_valid && (sch_csr_cq_head[11:8] == ST_OK);

  // ADMM BATCH STARTED AND LAST OPS ISSUED
  reg admm_started;
  reg ul_last_op;
  reg dl_last_op;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admm_started <= 1'b0;
      ul_last_op   <= 1'b0;
      dl_last_op   <= 1'b0;
    end else begin
      if (sch_adm_start_valid) admm_started <= 1'b1;
      if (sch_io_rd_valid && sch_ap_op_meta[LASTJ_BIT]) ul_last_op <= 1'b1;
      if (sch_io_lrd_valid && sch_ap_op_meta[LASTJ_BIT]) dl_last_op <= 1'b1;
    end
  end

  c_admit :
  cover property (@(posedge clk) disable iff (!rst_n) sch_csr_cnt_admit[0]);
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) sch_csr_cnt_abort[0]);
  c_est_ok :
  cover property (@(posedge clk) disable iff (!rst_n) head_ok && (head_type == JOB_EST));
  c_ul_open :
  cover property (@(posedge clk) disable iff (!rst_n) sch_io_open[0]);
  c_dl_open :
  cover property (@(posedge clk) disable iff (!rst_n) sch_io_dopen[0]);
  c_ul_op :
  cover property (@(posedge clk) disable iff (!rst_n) sch_io_rd_valid);
  c_ul_ok :
  cover property (@(posedge clk) disable iff (!rst_n) ul_last_op && head_ok && (head_type == JOB_UL));
  c_admm_tile :
  cover property (@(posedge clk) disable iff (!rst_n)
      admm_started && adm_sch_tile_next && sch_ap_op_valid);
  c_dl_op :
  cover property (@(posedge clk) disable iff (!rst_n) sch_io_lrd_valid);
  c_dl_ok :
  cover property (@(posedge clk) disable iff (!rst_n) dl_last_op && head_ok && (head_type == JOB_DL));

endmodule

bind mtr_sched mtr_sched_cover #(
    .TEN(TEN)
) u_mtr_sched_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_csr_cnt_admit  (sch_csr_cnt_admit),
    .sch_csr_cnt_abort  (sch_csr_cnt_abort),
    .sch_csr_cq_head    (sch_csr_cq_head),
    .sch_io_rd_valid    (sch_io_rd_valid),
    .sch_io_lrd_valid   (sch_io_lrd_valid),
    .sch_adm_start_valid(sch_adm_start_valid),
    .adm_sch_tile_next  (adm_sch_tile_next),
    .sch_ap_op_valid    (sch_ap_op_valid),
    .sch_ap_op_meta     (sch_ap_op_meta),
    .sch_io_open        (sch_io_open),
    .sch_io_dopen       (sch_io_dopen)
);
