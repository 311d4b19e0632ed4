// Reachability of the coefficient memory and the bank table side by side, as in the top level.

module mtr_cmem_cover_fv #(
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
    sch_cm_claim_valid,
    sch_cm_claim_tenant,
    sch_cm_claim_slot,
    sch_cm_claim_kind,
    sch_cm_claim_layers,
    sch_cm_claim_mask,
    sch_cm_claim_bundle,
    sch_cm_claim_prb0,
    sch_cm_claim_nprb,
    sch_cm_ready_valid,
    sch_cm_ready_tenant,
    sch_cm_ready_bank,
    sch_cm_cancel_valid,
    sch_cm_cancel_tenant,
    sch_cm_cancel_bank,
    sch_cm_bind_valid,
    sch_cm_bind_tenant,
    sch_cm_bind_slot,
    sch_cm_rel_valid,
    sch_cm_rel_tenant,
    sch_cm_rel_bank,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_ten_rst,
    ten_enabled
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
  input wire sch_cm_claim_valid;
  input wire [TEN_W-1:0] sch_cm_claim_tenant;
  input wire [SLOT_W-1:0] sch_cm_claim_slot;
  input wire [1:0] sch_cm_claim_kind;
  input wire [LAY_W-1:0] sch_cm_claim_layers;
  input wire [3:0] sch_cm_claim_mask;
  input wire [1:0] sch_cm_claim_bundle;
  input wire [PRB_W-1:0] sch_cm_claim_prb0;
  input wire [PRB_W-1:0] sch_cm_claim_nprb;
  input wire sch_cm_ready_valid;
  input wire [TEN_W-1:0] sch_cm_ready_tenant;
  input wire sch_cm_ready_bank;
  input wire sch_cm_cancel_valid;
  input wire [TEN_W-1:0] sch_cm_cancel_tenant;
  input wire sch_cm_cancel_bank;
  input wire sch_cm_bind_valid;
  input wire [TEN_W-1:0] sch_cm_bind_tenant;
  input wire [SLOT_W-1:0] sch_cm_bind_slot;
  input wire sch_cm_rel_valid;
  input wire [TEN_W-1:0] sch_cm_rel_tenant;
  input wire sch_cm_rel_bank;
  input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_base;
  input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_limit;
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] ten_enabled;

  mtr_cmem_fv #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_cmem_fv (
      .clk                (clk),
      .rst_n              (rst_n),
      .ap_cm_rd_valid     (ap_cm_rd_valid),
      .ap_cm_rd_tenant    (ap_cm_rd_tenant),
      .ap_cm_rd_addr      (ap_cm_rd_addr),
      .flt_cm_wr_valid    (flt_cm_wr_valid),
      .flt_cm_wr_tenant   (flt_cm_wr_tenant),
      .flt_cm_wr_addr     (flt_cm_wr_addr),
      .flt_cm_wr_data     (flt_cm_wr_data),
      .csr_host_cmem_base (csr_host_cmem_base),
      .csr_host_cmem_limit(csr_host_cmem_limit),
      .csr_ten_rst        (csr_ten_rst)
  );

  mtr_cmem_banks_fv #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_banks_fv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sch_cm_claim_valid  (sch_cm_claim_valid),
      .sch_cm_claim_tenant (sch_cm_claim_tenant),
      .sch_cm_claim_slot   (sch_cm_claim_slot),
      .sch_cm_claim_kind   (sch_cm_claim_kind),
      .sch_cm_claim_layers (sch_cm_claim_layers),
      .sch_cm_claim_mask   (sch_cm_claim_mask),
      .sch_cm_claim_bundle (sch_cm_claim_bundle),
      .sch_cm_claim_prb0   (sch_cm_claim_prb0),
      .sch_cm_claim_nprb   (sch_cm_claim_nprb),
      .sch_cm_ready_valid  (sch_cm_ready_valid),
      .sch_cm_ready_tenant (sch_cm_ready_tenant),
      .sch_cm_ready_bank   (sch_cm_ready_bank),
      .sch_cm_cancel_valid (sch_cm_cancel_valid),
      .sch_cm_cancel_tenant(sch_cm_cancel_tenant),
      .sch_cm_cancel_bank  (sch_cm_cancel_bank),
      .sch_cm_bind_valid   (sch_cm_bind_valid),
      .sch_cm_bind_tenant  (sch_cm_bind_tenant),
      .sch_cm_bind_slot    (sch_cm_bind_slot),
      .sch_cm_rel_valid    (sch_cm_rel_valid),
      .sch_cm_rel_tenant   (sch_cm_rel_tenant),
      .sch_cm_rel_bank     (sch_cm_rel_bank),
      .csr_host_cmem_base  (csr_host_cmem_base),
      .csr_host_cmem_limit (csr_host_cmem_limit),
      .csr_ten_rst         (csr_ten_rst),
      .ten_enabled         (ten_enabled)
  );

endmodule
