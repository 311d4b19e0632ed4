// Job state of one tenant: head activation, bank claim and bind, EST job and head deadlines.

module mtr_sched_ten #(
    parameter ANT   = 64,
    parameter LAY   = 16,
    parameter IDX_W = 12,
    parameter EL_W  = 17,
    parameter SPAN  = 8
) (
    clk,
    rst_n,
    cfg_ul_deadline,
    cfg_dl_lead,
    cfg_rsv,
    host_sym_cycles,
    ten_rst,
    ten_in_rst,
    sym_stb,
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
    est_act,
    est_slot,
    est_ngroups,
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
    rel_req,
    rel_bank,
    rel_gnt,
    rx_act,
    rx_slot,
    rx_sym,
    rx_nvec,
    rx_jid,
    rx_next_act,
    rx_next_slot,
    rx_next_sym,
    rx_next_nvec,
    rx_next_jid,
    rx_done,
    rx_status,
    avail,
    egr_room,
    open,
    open_jid,
    skip_req,
    skip_cnt,
    skip_gnt,
    term_req,
    term_jid,
    term_status,
    term_gnt,
    closed,
    closed_jid,
    closed_status,
    cand_rdy,
    cand_jid,
    cand_mod,
    cand_lay,
    cand_n,
    cand_addr,
    cand_lastj,
    cand_rsv,
    cand_dl,
    cand_kind,
    cand_iter,
    cand_aslot,
    choose_gnt,
    choose_rsv,
    slot_busy,
    pf_tready,
    slot_rel,
    slot_rel_slot,
    auto_admm,
    pop,
    lastj_issued,
    lastj_jid,
    pf_fault,
    dm_valid,
    dm_bits,
    hpost_valid,
    hpost_jid,
    hpost_status,
    epost_valid,
    epost_jid,
    epost_status,
    epost_info,
    upost_valid,
    upost_jid,
    upost_status,
    dpost_valid,
    dpost_jid,
    dpost_status,
    lrx_act,
    lrx_slot,
    lrx_sym,
    lrx_nvec,
    lrx_jid,
    lrx_next_act,
    lrx_next_slot,
    lrx_next_sym,
    lrx_next_nvec,
    lrx_next_jid,
    lrx_done,
    lrx_status,
    lavail,
    dopen,
    dopen_jid,
    dopen_slot,
    dopen_sym,
    dlq_open_ok,
    dlq_room,
    dl_commit,
    lskip_req,
    lskip_cnt,
    lskip_gnt,
    dterm_req,
    dterm_jid,
    dterm_status,
    dterm_gnt,
    dclosed,
    dclosed_jid,
    dclosed_status,
    lpop,
    dl_lastj_issued,
    status_rx,
    status_jobs,
    deficit
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = $clog2(8 * ANT * LAY);
  localparam POS_W = 12;
  localparam ROOM_W = 13;
  localparam REC_WORDS = 3 * ANT / 8 + 1;
  localparam SPAN_W = $clog2(SPAN);
  localparam QE_W = 2 * IDX_W + 72;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire [15:0] cfg_ul_deadline;
  input wire [15:0] cfg_dl_lead;
  input wire [15:0] cfg_rsv;
  input wire [15:0] host_sym_cycles;
  input wire ten_rst;
  input wire ten_in_rst;

  // TIME
  input wire sym_stb;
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
  input wire [4:0] bind_layers;
  input wire [3:0] bind_mask;
  input wire [1:0] bind_bundle;
  input wire [8:0] bind_prb0;
  input wire [8:0] bind_nprb;

  // EST JOB
  output reg est_act;
  output reg [7:0] est_slot;
  output reg [7:0] est_ngroups;
  output reg [4:0] est_layers;
  output reg [3:0] est_mask;
  output reg [1:0] est_kind;
  output reg est_bank;
  output reg [AW-1:0] est_base;
  output reg [3:0] est_jid;
  input wire est_done;
  input wire [3:0] est_done_jid;
  input wire [7:0] est_done_nfloor;
  input wire est_done_fault;

  // BANK REQUESTS
  output reg note_req;
  output reg note_cancel;
  output reg note_bank;
  input wire note_gnt;
  output wire rel_req;
  output wire rel_bank;
  input wire rel_gnt;

  // INGRESS AND EGRESS
  output wire rx_act;
  output wire [7:0] rx_slot;
  output wire [3:0] rx_sym;
  output wire [11:0] rx_nvec;
  output wire [3:0] rx_jid;
  output wire rx_next_act;
  output wire [7:0] rx_next_slot;
  output wire [3:0] rx_next_sym;
  output wire [11:0] rx_next_nvec;
  output wire [3:0] rx_next_jid;
  input wire rx_done;
  input wire [3:0] rx_status;
  input wire [POS_W-1:0] avail;
  input wire [ROOM_W-1:0] egr_room;
  output reg open;
  output reg [3:0] open_jid;
  output wire skip_req;
  output wire [POS_W-1:0] skip_cnt;
  input wire skip_gnt;
  output wire term_req;
  output wire [3:0] term_jid;
  output wire [3:0] term_status;
  input wire term_gnt;
  input wire closed;
  input wire [3:0] closed_jid;
  input wire [3:0] closed_status;

  // BATCH CANDIDATE
  output wire cand_rdy;
  output wire [3:0] cand_jid;
  output wire [1:0] cand_mod;
  output wire [4:0] cand_lay;
  output wire [2:0] cand_n;
  output wire [AW-1:0] cand_addr;
  output wire cand_lastj;
  output wire cand_rsv;
  output wire cand_dl;  // the candidate is a DL batch
  output wire [1:0] cand_kind;
  output wire [3:0] cand_iter;
  output wire cand_aslot;
  input wire choose_gnt;
  input wire choose_rsv;
  input wire [1:0] slot_busy;
  input wire pf_tready;
  input wire slot_rel;
  input wire slot_rel_slot;
  input wire auto_admm;

  // ISSUE FEEDBACK
  input wire pop;
  input wire lastj_issued;
  input wire [3:0] lastj_jid;
  input wire pf_fault;
  input wire dm_valid;
  input wire [10:0] dm_bits;

  // COMPLETIONS
  output reg hpost_valid;
  output reg [3:0] hpost_jid;
  output reg [3:0] hpost_status;
  output reg epost_valid;
  output reg [3:0] epost_jid;
  output reg [3:0] epost_status;
  output reg [7:0] epost_info;
  output wire upost_valid;
  output wire [3:0] upost_jid;
  output wire [3:0] upost_status;
  output wire dpost_valid;
  output wire [3:0] dpost_jid;
  output wire [3:0] dpost_status;

  // DOWNLINK
  output wire lrx_act;
  output wire [7:0] lrx_slot;
  output wire [3:0] lrx_sym;
  output wire [11:0] lrx_nvec;
  output wire [3:0] lrx_jid;
  output wire lrx_next_act;
  output wire [7:0] lrx_next_slot;
  output wire [3:0] lrx_next_sym;
  output wire [11:0] lrx_next_nvec;
  output wire [3:0] lrx_next_jid;
  input wire lrx_done;
  input wire [3:0] lrx_status;
  input wire [POS_W-1:0] lavail;
  output reg dopen;
  output reg [3:0] dopen_jid;
  output reg [7:0] dopen_slot;
  output reg [3:0] dopen_sym;
  input wire dlq_open_ok;  // the DL FIFO has room for a new packet
  input wire [6:0] dlq_room;
  input wire [7:0] dl_commit;  // DL vectors chosen and not yet in the FIFO
  output wire lskip_req;
  output wire [POS_W-1:0] lskip_cnt;
  input wire lskip_gnt;
  output wire dterm_req;
  output wire [3:0] dterm_jid;
  output wire [3:0] dterm_status;
  input wire dterm_gnt;
  input wire dclosed;
  input wire [3:0] dclosed_jid;
  input wire [3:0] dclosed_status;
  input wire lpop;
  input wire dl_lastj_issued;

  // STATUS
  output wire status_rx;
  output wire [1:0] status_jobs;
  output reg [15:0] deficit;


  // HEAD FIELDS
  wire [1:0] head_type;
  wire [3:0] head_jid;
  wire [IDX_W-1:0] head_tsym;
  wire [IDX_W-1:0] head_bidx;
  wire [7:0] head_slot;
  wire [3:0] head_sym;
  wire [8:0] head_prb0;
  wire [8:0] head_nprb;
  wire [8:0] head_p1;
  wire [3:0] head_mask;
  wire [4:0] head_layers;
  wire [1:0] head_kind;
  wire [1:0] head_mod;
  wire [3:0] head_iter;
  wire [1:0] head_bundle;
  wire [7:0] head_ngroups;

  assign {head_type, head_jid, head_tsym, head_bidx, head_slot, head_sym, head_prb0, head_nprb, head_p1,
          head_mask, head_layers, head_kind, head_mod, head_iter, head_bundle, head_ngroups} = head_entry;

  wire in_reset = ten_rst || ten_in_rst;

  // LEAD POINT AND DEADLINE TESTS
  // Not registered, so the lead test and time_idx change in the same cycle.
  wire lead_ok = ({1'b0, time_cyc} + {{(EL_W - 15) {1'b0}}, cfg_dl_lead}) >=
      {{(EL_W - 15) {1'b0}}, host_sym_cycles};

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
    input [15:0] limit;
    reg [IDX_W-1:0] diff;
    reg [ EL_W-1:0] since;
    begin
      diff    = now - x;
      since   = elapsed[x[SPAN_W-1:0]*EL_W+:EL_W];
      ul_late = !diff[IDX_W-1] && ((diff >= SPAN) || (since > {{(EL_W - 16) {1'b0}}, limit}));
    end
  endfunction

  // ACTIVATION PIPELINE
  reg a1_valid;
  reg a1_ok;
  reg a1_bank;
  reg [AW-1:0] a1_base;
  reg [1:0] a1_kind;
  reg [4:0] a1_layers;
  reg [3:0] a1_mask;
  reg [1:0] a1_bundle;
  reg [8:0] a1_prb0;
  reg [8:0] a1_nprb;
  reg a2_valid;
  reg [3:0] a2_status;
  reg [8:0] a2_gdiff;
  reg a3_valid;
  reg [3:0] a3_status;
  reg [AW-1:0] a3_offset;
  reg [10:0] a3_bpv12;
  reg [IDX_W-1:0] est_bidx;
  reg mrel_req;
  reg mrel_bank;

  /* verilator lint_off UNUSEDSIGNAL */  // the offset fits the address
  wire [15:0] offset_full = {7'd0, a2_gdiff} * REC_WORDS[15:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] head_shift = {1'b0, head_bundle} + 3'd1;
  wire [8:0] bank_p1 = a1_prb0 + a1_nprb - 1'b1;
  wire match = (a1_kind == head_kind) && (a1_layers == head_layers) && (a1_mask == head_mask) &&
      (a1_bundle == head_bundle) && (head_prb0 >= a1_prb0) && (head_p1 <= bank_p1);
  wire [2:0] mod_half = {1'b0, head_mod} + 3'd1;  // 256-QAM needs the third bit
  wire [10:0] mod_scale = {4'd0, mod_half, 4'd0} + {5'd0, mod_half, 3'd0};  // 24 (mod + 1)
  wire a3_ul_ok = a3_valid && (head_type == JOB_UL) && (a3_status == ST_OK);
  wire a3_dl_ok = a3_valid && (head_type == JOB_DL) && (a3_status == ST_OK);
  wire a3_est_ok = a3_valid && act_est && (a3_status == ST_OK);
  wire a3_fail = a3_valid && (a3_status != ST_OK) && !act_est;

  // HEAD CONDITIONS
  wire table_free;
  wire dl_table_free;
  wire ul_rel_req;
  wire ul_rel_bank;
  wire dl_rel_req;
  wire dl_rel_bank;
  reg [1:0] settle;
  reg head_late;
  reg head_bind;
  reg busy;
  reg est_late;
  // An active EST job holds UL jobs of its own slot and of later slots.
  wire est_slot_hold = est_act && !(head_slot - est_slot > 8'd127);
  reg head_seen;  // flags below were computed from this head
  wire head_idle = head_valid && head_seen && !busy && !act_gnt && (settle == 2'd0) && !in_reset;
  wire head_abort = head_idle && head_late;
  wire want_est = (head_type == JOB_EST) && !est_act && !note_req;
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
          time_idx, head_tsym, time_elapsed, cfg_ul_deadline
      ) : (head_type == JOB_DL) ? lead_passed(
          time_idx, head_tsym, lead_ok
      ) : lead_passed(
          time_idx, head_bidx, lead_ok
      );
      head_bind <= lead_passed(time_idx, head_bidx, lead_ok);
      head_seen <= head_valid && !head_pop;
      est_late <= est_act && lead_passed(time_idx, est_bidx, lead_ok);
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
    a3_bpv12  <= {6'd0, head_layers} * mod_scale;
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
      est_layers  <= head_layers;
      est_mask    <= head_mask;
      est_kind    <= head_kind;
      est_bank    <= a1_bank;
      est_base    <= a1_base;
      est_jid     <= head_jid;
      est_bidx    <= head_bidx;
    end
    epost_jid    <= est_jid;
    epost_status <= est_abort ? ST_DEADLINE : est_done_fault ? ST_PARTITION : ST_OK;
    epost_info   <= est_abort ? 8'd0 : est_done_nfloor;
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

  assign rel_req   = mrel_req || ul_rel_req || dl_rel_req;
  assign rel_bank  = mrel_req ? mrel_bank : ul_rel_req ? ul_rel_bank : dl_rel_bank;
  assign status_rx = rx_act;

  // CANDIDATE OF THE TENANT
  // UL and DL batches of one tenant take turns when both are ready, so the UL tail of one slot and
  // the DL head of the next run side by side.
  wire ul_rdy;
  wire dl_rdy;
  wire [3:0] ul_jid;
  wire [3:0] dl_jid;
  wire [1:0] ul_mod;
  wire [1:0] dl_mod;
  wire [4:0] ul_lay;
  wire [4:0] dl_lay;
  wire [2:0] ul_n;
  wire [2:0] dl_n;
  wire [AW-1:0] ul_addr;
  wire [AW-1:0] dl_addr;
  wire ul_lastj;
  wire dl_lastj;
  wire [15:0] ul_cost;
  wire [15:0] dl_cost;
  wire [1:0] ul_kind;
  wire [1:0] dl_kind;
  wire [3:0] ul_iter;
  wire [3:0] dl_iter;
  wire ul_aslot;
  wire dl_aslot;
  wire [15:0] auto_extra;
  /* verilator lint_off UNUSEDSIGNAL */  // the status word counts UL jobs only
  wire [1:0] dl_jobs;
  wire [15:0] dl_extra_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  reg turn_dl;
  reg last_dl;  // the batch chosen last was a DL batch

  // A DL batch waits for FIFO room on its own, so DL backpressure never holds the tenant's UL batches.
  wire dl_rdy_raw;
  wire ul_fresh;
  wire dl_fresh;
  wire ul_abort_set;
  wire dl_abort_set;
  wire [5:0] dl_v = {dl_n, 3'd0} + {1'b0, dl_n, 2'd0};
  wire dl_room = ({1'b0, dlq_room} >= (dl_commit + {2'd0, dl_v}));
  assign dl_rdy = dl_rdy_raw && dl_room;
  wire sel_dl = dl_rdy && (!ul_rdy || turn_dl);
  wire [15:0] sel_cost = sel_dl ? dl_cost : ul_cost;

  // OFFER
  // The arbiter sees the candidate of the cycle before, so the choice does not follow the job table,
  // the class test and the grant back into the table in one cycle. The offer is withdrawn after any
  // change of deficit, turn or abort, and the pipeline flag drops it in the cycle after a
  // disturbance, so the offered batch is still the candidate when it is chosen.
  reg off_rdy;
  reg off_rsv;
  reg off_dl;
  reg [15:0] off_cost;
  wire off_quiet = !choose_gnt && !sym_stb && !auto_admm && !ul_abort_set && !dl_abort_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_rdy <= 1'b0;
    end else begin
      off_rdy <= (ul_rdy || dl_rdy) && off_quiet;
    end
  end

  always @(posedge clk) begin
    off_rsv  <= (deficit >= sel_cost);
    off_dl   <= sel_dl;
    off_cost <= sel_cost;
  end

  wire [15:0] cand_cost = off_cost;

  assign cand_rdy   = off_rdy && (off_dl ? dl_fresh : ul_fresh);
  assign cand_dl    = off_dl;
  assign cand_jid   = off_dl ? dl_jid : ul_jid;
  assign cand_mod   = off_dl ? dl_mod : ul_mod;
  assign cand_lay   = off_dl ? dl_lay : ul_lay;
  assign cand_n     = off_dl ? dl_n : ul_n;
  assign cand_addr  = off_dl ? dl_addr : ul_addr;
  assign cand_lastj = off_dl ? dl_lastj : ul_lastj;
  assign cand_kind  = off_dl ? dl_kind : ul_kind;
  assign cand_iter  = off_dl ? dl_iter : ul_iter;
  assign cand_aslot = off_dl ? dl_aslot : ul_aslot;
  assign cand_rsv   = off_rsv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_dl <= 1'b0;
      last_dl <= 1'b0;
      deficit <= 16'd0;
    end else begin
      if (choose_gnt) begin
        turn_dl <= !off_dl;
        last_dl <= off_dl;
      end
      if (sym_stb) begin
        deficit <= cfg_rsv;
      end else if (choose_gnt && choose_rsv) begin
        deficit <= deficit - cand_cost;
      end else if (auto_admm) begin
        deficit <= (deficit > auto_extra) ? deficit - auto_extra : 16'd0;
      end
    end
  end

  mtr_sched_ul #(
      .ANT  (ANT),
      .LAY  (LAY),
      .DL   (0),
      .IDX_W(IDX_W),
      .EL_W (EL_W),
      .SPAN (SPAN)
  ) u_ul (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ul_deadline(cfg_ul_deadline),
      .ten_rst        (ten_rst),
      .ten_in_rst     (ten_in_rst),
      .lead_ok        (lead_ok),
      .time_idx       (time_idx),
      .time_elapsed   (time_elapsed),
      .alloc          (a3_ul_ok),
      .alloc_jid      (head_jid),
      .alloc_mod      (head_mod),
      .alloc_layers   (head_layers),
      .alloc_kind     (head_kind),
      .alloc_iter     (head_iter),
      .alloc_bank     (a1_bank),
      .alloc_tsym     (head_tsym),
      .alloc_slot     (head_slot),
      .alloc_sym      (head_sym),
      .alloc_prb0     (head_prb0),
      .alloc_nprb     (head_nprb),
      .alloc_p1       (head_p1),
      .alloc_bundle   (head_bundle),
      .alloc_addr     (a1_base + a3_offset),
      .alloc_bpv12    (a3_bpv12),
      .table_free     (table_free),
      .rel_req        (ul_rel_req),
      .rel_bank       (ul_rel_bank),
      .rel_gnt        (rel_gnt && !mrel_req),
      .rx_act         (rx_act),
      .rx_slot        (rx_slot),
      .rx_sym         (rx_sym),
      .rx_nvec        (rx_nvec),
      .rx_jid         (rx_jid),
      .rx_next_act    (rx_next_act),
      .rx_next_slot   (rx_next_slot),
      .rx_next_sym    (rx_next_sym),
      .rx_next_nvec   (rx_next_nvec),
      .rx_next_jid    (rx_next_jid),
      .rx_done        (rx_done),
      .rx_status      (rx_status),
      .avail          (avail),
      .egr_room       (egr_room),
      .skip_req       (skip_req),
      .skip_cnt       (skip_cnt),
      .skip_gnt       (skip_gnt),
      .term_req       (term_req),
      .term_jid       (term_jid),
      .term_status    (term_status),
      .term_gnt       (term_gnt),
      .closed         (closed),
      .closed_jid     (closed_jid),
      .closed_status  (closed_status),
      .cand_rdy       (ul_rdy),
      .cand_jid       (ul_jid),
      .cand_mod       (ul_mod),
      .cand_lay       (ul_lay),
      .cand_n         (ul_n),
      .cand_addr      (ul_addr),
      .cand_lastj     (ul_lastj),
      .cand_cost      (ul_cost),
      .cand_kind      (ul_kind),
      .cand_iter      (ul_iter),
      .cand_aslot     (ul_aslot),
      .cand_fresh     (ul_fresh),
      .abort_set      (ul_abort_set),
      .choose_gnt     (choose_gnt && !off_dl),
      .slot_busy      (slot_busy),
      .pf_tready      (pf_tready),
      .slot_rel       (slot_rel),
      .slot_rel_slot  (slot_rel_slot),
      .auto_extra     (auto_extra),
      .pop            (pop),
      .lastj_issued   (lastj_issued),
      .lastj_jid      (lastj_jid),
      .pf_fault       (pf_fault && !last_dl),
      .dm_valid       (dm_valid),
      .dm_bits        (dm_bits),
      .upost_valid    (upost_valid),
      .upost_jid      (upost_jid),
      .upost_status   (upost_status),
      .status_jobs    (status_jobs)
  );

  mtr_sched_ul #(
      .ANT  (ANT),
      .LAY  (LAY),
      .DL   (1),
      .IDX_W(IDX_W),
      .EL_W (EL_W),
      .SPAN (SPAN)
  ) u_dl (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ul_deadline(cfg_ul_deadline),
      .ten_rst        (ten_rst),
      .ten_in_rst     (ten_in_rst),
      .lead_ok        (lead_ok),
      .time_idx       (time_idx),
      .time_elapsed   (time_elapsed),
      .alloc          (a3_dl_ok),
      .alloc_jid      (head_jid),
      .alloc_mod      (head_mod),
      .alloc_layers   (head_layers),
      .alloc_kind     (head_kind),
      .alloc_iter     (head_iter),
      .alloc_bank     (a1_bank),
      .alloc_tsym     (head_tsym),
      .alloc_slot     (head_slot),
      .alloc_sym      (head_sym),
      .alloc_prb0     (head_prb0),
      .alloc_nprb     (head_nprb),
      .alloc_p1       (head_p1),
      .alloc_bundle   (head_bundle),
      .alloc_addr     (a1_base + a3_offset),
      .alloc_bpv12    (11'd0),
      .table_free     (dl_table_free),
      .rel_req        (dl_rel_req),
      .rel_bank       (dl_rel_bank),
      .rel_gnt        (rel_gnt && !mrel_req && !ul_rel_req),
      .rx_act         (lrx_act),
      .rx_slot        (lrx_slot),
      .rx_sym         (lrx_sym),
      .rx_nvec        (lrx_nvec),
      .rx_jid         (lrx_jid),
      .rx_next_act    (lrx_next_act),
      .rx_next_slot   (lrx_next_slot),
      .rx_next_sym    (lrx_next_sym),
      .rx_next_nvec   (lrx_next_nvec),
      .rx_next_jid    (lrx_next_jid),
      .rx_done        (lrx_done),
      .rx_status      (lrx_status),
      .avail          (lavail),
      .egr_room       ({ROOM_W{1'b1}}),
      .skip_req       (lskip_req),
      .skip_cnt       (lskip_cnt),
      .skip_gnt       (lskip_gnt),
      .term_req       (dterm_req),
      .term_jid       (dterm_jid),
      .term_status    (dterm_status),
      .term_gnt       (dterm_gnt),
      .closed         (dclosed),
      .closed_jid     (dclosed_jid),
      .closed_status  (dclosed_status),
      .cand_rdy       (dl_rdy_raw),
      .cand_jid       (dl_jid),
      .cand_mod       (dl_mod),
      .cand_lay       (dl_lay),
      .cand_n         (dl_n),
      .cand_addr      (dl_addr),
      .cand_lastj     (dl_lastj),
      .cand_cost      (dl_cost),
      .cand_kind      (dl_kind),
      .cand_iter      (dl_iter),
      .cand_aslot     (dl_aslot),
      .cand_fresh     (dl_fresh),
      .abort_set      (dl_abort_set),
      .choose_gnt     (choose_gnt && off_dl),
      .slot_busy      (2'b00),
      .pf_tready      (1'b1),
      .slot_rel       (1'b0),
      .slot_rel_slot  (1'b0),
      .auto_extra     (dl_extra_unused),
      .pop            (lpop),
      .lastj_issued   (dl_lastj_issued),
      .lastj_jid      (lastj_jid),
      .pf_fault       (pf_fault && last_dl),
      .dm_valid       (1'b0),
      .dm_bits        (dm_bits),
      .upost_valid    (dpost_valid),
      .upost_jid      (dpost_jid),
      .upost_status   (dpost_status),
      .status_jobs    (dl_jobs)
  );

endmodule
