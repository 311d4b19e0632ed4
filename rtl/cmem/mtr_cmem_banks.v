// Bank state of every tenant with claim, ready, cancel, bind and release.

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

  // Bank 1 is the newer of two ready banks. Equal tags, or tags half the
  // serial space apart, fall back to the order in which they became ready.
  function newer_one;
    input [SLOT_W-1:0] tag0;
    input [SLOT_W-1:0] tag1;
    input last;
    reg [SLOT_W-1:0] diff;
    begin
      diff = tag0 - tag1;
      if (diff[SLOT_W-2:0] == {(SLOT_W - 1) {1'b0}}) begin
        newer_one = last;
      end else begin
        newer_one = diff[SLOT_W-1];
      end
    end
  endfunction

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

  // PER-TENANT ANSWERS
  // Every tenant's bind and claim answers are formed in parallel from its own banks, and the
  // request tenant only selects among them at the end. The answer leaves in the cycle of the
  // request, so this keeps the request ports a few gates away from the answer ports.
  wire [TEN-1:0] ten_bind_ok;
  wire [TEN-1:0] ten_bind_pick;
  wire [TEN-1:0] ten_claim_ok;
  wire [TEN-1:0] ten_claim_pick;

  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_answer
      localparam [TEN_W-1:0] TENANT = gt;

      // bank state alone
      wire ready0 = bank_state[2*gt] == BANK_READY;
      wire ready1 = bank_state[2*gt+1] == BANK_READY;
      wire idle0 = (bank_refs[2*gt] == {REF_W{1'b0}}) && (bank_state[2*gt] != BANK_BUILDING);
      wire idle1 = (bank_refs[2*gt+1] == {REF_W{1'b0}}) && (bank_state[2*gt+1] != BANK_BUILDING);
      wire newer1 = newer_one(bank_tag[2*gt], bank_tag[2*gt+1], last_ready[gt]);
      wire both_pick = (ready0 && ready1) ? !newer1 : ready0;

      // bind candidates for the requested slot
      wire [SLOT_W-1:0] age0 = sch_cm_bind_slot - bank_tag[2*gt];
      wire [SLOT_W-1:0] age1 = sch_cm_bind_slot - bank_tag[2*gt+1];
      wire cand0 = ready0 && !age0[SLOT_W-1];
      wire cand1 = ready1 && !age1[SLOT_W-1];

      assign ten_bind_ok[gt]   = cand0 || cand1;
      assign ten_bind_pick[gt] = (cand0 && cand1) ? newer1 : cand1;

      // A bank bound in this cycle already carries a reference, so it is not free.
      wire bound = sch_cm_bind_valid && (sch_cm_bind_tenant == TENANT) && ten_bind_ok[gt];
      wire free0 = idle0 && !(bound && !ten_bind_pick[gt]);
      wire free1 = idle1 && !(bound && ten_bind_pick[gt]);

      assign ten_claim_ok[gt]   = free0 || free1;
      assign ten_claim_pick[gt] = (free0 && free1) ? both_pick : free1;
    end
  endgenerate

  // BIND
  wire bind_pick = ten_bind_pick[sch_cm_bind_tenant];
  wire bind_grant = sch_cm_bind_valid && ten_bind_ok[sch_cm_bind_tenant] &&
      !csr_ten_rst[sch_cm_bind_tenant];
  wire [TEN_W:0] bind_entry = {sch_cm_bind_tenant, bind_pick};

  assign cm_sch_bind_ok = bind_grant;
  assign cm_sch_bind_bank = bind_grant && bind_pick;
  assign cm_sch_bind_base = bind_grant ? bank_base[bind_entry] : {CMEM_AW{1'b0}};
  assign cm_sch_bind_kind = bind_grant ? bank_kind[bind_entry] : 2'd0;
  assign cm_sch_bind_layers = bind_grant ? bank_layers[bind_entry] : {LAY_W{1'b0}};
  assign cm_sch_bind_mask = bind_grant ? bank_mask[bind_entry] : {MASK_W{1'b0}};
  assign cm_sch_bind_bundle = bind_grant ? bank_bundle[bind_entry] : 2'd0;
  assign cm_sch_bind_prb0 = bind_grant ? bank_prb0[bind_entry] : {PRB_W{1'b0}};
  assign cm_sch_bind_nprb = bind_grant ? bank_nprb[bind_entry] : {PRB_W{1'b0}};

  // CLAIM
  wire claim_pick = ten_claim_pick[sch_cm_claim_tenant];
  wire claim_grant = sch_cm_claim_valid && ten_claim_ok[sch_cm_claim_tenant] &&
      !csr_ten_rst[sch_cm_claim_tenant];

  assign cm_sch_claim_ok = claim_grant;
  assign cm_sch_claim_bank = claim_grant && claim_pick;
  assign cm_sch_claim_base = claim_grant ? bank_base[{sch_cm_claim_tenant, claim_pick}] :
      {CMEM_AW{1'b0}};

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
