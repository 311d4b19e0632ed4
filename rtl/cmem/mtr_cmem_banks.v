// Bank table of every tenant with claim, ready, cancel, bind and release.

module mtr_cmem_banks #(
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
    cm_sch_bank_ready,
    cm_sch_bank_idle,
    cm_sch_bank_tag,
    cm_sch_bank_last,
    cm_sch_bank_base,
    cm_sch_bank_kind,
    cm_sch_bank_layers,
    cm_sch_bank_mask,
    cm_sch_bank_bundle,
    cm_sch_bank_prb0,
    cm_sch_bank_nprb
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BOUND_W = CMEM_AW + 1;
  localparam BANKS = 2 * TEN;
  localparam REF_W = 5;
  localparam MASK_W = LANES;

  localparam [1:0] BANK_EMPTY = 2'd0;
  localparam [1:0] BANK_BUILDING = 2'd1;
  localparam [1:0] BANK_READY = 2'd2;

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
  input wire sch_cm_rel_valid;
  input wire [TEN_W-1:0] sch_cm_rel_tenant;
  input wire sch_cm_rel_bank;

  // HOST CONFIGURATION
  input wire [TEN*BOUND_W-1:0] csr_host_cmem_base;
  input wire [TEN*BOUND_W-1:0] csr_host_cmem_limit;
  input wire [TEN-1:0] csr_ten_rst;

  // BANK TABLE TO THE SCHEDULER, entry 2 t + bank
  output wire [BANKS-1:0] cm_sch_bank_ready;
  output wire [BANKS-1:0] cm_sch_bank_idle;  // no reference and not building
  output wire [BANKS*SLOT_W-1:0] cm_sch_bank_tag;
  output wire [TEN-1:0] cm_sch_bank_last;  // bank that became ready most recently
  output wire [BANKS*CMEM_AW-1:0] cm_sch_bank_base;
  output wire [BANKS*2-1:0] cm_sch_bank_kind;
  output wire [BANKS*LAY_W-1:0] cm_sch_bank_layers;
  output wire [BANKS*MASK_W-1:0] cm_sch_bank_mask;
  output wire [BANKS*2-1:0] cm_sch_bank_bundle;
  output wire [BANKS*PRB_W-1:0] cm_sch_bank_prb0;
  output wire [BANKS*PRB_W-1:0] cm_sch_bank_nprb;

  integer i;

  // BANK TABLE, entry 2 t + bank
  reg [1:0] bank_state[0:BANKS-1];
  reg [SLOT_W-1:0] bank_tag[0:BANKS-1];
  reg [1:0] bank_kind[0:BANKS-1];
  reg [LAY_W-1:0] bank_layers[0:BANKS-1];
  reg [MASK_W-1:0] bank_mask[0:BANKS-1];
  reg [1:0] bank_bundle[0:BANKS-1];
  reg [PRB_W-1:0] bank_prb0[0:BANKS-1];
  reg [PRB_W-1:0] bank_nprb[0:BANKS-1];
  reg [REF_W-1:0] bank_refs[0:BANKS-1];
  reg [TEN-1:0] last_ready;  // bank that became ready most recently

  // A limit below the base counts as an empty partition. The low bit of the span and
  // the carry out of the start are dropped by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function [CMEM_AW-1:0] bank_start;
    input [BOUND_W-1:0] base;
    input [BOUND_W-1:0] limit;
    input bank;
    reg [BOUND_W-1:0] span;
    reg [BOUND_W-1:0] start;
    begin
      span = (limit > base) ? limit - base : {BOUND_W{1'b0}};
      start = base + (bank ? {1'b0, span[BOUND_W-1:1]} : {BOUND_W{1'b0}});
      bank_start = start[CMEM_AW-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BANK START
  // The start of every bank is kept in a register one cycle behind the host partition, which
  // changes only while its tenant is disabled. A claim or bind of a disabled tenant's running job
  // in the cycle after a change still gets the old start.
  reg [CMEM_AW-1:0] bank_base[0:BANKS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        bank_base[i] <= {CMEM_AW{1'b0}};
      end
    end else begin
      for (i = 0; i < BANKS; i = i + 1) begin
        bank_base[i] <= bank_start(
            csr_host_cmem_base[(i/2)*BOUND_W+:BOUND_W],
            csr_host_cmem_limit[(i/2)*BOUND_W+:BOUND_W],
            i[0]
        );
      end
    end
  end

  // TABLE EXPORT
  // The scheduler forms the claim and bind answers from these registers with the same rule as
  // below, so that no request port of this unit reaches an output.
  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_export
      assign cm_sch_bank_ready[gb] = bank_state[gb] == BANK_READY;
      assign cm_sch_bank_idle[gb] = (bank_refs[gb] == {REF_W{1'b0}}) &&
          (bank_state[gb] != BANK_BUILDING);
      assign cm_sch_bank_tag[gb*SLOT_W+:SLOT_W] = bank_tag[gb];
      assign cm_sch_bank_base[gb*CMEM_AW+:CMEM_AW] = bank_base[gb];
      assign cm_sch_bank_kind[gb*2+:2] = bank_kind[gb];
      assign cm_sch_bank_layers[gb*LAY_W+:LAY_W] = bank_layers[gb];
      assign cm_sch_bank_mask[gb*MASK_W+:MASK_W] = bank_mask[gb];
      assign cm_sch_bank_bundle[gb*2+:2] = bank_bundle[gb];
      assign cm_sch_bank_prb0[gb*PRB_W+:PRB_W] = bank_prb0[gb];
      assign cm_sch_bank_nprb[gb*PRB_W+:PRB_W] = bank_nprb[gb];
    end
  endgenerate

  assign cm_sch_bank_last = last_ready;

  // GRANTS
  wire claim_grant;
  wire claim_pick;
  wire bind_grant;
  wire bind_pick;
  wire [TEN_W:0] bind_entry = {sch_cm_bind_tenant, bind_pick};

  /* verilator lint_off PINCONNECTEMPTY */
  mtr_bank_pick #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_pick (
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
      .claim_ok    (claim_grant),
      .claim_bank  (claim_pick),
      .claim_base  (),
      .bind_ok     (bind_grant),
      .bind_bank   (bind_pick),
      .bind_base   (),
      .bind_kind   (),
      .bind_layers (),
      .bind_mask   (),
      .bind_bundle (),
      .bind_prb0   (),
      .bind_nprb   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        bank_state[i] <= BANK_EMPTY;
        bank_tag[i] <= {SLOT_W{1'b0}};
        bank_kind[i] <= 2'd0;
        bank_layers[i] <= {LAY_W{1'b0}};
        bank_mask[i] <= {MASK_W{1'b0}};
        bank_bundle[i] <= 2'd0;
        bank_prb0[i] <= {PRB_W{1'b0}};
        bank_nprb[i] <= {PRB_W{1'b0}};
        bank_refs[i] <= {REF_W{1'b0}};
      end
      last_ready <= {TEN{1'b0}};
    end else begin
      for (i = 0; i < BANKS; i = i + 1) begin
        if (csr_ten_rst[i/2]) begin
          bank_state[i] <= BANK_EMPTY;
          bank_refs[i]  <= {REF_W{1'b0}};
        end else begin
          if (claim_grant && ({sch_cm_claim_tenant, claim_pick} == i[TEN_W:0])) begin
            bank_state[i] <= BANK_BUILDING;
            bank_tag[i] <= sch_cm_claim_slot;
            bank_kind[i] <= sch_cm_claim_kind;
            bank_layers[i] <= sch_cm_claim_layers;
            bank_mask[i] <= sch_cm_claim_mask;
            bank_bundle[i] <= sch_cm_claim_bundle;
            bank_prb0[i] <= sch_cm_claim_prb0;
            bank_nprb[i] <= sch_cm_claim_nprb;
          end else if (sch_cm_cancel_valid &&
                       ({sch_cm_cancel_tenant, sch_cm_cancel_bank} == i[TEN_W:0]) &&
                       (bank_state[i] == BANK_BUILDING)) begin
            bank_state[i] <= BANK_EMPTY;
          end else if (sch_cm_ready_valid &&
                       ({sch_cm_ready_tenant, sch_cm_ready_bank} == i[TEN_W:0]) &&
                       (bank_state[i] == BANK_BUILDING)) begin
            bank_state[i]   <= BANK_READY;
            last_ready[i/2] <= i[0];
          end

          if (bind_grant && (bind_entry == i[TEN_W:0])) begin
            if (!(sch_cm_rel_valid && ({sch_cm_rel_tenant, sch_cm_rel_bank} == i[TEN_W:0]))) begin
              bank_refs[i] <= bank_refs[i] + 1'b1;
            end
          end else if (sch_cm_rel_valid && ({sch_cm_rel_tenant, sch_cm_rel_bank} == i[TEN_W:0]) &&
                       (bank_refs[i] != {REF_W{1'b0}})) begin
            bank_refs[i] <= bank_refs[i] - 1'b1;
          end
        end
      end
    end
  end

endmodule
