// Formal harness of the coefficient memory with free requests and partitions.

module mtr_cmem_fv #(
    parameter ANT = 8,
    parameter LAY = 4,
    parameter TEN = 2
) (
    clk,
    rst_n,
    ap_cm_rd_valid,
    ap_cm_rd_tenant,
    ap_cm_rd_addr,
    flt_cm_wr_valid,
    flt_cm_wr_tenant,
    flt_cm_wr_addr,
    flt_cm_wr_data,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_ten_rst
);

  `include "mtr_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire ap_cm_rd_valid;
  input wire [TEN_W-1:0] ap_cm_rd_tenant;
  input wire [CMEM_AW-1:0] ap_cm_rd_addr;
  input wire flt_cm_wr_valid;
  input wire [TEN_W-1:0] flt_cm_wr_tenant;
  input wire [CMEM_AW-1:0] flt_cm_wr_addr;
  input wire [CMEM_W-1:0] flt_cm_wr_data;
  input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_base;
  input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_limit;
  input wire [TEN-1:0] csr_ten_rst;

  // RESET IN THE FIRST CYCLE
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  // The bank table inside is left idle here and proved with its answers in mtr_cmem_banks_fv.
  mtr_cmem #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_cmem (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ap_cm_rd_valid      (ap_cm_rd_valid),
      .ap_cm_rd_tenant     (ap_cm_rd_tenant),
      .ap_cm_rd_addr       (ap_cm_rd_addr),
      .cm_ap_rd_valid      (),
      .cm_ap_rd_data       (),
      .cm_ap_rd_fault      (),
      .flt_cm_wr_valid     (flt_cm_wr_valid),
      .flt_cm_wr_tenant    (flt_cm_wr_tenant),
      .flt_cm_wr_addr      (flt_cm_wr_addr),
      .flt_cm_wr_data      (flt_cm_wr_data),
      .cm_flt_fault        (),
      .cm_flt_fault_tenant (),
      .sch_cm_claim_valid  (1'b0),
      .sch_cm_claim_tenant ({TEN_W{1'b0}}),
      .sch_cm_claim_slot   ({SLOT_W{1'b0}}),
      .sch_cm_claim_kind   (2'd0),
      .sch_cm_claim_layers ({LAY_W{1'b0}}),
      .sch_cm_claim_mask   ({LANES{1'b0}}),
      .sch_cm_claim_bundle (2'd0),
      .sch_cm_claim_prb0   ({PRB_W{1'b0}}),
      .sch_cm_claim_nprb   ({PRB_W{1'b0}}),
      .sch_cm_ready_valid  (1'b0),
      .sch_cm_ready_tenant ({TEN_W{1'b0}}),
      .sch_cm_ready_bank   (1'b0),
      .sch_cm_cancel_valid (1'b0),
      .sch_cm_cancel_tenant({TEN_W{1'b0}}),
      .sch_cm_cancel_bank  (1'b0),
      .sch_cm_bind_valid   (1'b0),
      .sch_cm_bind_tenant  ({TEN_W{1'b0}}),
      .sch_cm_bind_slot    ({SLOT_W{1'b0}}),
      .sch_cm_rel_valid    (1'b0),
      .sch_cm_rel_tenant   ({TEN_W{1'b0}}),
      .sch_cm_rel_bank     (1'b0),
      .cm_sch_bank_ready   (),
      .cm_sch_bank_idle    (),
      .cm_sch_bank_tag     (),
      .cm_sch_bank_last    (),
      .cm_sch_bank_base    (),
      .cm_sch_bank_kind    (),
      .cm_sch_bank_layers  (),
      .cm_sch_bank_mask    (),
      .cm_sch_bank_bundle  (),
      .cm_sch_bank_prb0    (),
      .cm_sch_bank_nprb    (),
      .csr_host_cmem_base  (csr_host_cmem_base),
      .csr_host_cmem_limit (csr_host_cmem_limit),
      .csr_ten_rst         (csr_ten_rst),
      .cm_csr_ev_valid     (),
      .cm_csr_ev_tenant    (),
      .cm_csr_ev_src       (),
      .cm_csr_ev_code      (),
      .cm_csr_ev_tag       (),
      .cm_csr_ev_info      (),
      .cm_csr_cnt_rdfault  (),
      .cm_csr_cnt_wrfault  ()
  );

  // REACHABILITY
  c_read_fault :
  cover property (@(posedge clk) disable iff (!rst_n) u_cmem.cm_ap_rd_fault);

endmodule
