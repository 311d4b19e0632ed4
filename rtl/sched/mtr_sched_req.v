// Shared request buses: activation grant with its bank claim or bind, bank notes, releases, skips and terms.

module mtr_sched_req #(
    parameter ANT  = 64,
    parameter LAY  = 16,
    parameter TEN  = 4,
    parameter QE_W = 136  // queue entry
) (
    clk,
    rst_n,
    act_req,
    act_est,
    act_gnt,
    head_data,
    note_req,
    note_cancel,
    note_bank,
    note_gnt,
    rel_req,
    rel_bank,
    rel_gnt,
    skip_req,
    skip_cnt,
    skip_gnt,
    term_req,
    term_jid,
    term_status,
    term_gnt,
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
    sch_io_skip_valid,
    sch_io_skip_tenant,
    sch_io_skip_cnt,
    sch_io_term_valid,
    sch_io_term_tenant,
    sch_io_term_jid,
    sch_io_term_status
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam POS_W = AING_AW + 1;

  // Field positions of the queue entry, low bits first.
  localparam QF_BUNDLE = 2 * GROUP_W;  // above the group count and ADMM budget
  localparam QF_ITER = QF_BUNDLE + BUN_W;
  localparam QF_MOD = QF_ITER + ITER_W;
  localparam QF_KIND = QF_MOD + D2_MOD_W;
  localparam QF_LAYERS = QF_KIND + D2_KIND_W;
  localparam QF_MASK = QF_LAYERS + D2_LAY_W;
  localparam QF_P1 = QF_MASK + D2_MASK_W;
  localparam QF_NPRB = QF_P1 + PRB_W;
  localparam QF_PRB0 = QF_NPRB + PRB_W;
  localparam QF_SYM = QF_PRB0 + PRB_W;
  localparam QF_SLOT = QF_SYM + SYM_W;

  input wire clk;
  input wire rst_n;

  // PER-TENANT REQUESTS
  input wire [TEN-1:0] act_req;
  input wire [TEN-1:0] act_est;
  output reg [TEN-1:0] act_gnt;
  input wire [QE_W*TEN-1:0] head_data;
  input wire [TEN-1:0] note_req;
  input wire [TEN-1:0] note_cancel;
  input wire [TEN-1:0] note_bank;
  output wire [TEN-1:0] note_gnt;
  input wire [TEN-1:0] rel_req;
  input wire [TEN-1:0] rel_bank;
  output wire [TEN-1:0] rel_gnt;
  input wire [TEN-1:0] skip_req;
  input wire [TEN*POS_W-1:0] skip_cnt;
  output wire [TEN-1:0] skip_gnt;
  input wire [TEN-1:0] term_req;
  input wire [TEN*TAG_JID_W-1:0] term_jid;
  input wire [TEN*ST_CODE_W-1:0] term_status;
  output wire [TEN-1:0] term_gnt;

  // BANKS
  output wire sch_cm_claim_valid;
  output wire [TEN_W-1:0] sch_cm_claim_tenant;
  output wire [SLOT_W-1:0] sch_cm_claim_slot;
  output wire [1:0] sch_cm_claim_kind;
  output wire [LAY_W-1:0] sch_cm_claim_layers;
  output wire [D2_MASK_W-1:0] sch_cm_claim_mask;
  output wire [1:0] sch_cm_claim_bundle;
  output wire [PRB_W-1:0] sch_cm_claim_prb0;
  output wire [PRB_W-1:0] sch_cm_claim_nprb;
  output wire sch_cm_ready_valid;
  output wire [TEN_W-1:0] sch_cm_ready_tenant;
  output wire sch_cm_ready_bank;
  output wire sch_cm_cancel_valid;
  output wire [TEN_W-1:0] sch_cm_cancel_tenant;
  output wire sch_cm_cancel_bank;
  output wire sch_cm_bind_valid;
  output wire [TEN_W-1:0] sch_cm_bind_tenant;
  output wire [SLOT_W-1:0] sch_cm_bind_slot;
  output wire sch_cm_rel_valid;
  output wire [TEN_W-1:0] sch_cm_rel_tenant;
  output wire sch_cm_rel_bank;

  // INGRESS
  output wire sch_io_skip_valid;
  output wire [TEN_W-1:0] sch_io_skip_tenant;
  output wire [POS_W-1:0] sch_io_skip_cnt;
  output wire sch_io_term_valid;
  output wire [TEN_W-1:0] sch_io_term_tenant;
  output wire [TAG_JID_W-1:0] sch_io_term_jid;
  output wire [ST_CODE_W-1:0] sch_io_term_status;

  // ACTIVATION ARBITER
  wire [TEN-1:0] act_pick;


  mtr_sched_rr #(
      .N(TEN)
  ) u_act_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (act_req),
      .advance(1'b1),
      .gnt    (act_pick)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_gnt <= {TEN{1'b0}};
    end else begin
      act_gnt <= act_pick;
    end
  end

  // CLAIM AND BIND FOR THE GRANTED HEAD
  reg [TEN_W-1:0] act_ten;
  integer i;
  always @* begin
    act_ten = {TEN_W{1'b0}};
    for (i = 0; i < TEN; i = i + 1) begin
      if (act_gnt[i]) begin
        act_ten = i[TEN_W-1:0];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the claim uses a subset of the entry
  wire [QE_W-1:0] act_entry = head_data[act_ten*QE_W+:QE_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire act_any = (act_gnt != {TEN{1'b0}});
  wire act_is_est = act_est[act_ten];

  assign sch_cm_claim_valid  = act_any && act_is_est;
  assign sch_cm_claim_tenant = act_ten;
  assign sch_cm_claim_slot   = act_entry[QF_SLOT+:SLOT_W];
  assign sch_cm_bind_valid   = act_any && !act_is_est;
  assign sch_cm_bind_tenant  = act_ten;
  assign sch_cm_bind_slot    = act_entry[QF_SLOT+:SLOT_W];
  assign sch_cm_claim_kind   = act_entry[QF_KIND+:D2_KIND_W];
  assign sch_cm_claim_layers = act_entry[QF_LAYERS+:LAY_W];
  assign sch_cm_claim_mask   = act_entry[QF_MASK+:D2_MASK_W];
  assign sch_cm_claim_bundle = act_entry[QF_BUNDLE+:BUN_W];
  assign sch_cm_claim_prb0   = act_entry[QF_PRB0+:PRB_W];
  assign sch_cm_claim_nprb   = act_entry[QF_NPRB+:PRB_W];

  // BANK NOTES, RELEASES, SKIPS AND TERMS
  mtr_sched_rr #(
      .N(TEN)
  ) u_note_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (note_req),
      .advance(1'b1),
      .gnt    (note_gnt)
  );

  mtr_sched_rr #(
      .N(TEN)
  ) u_rel_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rel_req),
      .advance(1'b1),
      .gnt    (rel_gnt)
  );

  mtr_sched_rr #(
      .N(TEN)
  ) u_skip_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (skip_req),
      .advance(1'b1),
      .gnt    (skip_gnt)
  );

  mtr_sched_rr #(
      .N(TEN)
  ) u_term_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (term_req),
      .advance(1'b1),
      .gnt    (term_gnt)
  );

  reg [TEN_W-1:0] note_ten;
  reg [TEN_W-1:0] rel_ten;
  reg [TEN_W-1:0] skip_ten;
  reg [TEN_W-1:0] term_ten;
  always @* begin
    note_ten = {TEN_W{1'b0}};
    rel_ten  = {TEN_W{1'b0}};
    skip_ten = {TEN_W{1'b0}};
    term_ten = {TEN_W{1'b0}};
    for (i = 0; i < TEN; i = i + 1) begin
      if (note_gnt[i]) note_ten = i[TEN_W-1:0];
      if (rel_gnt[i]) rel_ten = i[TEN_W-1:0];
      if (skip_gnt[i]) skip_ten = i[TEN_W-1:0];
      if (term_gnt[i]) term_ten = i[TEN_W-1:0];
    end
  end

  wire note_any = (note_gnt != {TEN{1'b0}});
  assign sch_cm_ready_valid   = note_any && !note_cancel[note_ten];
  assign sch_cm_ready_tenant  = note_ten;
  assign sch_cm_ready_bank    = note_bank[note_ten];
  assign sch_cm_cancel_valid  = note_any && note_cancel[note_ten];
  assign sch_cm_cancel_tenant = note_ten;
  assign sch_cm_cancel_bank   = note_bank[note_ten];

  assign sch_cm_rel_valid     = (rel_gnt != {TEN{1'b0}});
  assign sch_cm_rel_tenant    = rel_ten;
  assign sch_cm_rel_bank      = rel_bank[rel_ten];

  assign sch_io_skip_valid    = (skip_gnt != {TEN{1'b0}});
  assign sch_io_skip_tenant   = skip_ten;
  assign sch_io_skip_cnt      = skip_cnt[skip_ten*POS_W+:POS_W];

  assign sch_io_term_valid    = (term_gnt != {TEN{1'b0}});
  assign sch_io_term_tenant   = term_ten;
  assign sch_io_term_jid      = term_jid[term_ten*TAG_JID_W+:TAG_JID_W];
  assign sch_io_term_status   = term_status[term_ten*ST_CODE_W+:ST_CODE_W];

endmodule
