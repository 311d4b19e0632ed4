// Claim and bind answers of the coefficient bank table.

module mtr_bank_pick #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    bank_ready,
    bank_idle,
    bank_tag,
    bank_last,
    bank_base,
    bank_kind,
    bank_layers,
    bank_mask,
    bank_bundle,
    bank_prb0,
    bank_nprb,
    ten_rst,
    claim_valid,
    claim_tenant,
    bind_valid,
    bind_tenant,
    bind_slot,
    claim_ok,
    claim_bank,
    claim_base,
    bind_ok,
    bind_bank,
    bind_base,
    bind_kind,
    bind_layers,
    bind_mask,
    bind_bundle,
    bind_prb0,
    bind_nprb
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = 2 * TEN;
  localparam MASK_W = LANES;

  // BANK TABLE, entry 2 t + bank
  input wire [BANKS-1:0] bank_ready;
  input wire [BANKS-1:0] bank_idle;  // no reference and not building
  input wire [BANKS*SLOT_W-1:0] bank_tag;
  input wire [TEN-1:0] bank_last;  // bank that became ready most recently
  input wire [BANKS*CMEM_AW-1:0] bank_base;
  input wire [BANKS*2-1:0] bank_kind;
  input wire [BANKS*LAY_W-1:0] bank_layers;
  input wire [BANKS*MASK_W-1:0] bank_mask;
  input wire [BANKS*2-1:0] bank_bundle;
  input wire [BANKS*PRB_W-1:0] bank_prb0;
  input wire [BANKS*PRB_W-1:0] bank_nprb;
  input wire [TEN-1:0] ten_rst;

  // REQUESTS
  input wire claim_valid;
  input wire [TEN_W-1:0] claim_tenant;
  input wire bind_valid;
  input wire [TEN_W-1:0] bind_tenant;
  input wire [SLOT_W-1:0] bind_slot;

  // ANSWERS
  output wire claim_ok;
  output wire claim_bank;
  output wire [CMEM_AW-1:0] claim_base;
  output wire bind_ok;
  output wire bind_bank;
  output wire [CMEM_AW-1:0] bind_base;
  output wire [1:0] bind_kind;
  output wire [LAY_W-1:0] bind_layers;
  output wire [MASK_W-1:0] bind_mask;
  output wire [1:0] bind_bundle;
  output wire [PRB_W-1:0] bind_prb0;
  output wire [PRB_W-1:0] bind_nprb;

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

  // PER-TENANT ANSWERS
  // Every tenant's bind and claim answers are formed in parallel from its own banks, and the
  // request tenant only selects among them at the end.
  wire [TEN-1:0] ten_bind_ok;
  wire [TEN-1:0] ten_bind_pick;
  wire [TEN-1:0] ten_claim_ok;
  wire [TEN-1:0] ten_claim_pick;

  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_answer
      localparam [TEN_W-1:0] TENANT = gt;

      // bank state alone
      wire [SLOT_W-1:0] tag0 = bank_tag[(2*gt)*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] tag1 = bank_tag[(2*gt+1)*SLOT_W+:SLOT_W];
      wire ready0 = bank_ready[2*gt];
      wire ready1 = bank_ready[2*gt+1];
      wire newer1 = newer_one(tag0, tag1, bank_last[gt]);
      wire both_pick = (ready0 && ready1) ? !newer1 : ready0;

      // bind candidates for the requested slot
      wire [SLOT_W-1:0] age0 = bind_slot - tag0;
      wire [SLOT_W-1:0] age1 = bind_slot - tag1;
      wire cand0 = ready0 && !age0[SLOT_W-1];
      wire cand1 = ready1 && !age1[SLOT_W-1];

      assign ten_bind_ok[gt]   = cand0 || cand1;
      assign ten_bind_pick[gt] = (cand0 && cand1) ? newer1 : cand1;

      // A bank bound in this cycle already carries a reference, so it is not free.
      wire bound = bind_valid && (bind_tenant == TENANT) && ten_bind_ok[gt];
      wire free0 = bank_idle[2*gt] && !(bound && !ten_bind_pick[gt]);
      wire free1 = bank_idle[2*gt+1] && !(bound && ten_bind_pick[gt]);

      assign ten_claim_ok[gt]   = free0 || free1;
      assign ten_claim_pick[gt] = (free0 && free1) ? both_pick : free1;
    end
  endgenerate

  // BIND
  wire bind_pick = ten_bind_pick[bind_tenant];
  wire [TEN_W:0] bind_entry = {bind_tenant, bind_pick};

  assign bind_ok = bind_valid && ten_bind_ok[bind_tenant] && !ten_rst[bind_tenant];
  assign bind_bank = bind_ok && bind_pick;
  assign bind_base = bind_ok ? bank_base[bind_entry*CMEM_AW+:CMEM_AW] : {CMEM_AW{1'b0}};
  assign bind_kind = bind_ok ? bank_kind[bind_entry*2+:2] : 2'd0;
  assign bind_layers = bind_ok ? bank_layers[bind_entry*LAY_W+:LAY_W] : {LAY_W{1'b0}};
  assign bind_mask = bind_ok ? bank_mask[bind_entry*MASK_W+:MASK_W] : {MASK_W{1'b0}};
  assign bind_bundle = bind_ok ? bank_bundle[bind_entry*2+:2] : 2'd0;
  assign bind_prb0 = bind_ok ? bank_prb0[bind_entry*PRB_W+:PRB_W] : {PRB_W{1'b0}};
  assign bind_nprb = bind_ok ? bank_nprb[bind_entry*PRB_W+:PRB_W] : {PRB_W{1'b0}};

  // CLAIM
  wire claim_pick = ten_claim_pick[claim_tenant];
  wire [TEN_W:0] claim_entry = {claim_tenant, claim_pick};

  assign claim_ok = claim_valid && ten_claim_ok[claim_tenant] && !ten_rst[claim_tenant];
  assign claim_bank = claim_ok && claim_pick;
  assign claim_base = claim_ok ? bank_base[claim_entry*CMEM_AW+:CMEM_AW] : {CMEM_AW{1'b0}};

endmodule
