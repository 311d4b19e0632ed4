// Queue head of one tenant: activation, bank claim and bind, EST job and head deadlines.

module mtr_sched_head #(
    parameter ANT   = 64,
    parameter LAY   = 16,
    parameter TEN   = 4,
    parameter IDX_W = 12,
    parameter EL_W  = 17,
    parameter SPAN  = 8,
    parameter AW    = 13,  // cmem word address
    parameter ROOM_W = 13,  // egress room
    parameter QE_W  = 136  // queue entry
) (
    clk,
    rst_n,
    host_sym_cycles,
    ten_rst,
    ten_in_rst,
    time_idx,
    time_cyc,
    time_elapsed,
    head_valid,
    head_entry,
    head_pop,
    act_req,
    act_est,
    act_gnt,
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
    bind_nprb,
    table_free,
    dl_table_free,
    egr_room,
    dlq_open_ok,
    est_act,
    est_slot,
    est_ngroups,
    est_budget,
    est_hold,
    est_effective,
    est_layers,
    est_mask,
    est_kind,
    est_bank,
    est_base,
    est_jid,
    est_done,
    est_done_jid,
    est_done_nfloor,
    est_done_fault,
    note_req,
    note_cancel,
    note_bank,
    note_gnt,
    mrel_req,
    mrel_bank,
    rel_gnt,
    hpost_valid,
    hpost_jid,
    hpost_status,
    epost_valid,
    epost_jid,
    epost_status,
    epost_info,
    open,
    open_jid,
    dopen,
    dopen_jid,
    dopen_slot,
    dopen_sym,
    alloc_ul,
    alloc_dl,
    alloc_jid,
    alloc_mod,
    alloc_layers,
    alloc_kind,
    alloc_iter,
    alloc_bank,
    alloc_tsym,
    alloc_slot,
    alloc_sym,
    alloc_prb0,
    alloc_nprb,
    alloc_p1,
    alloc_bundle,
    alloc_addr,
    alloc_bpv12,
    alloc_deadline,
    alloc_lead
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OFFSET_W = 16;  // group offset in words before it is cut to the address
  localparam [SLOT_W-1:0] SLOT_AHEAD_MAX = {1'b0, {(SLOT_W - 1) {1'b1}}};
  localparam SPAN_W = $clog2(SPAN);

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire [CYC_W-1:0] host_sym_cycles;
  input wire ten_rst;
  input wire ten_in_rst;

  // TIME
  input wire [IDX_W-1:0] time_idx;
  input wire [EL_W-1:0] time_cyc;
  input wire [SPAN*EL_W-1:0] time_elapsed;

  // QUEUE HEAD
  input wire head_valid;
  input wire [QE_W-1:0] head_entry;
  output wire head_pop;

  // ACTIVATION
  output wire act_req;
  output wire act_est;
  input wire act_gnt;
  input wire claim_ok;
  input wire claim_bank;
  input wire [AW-1:0] claim_base;
  input wire bind_ok;
  input wire bind_bank;
  input wire [AW-1:0] bind_base;
  input wire [1:0] bind_kind;
  input wire [D2_LAY_W-1:0] bind_layers;
  input wire [D2_MASK_W-1:0] bind_mask;
  input wire [1:0] bind_bundle;
  input wire [PRB_W-1:0] bind_prb0;
  input wire [PRB_W-1:0] bind_nprb;
  input wire table_free;  // the UL table has a free entry
  input wire dl_table_free;
  input wire [ROOM_W-1:0] egr_room;
  input wire dlq_open_ok;

  // EST JOB
  output reg est_act;
  output reg [SLOT_W-1:0] est_slot;
  output reg [GROUP_W-1:0] est_ngroups;
  output reg [GROUP_W-1:0] est_budget;
  input wire est_hold;  // an AUTO EST job waits for an AUTO UL push of the tenant
  input wire [GROUP_W-1:0] est_effective;  // ADMM budget of the EST job granted last
  output reg [D2_LAY_W-1:0] est_layers;
  output reg [D2_MASK_W-1:0] est_mask;
  output reg [1:0] est_kind;
  output reg est_bank;
  output reg [AW-1:0] est_base;
  output reg [TAG_JID_W-1:0] est_jid;
  input wire est_done;
  input wire [TAG_JID_W-1:0] est_done_jid;
  input wire [GROUP_W-1:0] est_done_nfloor;
  input wire est_done_fault;

  // BANK REQUESTS
  output reg note_req;
  output reg note_cancel;
  output reg note_bank;
  input wire note_gnt;
  output reg mrel_req;  // bank of a refused or cut short bind
  output reg mrel_bank;
  input wire rel_gnt;

  // COMPLETIONS AND OPENS
  output reg hpost_valid;
  output reg [TAG_JID_W-1:0] hpost_jid;
  output reg [ST_CODE_W-1:0] hpost_status;
  output reg epost_valid;
  output reg [TAG_JID_W-1:0] epost_jid;
  output reg [ST_CODE_W-1:0] epost_status;
  output reg [CQ_INFO_W-1:0] epost_info;
  output reg open;
  output reg [TAG_JID_W-1:0] open_jid;
  output reg dopen;
  output reg [TAG_JID_W-1:0] dopen_jid;
  output reg [SLOT_W-1:0] dopen_slot;
  output reg [SYM_W-1:0] dopen_sym;

  // NEW JOB
  output wire alloc_ul;
  output wire alloc_dl;
  output wire [TAG_JID_W-1:0] alloc_jid;
  output wire [1:0] alloc_mod;
  output wire [D2_LAY_W-1:0] alloc_layers;
  output wire [1:0] alloc_kind;
  output wire [ITER_W-1:0] alloc_iter;
  output wire alloc_bank;
  output wire [IDX_W-1:0] alloc_tsym;
  output wire [SLOT_W-1:0] alloc_slot;
  output wire [SYM_W-1:0] alloc_sym;
  output wire [PRB_W-1:0] alloc_prb0;
  output wire [PRB_W-1:0] alloc_nprb;
  output wire [PRB_W-1:0] alloc_p1;
  output wire [1:0] alloc_bundle;
  output wire [AW-1:0] alloc_addr;
  output wire [PRB_LLR_BITS_W-1:0] alloc_bpv12;
  output wire [CYC_W-1:0] alloc_deadline;
  output wire [CYC_W-1:0] alloc_lead;


  // HEAD FIELDS
  wire [1:0] head_type;
  wire [TAG_JID_W-1:0] head_jid;
  wire [IDX_W-1:0] head_tsym;
  wire [IDX_W-1:0] head_bidx;
  wire [SLOT_W-1:0] head_slot;
  wire [SYM_W-1:0] head_sym;
  wire [PRB_W-1:0] head_prb0;
  wire [PRB_W-1:0] head_nprb;
  wire [PRB_W-1:0] head_p1;
  wire [D2_MASK_W-1:0] head_mask;
  wire [D2_LAY_W-1:0] head_layers;
  wire [1:0] head_kind;
  wire [1:0] head_mod;
  wire [ITER_W-1:0] head_iter;
  wire [1:0] head_bundle;
  wire [GROUP_W-1:0] head_ngroups;
  /* verilator lint_off UNUSEDSIGNAL */  // the EST budget comes from the budget block
  wire [GROUP_W-1:0] head_budget;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CYC_W-1:0] head_deadline;
  wire [CYC_W-1:0] head_lead;

  assign {head_type, head_jid, head_deadline, head_lead, head_tsym, head_bidx, head_slot, head_sym, head_prb0, head_nprb, head_p1,
          head_mask, head_layers, head_kind, head_mod, head_iter, head_bundle, head_ngroups,
          head_budget} = head_entry;

  wire in_reset = ten_rst || ten_in_rst;

  // LEAD POINT AND DEADLINE TESTS
  // The lead point of the next symbol has passed. Not registered, so the lead test and time_idx
  // change in the same cycle.
  function lead_near;
    input [EL_W-1:0] cyc;
    input [CYC_W-1:0] lead;
    input [CYC_W-1:0] sym_cycles;
    begin
      lead_near = ({1'b0, cyc} + {{(EL_W + 1 - CYC_W) {1'b0}}, lead}) >=
          {{(EL_W + 1 - CYC_W) {1'b0}}, sym_cycles};
    end
  endfunction

  function lead_passed;
    input [IDX_W-1:0] now;
    input [IDX_W-1:0] x;
    input lead;
    reg [IDX_W-1:0] diff;
    begin
      diff        = now - x;
      lead_passed = !diff[IDX_W-1] || ((diff == {IDX_W{1'b1}}) && lead);
    end
  endfunction

  function ul_late;
    input [IDX_W-1:0] now;
    input [IDX_W-1:0] x;
    input [SPAN*EL_W-1:0] elapsed;
    input [CYC_W-1:0] limit;
    reg [IDX_W-1:0] diff;
    reg [ EL_W-1:0] since;
    begin
      diff    = now - x;
      since   = elapsed[x[SPAN_W-1:0]*EL_W+:EL_W];
      ul_late = !diff[IDX_W-1] && ((diff >= SPAN) || (since > {{(EL_W - CYC_W) {1'b0}}, limit}));
    end
  endfunction

  // ACTIVATION PIPELINE
  reg a1_valid;
  reg a1_ok;
  reg a1_bank;
  reg [AW-1:0] a1_base;
  reg [1:0] a1_kind;
  reg [D2_LAY_W-1:0] a1_layers;
  reg [D2_MASK_W-1:0] a1_mask;
  reg [1:0] a1_bundle;
  reg [PRB_W-1:0] a1_prb0;
  reg [PRB_W-1:0] a1_nprb;
  reg a2_valid;
  reg [ST_CODE_W-1:0] a2_status;
  reg [PRB_W-1:0] a2_gdiff;
  reg a3_valid;
  reg [ST_CODE_W-1:0] a3_status;
  reg [AW-1:0] a3_offset;
  reg [PRB_LLR_BITS_W-1:0] a3_bpv12;
  reg [IDX_W-1:0] est_bidx;
  reg [CYC_W-1:0] est_lead;
  wire head_lead_ok = lead_near(time_cyc, head_lead, host_sym_cycles);
  wire est_lead_ok = lead_near(time_cyc, est_lead, host_sym_cycles);

  /* verilator lint_off UNUSEDSIGNAL */  // the offset fits the address
  wire [OFFSET_W-1:0] offset_full = {{(OFFSET_W - PRB_W) {1'b0}}, a2_gdiff} * REC_WORDS[OFFSET_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BUN_W:0] head_shift = {1'b0, head_bundle} + 1'b1;
  wire [PRB_W-1:0] bank_p1 = a1_prb0 + a1_nprb - 1'b1;
  wire match = (a1_kind == head_kind) && (a1_layers == head_layers) && (a1_mask == head_mask) &&
      (a1_bundle == head_bundle) && (head_prb0 >= a1_prb0) && (head_p1 <= bank_p1);
  wire [D2_MOD_W:0] mod_half = {1'b0, head_mod} + 1'b1;  // 256-QAM needs the third bit
  wire [PRB_LLR_BITS_W-1:0] mod_scale = {{(PRB_LLR_BITS_W - D2_MOD_W - 5) {1'b0}}, mod_half, 4'd0} +
      {{(PRB_LLR_BITS_W - D2_MOD_W - 4) {1'b0}}, mod_half, 3'd0};  // 24 (mod + 1)
  // A soft reset in the last cycle of an activation cancels it like one in the cycles before. The
  // bank of a granted bind or claim is handed back below.
  wire a3_live = a3_valid && !in_reset;
  wire a3_ul_ok = a3_live && (head_type == JOB_UL) && (a3_status == ST_OK);
  wire a3_dl_ok = a3_live && (head_type == JOB_DL) && (a3_status == ST_OK);
  wire a3_est_ok = a3_live && act_est && (a3_status == ST_OK);
  wire a3_fail = a3_live && (a3_status != ST_OK) && !act_est;

  // HEAD CONDITIONS
  reg [1:0] settle;
  reg head_late;
  reg head_bind;
  reg busy;
  reg est_late;
  // An active EST job holds UL jobs of its own slot and of later slots.
  wire est_slot_hold = est_act && !(head_slot - est_slot > SLOT_AHEAD_MAX);
  reg head_seen;  // flags below were computed from this head
  wire head_idle = head_valid && head_seen && !busy && !act_gnt && (settle == 2'd0) && !in_reset;
  wire head_abort = head_idle && head_late;
  wire want_est = (head_type == JOB_EST) && !est_act && !note_req &&
      !(est_hold && (head_kind == KIND_AUTO));
  wire       want_ul = (head_type == JOB_UL) && head_bind && table_free &&
      !est_slot_hold && !note_req && (egr_room != {ROOM_W{1'b0}});

  wire       want_dl = (head_type == JOB_DL) && head_bind && dl_table_free &&
      !est_slot_hold && !note_req && dlq_open_ok;

  assign act_req = head_idle && !head_late && (want_est || want_ul || want_dl);
  assign act_est = (head_type == JOB_EST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen <= 1'b0;
      head_late <= 1'b0;
      head_bind <= 1'b0;
      est_late  <= 1'b0;
    end else begin
      head_late <= (head_type == JOB_UL) ? ul_late(
          time_idx, head_tsym, time_elapsed, head_deadline
      ) : (head_type == JOB_DL) ? lead_passed(
          time_idx, head_tsym, head_lead_ok
      ) : lead_passed(
          time_idx, head_bidx, head_lead_ok
      );
      head_bind <= lead_passed(time_idx, head_bidx, head_lead_ok);
      head_seen <= head_valid && !head_pop;
      est_late <= est_act && lead_passed(time_idx, est_bidx, est_lead_ok);
    end
  end

  assign head_pop = head_abort || a3_ul_ok || a3_dl_ok || a3_est_ok || a3_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid  <= 1'b0;
      a2_valid  <= 1'b0;
      a3_valid  <= 1'b0;
      busy      <= 1'b0;
      settle    <= 2'd0;
      mrel_req  <= 1'b0;
      mrel_bank <= 1'b0;
      a1_ok     <= 1'b0;
      a1_bank   <= 1'b0;
    end else begin
      a1_valid <= act_gnt && !in_reset;
      a2_valid <= a1_valid && !in_reset;
      a3_valid <= a2_valid && !in_reset;
      if (act_gnt) begin
        busy    <= 1'b1;
        a1_ok   <= act_est ? claim_ok : bind_ok;
        a1_bank <= act_est ? claim_bank : bind_bank;
      end else if (a3_valid || in_reset) begin
        busy <= 1'b0;
      end
      if (head_pop) begin
        settle <= 2'd2;
      end else if (settle != 2'd0) begin
        settle <= settle - 1'b1;
      end
      // A bank granted to an activation that a soft reset cut short is handed back.
      if (a3_fail && (a3_status == ST_MALFORMED)) begin
        mrel_req  <= 1'b1;
        mrel_bank <= a1_bank;
      end else if (in_reset && busy && a1_ok && !act_est && (a1_valid || a2_valid || a3_valid)) begin
        mrel_req  <= 1'b1;
        mrel_bank <= a1_bank;
      end else if (rel_gnt && mrel_req) begin
        mrel_req <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (act_gnt) begin
      a1_base   <= act_est ? claim_base : bind_base;
      a1_kind   <= bind_kind;
      a1_layers <= bind_layers;
      a1_mask   <= bind_mask;
      a1_bundle <= bind_bundle;
      a1_prb0   <= bind_prb0;
      a1_nprb   <= bind_nprb;
    end
    a2_status <= !a1_ok ? ST_NOT_READY : (act_est || match) ? ST_OK : ST_MALFORMED;
    a2_gdiff  <= (head_prb0 >> head_shift) - (a1_prb0 >> head_shift);
    a3_status <= a2_status;
    a3_offset <= offset_full[AW-1:0];
    a3_bpv12  <= {{(PRB_LLR_BITS_W - D2_LAY_W) {1'b0}}, head_layers} * mod_scale;
  end

  // EST JOB
  wire est_end = est_act && est_done && (est_done_jid == est_jid) && !in_reset;
  wire est_abort = est_act && est_late && !est_end && !in_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_act     <= 1'b0;
      note_req    <= 1'b0;
      note_cancel <= 1'b0;
      note_bank   <= 1'b0;
      epost_valid <= 1'b0;
    end else begin
      epost_valid <= est_end || est_abort;
      if (a3_est_ok) begin
        est_act <= 1'b1;
      end else if (est_end || est_abort || in_reset) begin
        est_act <= 1'b0;
      end
      if (est_end) begin
        note_req    <= 1'b1;
        note_cancel <= est_done_fault;
        note_bank   <= est_bank;
      end else if (est_abort || (ten_rst && est_act)) begin
        note_req    <= 1'b1;
        note_cancel <= 1'b1;
        note_bank   <= est_bank;
      end else if (ten_rst && busy && a1_ok && act_est && (a1_valid || a2_valid || a3_valid)) begin
        note_req    <= 1'b1;
        note_cancel <= 1'b1;
        note_bank   <= a1_bank;
      end else if (note_gnt) begin
        note_req <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (a3_est_ok) begin
      est_slot    <= head_slot;
      est_ngroups <= head_ngroups;
      est_budget  <= est_effective;
      est_layers  <= head_layers;
      est_mask    <= head_mask;
      est_kind    <= head_kind;
      est_bank    <= a1_bank;
      est_base    <= a1_base;
      est_jid     <= head_jid;
      est_bidx    <= head_bidx;
      est_lead    <= head_lead;
    end
    epost_jid    <= est_jid;
    epost_status <= est_abort ? ST_DEADLINE : est_done_fault ? ST_PARTITION : ST_OK;
    epost_info   <= est_abort ? {CQ_INFO_W{1'b0}} : est_done_nfloor;
  end

  // HEAD COMPLETIONS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hpost_valid <= 1'b0;
    end else begin
      hpost_valid <= head_abort || a3_fail;
    end
  end

  always @(posedge clk) begin
    hpost_jid    <= head_jid;
    hpost_status <= head_abort ? ST_DEADLINE : a3_status;
  end

  // UL JOB SLOTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open  <= 1'b0;
      dopen <= 1'b0;
    end else begin
      open  <= a3_ul_ok;
      dopen <= a3_dl_ok;
    end
  end

  always @(posedge clk) begin
    open_jid   <= head_jid;
    dopen_jid  <= head_jid;
    dopen_slot <= head_slot;
    dopen_sym  <= head_sym;
  end

  // NEW JOB FIELDS
  assign alloc_ul       = a3_ul_ok;
  assign alloc_dl       = a3_dl_ok;
  assign alloc_jid      = head_jid;
  assign alloc_mod      = head_mod;
  assign alloc_layers   = head_layers;
  assign alloc_kind     = head_kind;
  assign alloc_iter     = head_iter;
  assign alloc_bank     = a1_bank;
  assign alloc_tsym     = head_tsym;
  assign alloc_slot     = head_slot;
  assign alloc_sym      = head_sym;
  assign alloc_prb0     = head_prb0;
  assign alloc_nprb     = head_nprb;
  assign alloc_p1       = head_p1;
  assign alloc_bundle   = head_bundle;
  assign alloc_addr     = a1_base + a3_offset;
  assign alloc_bpv12    = a3_bpv12;
  assign alloc_deadline = head_deadline;
  assign alloc_lead     = head_lead;

endmodule
