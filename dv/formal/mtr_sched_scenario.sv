// Narrower environment of the deep scheduler runs, a subset of the traces of mtr_sched_env.

module mtr_sched_scenario #(
    parameter TEN    = 4,
    parameter TEN_W  = 2,
    parameter POS_W  = 12,
    parameter ROOM_W = 13,
    parameter LPOS_W = 12,
    parameter DLQ_W  = 7
) (
    input wire                clk,
    input wire                rst_n,
    input wire [     TEN-1:0] csr_ten_en,
    input wire [     TEN-1:0] csr_ten_rst,
    input wire [  TEN*16-1:0] csr_host_rsv,
    input wire [   TEN*8-1:0] csr_host_fbud,
    input wire [        15:0] csr_host_sym_cycles,
    input wire [   TEN*9-1:0] csr_cfg_nprb,
    input wire [   TEN*2-1:0] csr_cfg_bundle,
    input wire [   TEN*4-1:0] csr_cfg_kinds,
    input wire [  TEN*16-1:0] csr_cfg_ul_deadline,
    input wire [  TEN*16-1:0] csr_cfg_dl_lead,
    input wire [   TEN*8-1:0] csr_cfg_admm_budget,
    input wire                csr_sch_push_valid,
    input wire [   TEN_W-1:0] csr_sch_push_tenant,
    input wire [        95:0] csr_sch_push_desc,
    input wire                sch_cm_claim_valid,
    input wire                cm_sch_claim_ok,
    input wire                sch_cm_bind_valid,
    input wire                cm_sch_bind_ok,
    input wire [         3:0] cm_sch_bind_mask,
    input wire [         1:0] cm_sch_bind_bundle,
    input wire [         8:0] cm_sch_bind_prb0,
    input wire [         8:0] cm_sch_bind_nprb,
    input wire                flt_sch_est_fault,
    input wire [ TEN*POS_W-1:0] io_sch_avail,
    input wire [TEN*ROOM_W-1:0] io_sch_egr_room,
    input wire [TEN*LPOS_W-1:0] io_sch_lavail,
    input wire [     DLQ_W-1:0] io_sch_dlq_room,
    input wire                dm_io_valid,
    input wire                ap_sch_pf_ready,
    input wire                ap_sch_pf_tready,
    input wire                ap_sch_pf_fault,
    input wire                sch_ap_pf_valid,
    input wire                ap_sch_pf_done,
    input wire [     TEN-1:0] io_sch_rx_done,
    input wire [     TEN-1:0] io_sch_lrx_done,
    input wire [     TEN-1:0] csr_sch_cq_pop
);

  localparam [1:0] JOB_EST = 2'd0;
  localparam [1:0] JOB_DL = 2'd2;
  localparam [1:0] KIND_ZF = 2'd3;

  wire [1:0] push_type = csr_sch_push_desc[1:0];
  wire [1:0] push_kind = csr_sch_push_desc[64+16+:2];

  reg pf_wait;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_wait <= 1'b0;
    end else begin
      pf_wait <= sch_ap_pf_valid;
    end
  end

  integer t;
  always @* begin
    // fixed configuration, wide partitions and budgets, a lead of a whole symbol
    assume (csr_ten_en == {TEN{1'b1}});
    assume (csr_ten_rst == {TEN{1'b0}});
    assume (csr_host_sym_cycles == 16'd16);
    for (t = 0; t < TEN; t = t + 1) begin
      assume (csr_host_rsv[t*16+:16] == 16'd1000);
      assume (csr_host_fbud[t*8+:8] == 8'd16);
      assume (csr_cfg_nprb[t*9+:9] == 9'd4);
      assume (csr_cfg_bundle[t*2+:2] == 2'd0);
      assume (csr_cfg_kinds[t*4+:4] == 4'hf);
      assume (csr_cfg_ul_deadline[t*16+:16] == 16'hffff);
      assume (csr_cfg_dl_lead[t*16+:16] == 16'd16);
      assume (csr_cfg_admm_budget[t*8+:8] == 8'd1);
    end

    // one-PRB jobs of tenant 0 for slot 1, symbol 0, on the first antenna group
    if (csr_sch_push_valid) begin
      assume (csr_sch_push_tenant == {TEN_W{1'b0}});
      assume (push_type != 2'd3);
      assume (csr_sch_push_desc[16+:8] == 8'd1);
      assume (csr_sch_push_desc[24+:4] == 4'd0);
      assume (csr_sch_push_desc[32+:9] == 9'd0);
      assume (csr_sch_push_desc[32+16+:9] == 9'd1);
      assume (csr_sch_push_desc[64+:4] == 4'd1);
      assume (csr_sch_push_desc[64+8+:5] == 5'd1);
      assume (csr_sch_push_desc[64+24+:4] == 4'd1);
      if (push_type != JOB_EST) assume ((push_type == JOB_DL) == (push_kind == KIND_ZF));
    end

    // banks granted and matching the jobs
    assume (cm_sch_claim_ok == sch_cm_claim_valid);
    assume (cm_sch_bind_ok == sch_cm_bind_valid);
    assume (cm_sch_bind_mask == 4'd1);
    assume (cm_sch_bind_bundle == 2'd0);
    assume (cm_sch_bind_prb0 == 9'd0);
    assume (cm_sch_bind_nprb == 9'd1);
    assume (!flt_sch_est_fault);

    // rings full, egress and DL FIFO empty, array ready
    for (t = 0; t < TEN; t = t + 1) begin
      assume (io_sch_avail[t*POS_W+:POS_W] == 12'd96);
      assume (io_sch_lavail[t*LPOS_W+:LPOS_W] == 12'd96);
      assume (io_sch_egr_room[t*ROOM_W+:ROOM_W] == 13'd256);
    end
    assume (io_sch_dlq_room == 7'd64);
    assume (!dm_io_valid);
    assume (ap_sch_pf_ready && ap_sch_pf_tready && !ap_sch_pf_fault);

    // every prefetch done in the cycle after its accept, receives never reported
    assume (ap_sch_pf_done == pf_wait);
    assume (io_sch_rx_done == {TEN{1'b0}});
    assume (io_sch_lrx_done == {TEN{1'b0}});
    assume (csr_sch_cq_pop[TEN-1:1] == {(TEN - 1) {1'b0}});
  end

endmodule

bind mtr_sched mtr_sched_scenario #(
    .TEN   (TEN),
    .TEN_W (TEN_W),
    .POS_W (POS_W),
    .ROOM_W(ROOM_W),
    .LPOS_W(LPOS_W),
    .DLQ_W (DLQ_AW + 1)
) u_mtr_sched_scenario (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_ten_en         (csr_ten_en),
    .csr_ten_rst        (csr_ten_rst),
    .csr_host_rsv       (csr_host_rsv),
    .csr_host_fbud      (csr_host_fbud),
    .csr_host_sym_cycles(csr_host_sym_cycles),
    .csr_cfg_nprb       (csr_cfg_nprb),
    .csr_cfg_bundle     (csr_cfg_bundle),
    .csr_cfg_kinds      (csr_cfg_kinds),
    .csr_cfg_ul_deadline(csr_cfg_ul_deadline),
    .csr_cfg_dl_lead    (csr_cfg_dl_lead),
    .csr_cfg_admm_budget(csr_cfg_admm_budget),
    .csr_sch_push_valid (csr_sch_push_valid),
    .csr_sch_push_tenant(csr_sch_push_tenant),
    .csr_sch_push_desc  (csr_sch_push_desc),
    .sch_cm_claim_valid (sch_cm_claim_valid),
    .cm_sch_claim_ok    (cm_sch_claim_ok),
    .sch_cm_bind_valid  (sch_cm_bind_valid),
    .cm_sch_bind_ok     (cm_sch_bind_ok),
    .cm_sch_bind_mask   (cm_sch_bind_mask),
    .cm_sch_bind_bundle (cm_sch_bind_bundle),
    .cm_sch_bind_prb0   (cm_sch_bind_prb0),
    .cm_sch_bind_nprb   (cm_sch_bind_nprb),
    .flt_sch_est_fault  (flt_sch_est_fault),
    .io_sch_avail       (io_sch_avail),
    .io_sch_egr_room    (io_sch_egr_room),
    .io_sch_lavail      (io_sch_lavail),
    .io_sch_dlq_room    (io_sch_dlq_room),
    .dm_io_valid        (dm_io_valid),
    .ap_sch_pf_ready    (ap_sch_pf_ready),
    .ap_sch_pf_tready   (ap_sch_pf_tready),
    .ap_sch_pf_fault    (ap_sch_pf_fault),
    .sch_ap_pf_valid    (sch_ap_pf_valid),
    .ap_sch_pf_done     (ap_sch_pf_done),
    .io_sch_rx_done     (io_sch_rx_done),
    .io_sch_lrx_done    (io_sch_lrx_done),
    .csr_sch_cq_pop     (csr_sch_cq_pop)
);
