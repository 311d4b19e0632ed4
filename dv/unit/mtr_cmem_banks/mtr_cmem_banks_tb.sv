// Bank table of mtr_cmem with the answers that mtr_sched forms from it.

module mtr_cmem_banks_tb #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sch_cm_claim_valid,
    sch_cm_claim_tenant,
    sch_cm_claim_slot,
    sch_cm_claim_kind,
    sch_cm_claim_layers,
    sch_cm_claim_mask,
    sch_cm_claim_bundle,
    sch_cm_claim_prb0,
    sch_cm_claim_nprb,
    cm_sch_claim_ok,
    cm_sch_claim_bank,
    cm_sch_claim_base,
    sch_cm_ready_valid,
    sch_cm_ready_tenant,
    sch_cm_ready_bank,
    sch_cm_cancel_valid,
    sch_cm_cancel_tenant,
    sch_cm_cancel_bank,
    sch_cm_bind_valid,
    sch_cm_bind_tenant,
    sch_cm_bind_slot,
    cm_sch_bind_ok,
    cm_sch_bind_bank,
    cm_sch_bind_base,
    cm_sch_bind_kind,
    cm_sch_bind_layers,
    cm_sch_bind_mask,
    cm_sch_bind_bundle,
    cm_sch_bind_prb0,
    cm_sch_bind_nprb,
    sch_cm_rel_valid,
    sch_cm_rel_tenant,
    sch_cm_rel_bank,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_ten_rst
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BOUND_W = CMEM_AW + 1;
  localparam BANKS = 2 * TEN;
  localparam MASK_W = LANES;

  input wire clk;
  input wire rst_n;

  // CLAIM
  input wire sch_cm_claim_valid;
  input wire [TEN_W-1:0] sch_cm_claim_tenant;
  input wire [SLOT_W-1:0] sch_cm_claim_slot;
  input wire [1:0] sch_cm_claim_kind;
  input wire [LAY_W-1:0] sch_cm_claim_layers;
  input wire [MASK_W-1:0] sch_cm_claim_mask;
  input wire [1:0] sch_cm_claim_bundle;
  input wire [PRB_W-1:0] sch_cm_claim_prb0;
  input wire [PRB_W-1:0] sch_cm_claim_nprb;
  output wire cm_sch_claim_ok;
  output wire cm_sch_claim_bank;
  output wire [CMEM_AW-1:0] cm_sch_claim_base;

  // READY AND CANCEL
  input wire sch_cm_ready_valid;
  input wire [TEN_W-1:0] sch_cm_ready_tenant;
  input wire sch_cm_ready_bank;
  input wire sch_cm_cancel_valid;
  input wire [TEN_W-1:0] sch_cm_cancel_tenant;
  input wire sch_cm_cancel_bank;

  // BIND AND RELEASE
  input wire sch_cm_bind_valid;
  input wire [TEN_W-1:0] sch_cm_bind_tenant;
  input wire [SLOT_W-1:0] sch_cm_bind_slot;
  output wire cm_sch_bind_ok;
  output wire cm_sch_bind_bank;
  output wire [CMEM_AW-1:0] cm_sch_bind_base;
  output wire [1:0] cm_sch_bind_kind;
  output wire [LAY_W-1:0] cm_sch_bind_layers;
  output wire [MASK_W-1:0] cm_sch_bind_mask;
  output wire [1:0] cm_sch_bind_bundle;
  output wire [PRB_W-1:0] cm_sch_bind_prb0;
  output wire [PRB_W-1:0] cm_sch_bind_nprb;
  input wire sch_cm_rel_valid;
  input wire [TEN_W-1:0] sch_cm_rel_tenant;
  input wire sch_cm_rel_bank;

  // HOST CONFIGURATION
  input wire [TEN*BOUND_W-1:0] csr_host_cmem_base;
  input wire [TEN*BOUND_W-1:0] csr_host_cmem_limit;
  input wire [TEN-1:0] csr_ten_rst;

  // EXPORTED TABLE, entry 2 t + bank
  wire [BANKS-1:0] cm_sch_bank_ready;
  wire [BANKS-1:0] cm_sch_bank_idle;
  wire [BANKS*SLOT_W-1:0] cm_sch_bank_tag;
  wire [TEN-1:0] cm_sch_bank_last;
  wire [BANKS*CMEM_AW-1:0] cm_sch_bank_base;
  wire [BANKS*2-1:0] cm_sch_bank_kind;
  wire [BANKS*LAY_W-1:0] cm_sch_bank_layers;
  wire [BANKS*MASK_W-1:0] cm_sch_bank_mask;
  wire [BANKS*2-1:0] cm_sch_bank_bundle;
  wire [BANKS*PRB_W-1:0] cm_sch_bank_prb0;
  wire [BANKS*PRB_W-1:0] cm_sch_bank_nprb;

  // TABLE, AS IN MTR_CMEM
  mtr_cmem_banks #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_banks (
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
      .cm_sch_bank_ready   (cm_sch_bank_ready),
      .cm_sch_bank_idle    (cm_sch_bank_idle),
      .cm_sch_bank_tag     (cm_sch_bank_tag),
      .cm_sch_bank_last    (cm_sch_bank_last),
      .cm_sch_bank_base    (cm_sch_bank_base),
      .cm_sch_bank_kind    (cm_sch_bank_kind),
      .cm_sch_bank_layers  (cm_sch_bank_layers),
      .cm_sch_bank_mask    (cm_sch_bank_mask),
      .cm_sch_bank_bundle  (cm_sch_bank_bundle),
      .cm_sch_bank_prb0    (cm_sch_bank_prb0),
      .cm_sch_bank_nprb    (cm_sch_bank_nprb)
  );

  // ANSWERS, AS IN MTR_SCHED
  mtr_bank_pick #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_bank_pick (
      .bank_ready  (cm_sch_bank_ready),
      .bank_idle   (cm_sch_bank_idle),
      .bank_tag    (cm_sch_bank_tag),
      .bank_last   (cm_sch_bank_last),
      .bank_base   (cm_sch_bank_base),
      .bank_kind   (cm_sch_bank_kind),
      .bank_layers (cm_sch_bank_layers),
      .bank_mask   (cm_sch_bank_mask),
      .bank_bundle (cm_sch_bank_bundle),
      .bank_prb0   (cm_sch_bank_prb0),
      .bank_nprb   (cm_sch_bank_nprb),
      .ten_rst     (csr_ten_rst),
      .claim_valid (sch_cm_claim_valid),
      .claim_tenant(sch_cm_claim_tenant),
      .bind_valid  (sch_cm_bind_valid),
      .bind_tenant (sch_cm_bind_tenant),
      .bind_slot   (sch_cm_bind_slot),
      .claim_ok    (cm_sch_claim_ok),
      .claim_bank  (cm_sch_claim_bank),
      .claim_base  (cm_sch_claim_base),
      .bind_ok     (cm_sch_bind_ok),
      .bind_bank   (cm_sch_bind_bank),
      .bind_base   (cm_sch_bind_base),
      .bind_kind   (cm_sch_bind_kind),
      .bind_layers (cm_sch_bind_layers),
      .bind_mask   (cm_sch_bind_mask),
      .bind_bundle (cm_sch_bind_bundle),
      .bind_prb0   (cm_sch_bind_prb0),
      .bind_nprb   (cm_sch_bind_nprb)
  );

endmodule

bind mtr_cmem_banks_tb mtr_cmem_bank_chk #(
    .TEN    (TEN),
    .TEN_W  (TEN_W),
    .CMEM_AW(CMEM_AW)
) u_mtr_cmem_bank_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sch_cm_claim_valid  (sch_cm_claim_valid),
    .sch_cm_claim_tenant (sch_cm_claim_tenant),
    .sch_cm_claim_slot   (sch_cm_claim_slot),
    .cm_sch_claim_ok     (cm_sch_claim_ok),
    .cm_sch_claim_bank   (cm_sch_claim_bank),
    .cm_sch_claim_base   (cm_sch_claim_base),
    .sch_cm_ready_valid  (sch_cm_ready_valid),
    .sch_cm_ready_tenant (sch_cm_ready_tenant),
    .sch_cm_ready_bank   (sch_cm_ready_bank),
    .sch_cm_cancel_valid (sch_cm_cancel_valid),
    .sch_cm_cancel_tenant(sch_cm_cancel_tenant),
    .sch_cm_cancel_bank  (sch_cm_cancel_bank),
    .sch_cm_bind_valid   (sch_cm_bind_valid),
    .sch_cm_bind_tenant  (sch_cm_bind_tenant),
    .sch_cm_bind_slot    (sch_cm_bind_slot),
    .cm_sch_bind_ok      (cm_sch_bind_ok),
    .cm_sch_bind_bank    (cm_sch_bind_bank),
    .cm_sch_bind_base    (cm_sch_bind_base),
    .sch_cm_rel_valid    (sch_cm_rel_valid),
    .sch_cm_rel_tenant   (sch_cm_rel_tenant),
    .sch_cm_rel_bank     (sch_cm_rel_bank),
    .csr_ten_rst         (csr_ten_rst),
    .csr_host_cmem_base  (csr_host_cmem_base),
    .csr_host_cmem_limit (csr_host_cmem_limit)
);
