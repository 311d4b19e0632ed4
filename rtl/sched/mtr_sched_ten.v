// Job state of one tenant: head activation, EST job, UL jobs, deadlines and batch candidate.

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
    head_type,
    head_jid,
    head_tsym,
    head_bidx,
    head_slot,
    head_sym,
    head_prb0,
    head_nprb,
    head_p1,
    head_mask,
    head_layers,
    head_kind,
    head_mod,
    head_iter,
    head_bundle,
    head_ngroups,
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
    choose_gnt,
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
    status_rx,
    status_jobs,
    deficit
);

  `include "mtr_defs.vh"

  localparam AW = $clog2(8 * ANT * LAY);
  localparam POS_W = 12;
  localparam ROOM_W = 13;
  localparam REC_WORDS = 3 * ANT / 8 + 1;
  localparam SLOT_WORDS = (3 * LAY + 7) / 8;
  localparam P_MMSE = REC_WORDS + 1;
  localparam P_ADMM = P_MMSE + SLOT_WORDS;
  localparam EGR_SLACK = 8;
  localparam DEBT_W = 20;
  localparam SPAN_W = $clog2(SPAN);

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
  input wire [1:0] head_type;
  input wire [3:0] head_jid;
  input wire [IDX_W-1:0] head_tsym;
  input wire [IDX_W-1:0] head_bidx;
  input wire [7:0] head_slot;
  input wire [3:0] head_sym;
  input wire [8:0] head_prb0;
  input wire [8:0] head_nprb;
  input wire [8:0] head_p1;
  input wire [3:0] head_mask;
  input wire [4:0] head_layers;
  input wire [1:0] head_kind;
  input wire [1:0] head_mod;
  input wire [3:0] head_iter;
  input wire [1:0] head_bundle;
  input wire [7:0] head_ngroups;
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
  input wire choose_gnt;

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
  output reg upost_valid;
  output reg [3:0] upost_jid;
  output reg [3:0] upost_status;

  // STATUS
  output wire status_rx;
  output wire [1:0] status_jobs;
  output reg [15:0] deficit;


  // LEAD POINT AND DEADLINE TESTS
  reg lead_ok;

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

  // UL JOB TABLE
  reg               old;  // index of the older entry
  reg  [       1:0] job_valid;
  reg  [       1:0] job_rx;
  reg  [       1:0] job_rx_fin;
  reg  [       1:0] job_rxd;
  reg  [       1:0] job_abt;
  reg  [       1:0] job_term;
  reg  [       1:0] job_lasti;
  reg  [       1:0] job_closed;
  reg  [       1:0] job_rel;
  reg  [       1:0] job_zombie;
  reg  [       1:0] job_wdone;
  reg  [       1:0] job_late;
  reg  [       3:0] job_tstat                        [0:1];
  reg  [       3:0] job_jid                          [0:1];
  reg  [       1:0] job_mod                          [0:1];
  reg  [       4:0] job_lay                          [0:1];
  reg  [       1:0] job_kind                         [0:1];
  reg  [       3:0] job_iter                         [0:1];
  reg               job_bank                         [0:1];
  reg  [ IDX_W-1:0] job_tsym                         [0:1];
  reg  [       7:0] job_slot                         [0:1];
  reg  [       3:0] job_sym                          [0:1];
  reg  [       8:0] job_p1                           [0:1];
  reg  [       1:0] job_bundle                       [0:1];
  reg  [       8:0] job_cur                          [0:1];
  reg  [    AW-1:0] job_addr                         [0:1];
  reg  [      10:0] job_bpv12                        [0:1];
  reg  [ POS_W-1:0] job_total                        [0:1];
  reg  [ POS_W-1:0] job_taken                        [0:1];
  reg  [ POS_W-1:0] job_start                        [0:1];

  // RING ACCOUNTING
  reg  [ POS_W-1:0] cons_pos;
  reg  [ POS_W-1:0] resv;
  reg  [DEBT_W-1:0] debt;
  reg               last_e;
  reg  [       5:0] last_v;
  reg  [      12:0] last_bits;
  wire [ POS_W-1:0] wr_pos = avail + cons_pos;
  wire [ POS_W-1:0] free_vec = avail - resv;

  wire [       1:0] job_left;
  genvar ge;
  generate
    for (ge = 0; ge < 2; ge = ge + 1) begin : g_left
      assign job_left[ge] = job_valid[ge] && !(job_rxd[ge] && (job_taken[ge] == job_total[ge]));
    end
  endgenerate

  wire       ij = job_left[old] ? old : !old;
  wire       ij_valid = job_left[ij];
  wire       in_reset = ten_rst || ten_in_rst;

  // BATCH CANDIDATE FROM THE ISSUE JOB
  wire [4:0] bundle_mask = (5'd2 << job_bundle[ij]) - 1'b1;
  wire [4:0] left_group = bundle_mask - (job_cur[ij][4:0] & bundle_mask) + 1'b1;
  wire [9:0] left_job = {1'b0, job_p1[ij]} - {1'b0, job_cur[ij]} + 1'b1;
  wire [4:0] n_group = (left_group < 5'd4) ? left_group : 5'd4;
  wire [2:0] n_batch = ({5'd0, n_group} < left_job) ? n_group[2:0] : left_job[2:0];
  wire       batch_new_group = ({2'd0, n_batch} == left_group);
  wire       cand_live = ij_valid && !job_wdone[ij] && !job_abt[ij] && !in_reset;
  wire [5:0] batch_v = {n_batch, 3'd0} + {1'b0, n_batch, 2'd0};

  assign cand_jid   = job_jid[ij];
  assign cand_mod   = job_mod[ij];
  assign cand_lay   = job_lay[ij];
  assign cand_n     = n_batch;
  assign cand_addr  = job_addr[ij];
  assign cand_lastj = ({7'd0, n_batch} == left_job);

  // READINESS PIPELINE
  wire disturb = choose_gnt || pf_fault || in_reset;
  reg rd1_valid;
  reg [5:0] rd1_v;
  reg [12:0] rd1_bits;
  reg [15:0] rd1_cost;
  reg rd2_valid;
  reg rd2_avail_ok;
  reg [DEBT_W-10:0] rd2_need;  // beats
  reg [15:0] rd2_cost;
  reg [12:0] rd2_bits;
  reg rd3_valid;
  reg [15:0] rd3_cost;
  reg [12:0] rd3_bits;

  wire [10:0] bpv12 = job_bpv12[ij];
  wire [      12:0] bits_comb = (n_batch == 3'd1) ? {2'd0, bpv12} : (n_batch == 3'd2) ? {1'b0, bpv12, 1'b0} :
      (n_batch == 3'd3) ? ({2'd0, bpv12} + {1'b0, bpv12, 1'b0}) : {bpv12, 2'b00};
  wire batch_admm = (job_kind[ij] == KIND_ADMM);
  wire [6:0] batch_pf = batch_admm ? P_ADMM[6:0] : P_MMSE[6:0];
  wire [6:0] batch_busy = ({1'b0, batch_v} > batch_pf) ? {1'b0, batch_v} : batch_pf;
  wire [6:0] batch_tile = batch_admm ? 7'd12 * {3'd0, job_iter[ij]} : 7'd0;
  /* verilator lint_off UNUSEDSIGNAL */  // bits below one beat are covered by the slack
  wire [DEBT_W-1:0] need_bits = debt + {7'd0, rd1_bits};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROOM_W+1:0] room_need = {3'd0, rd2_need} + EGR_SLACK[ROOM_W+1:0];

  assign cand_rdy = rd3_valid && cand_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd1_valid <= 1'b0;
      rd2_valid <= 1'b0;
      rd3_valid <= 1'b0;
    end else begin
      rd1_valid <= cand_live && !disturb;
      rd2_valid <= rd1_valid && !disturb;
      rd3_valid <= rd2_valid && rd2_avail_ok && (room_need <= {2'd0, egr_room}) && !disturb;
    end
  end

  always @(posedge clk) begin
    rd1_v        <= batch_v;
    rd1_bits     <= bits_comb;
    rd1_cost     <= {9'd0, batch_busy} + {9'd0, batch_tile};
    rd2_avail_ok <= !free_vec[POS_W-1] && (free_vec >= {6'd0, rd1_v});
    rd2_need     <= need_bits[DEBT_W-1:9];
    rd2_cost     <= rd1_cost;
    rd2_bits     <= rd1_bits;
    rd3_cost     <= rd2_cost;
    rd3_bits     <= rd2_bits;
  end

  // ACTIVATION PIPELINE
  wire alloc_e = job_valid[0] ? 1'b1 : 1'b0;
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
  wire [10:0] mod_scale = {5'd0, head_mod + 2'd1, 4'd0} + {6'd0, head_mod + 2'd1, 3'd0};  // 24 (mod + 1)
  wire a3_ul_ok = a3_valid && !act_est && (a3_status == ST_OK);
  wire a3_est_ok = a3_valid && act_est && (a3_status == ST_OK);
  wire a3_fail = a3_valid && (a3_status != ST_OK) && !act_est;

  // HEAD CONDITIONS
  reg [1:0] settle;
  reg head_late;
  reg head_bind;
  reg busy;
  reg est_late;
  wire est_slot_hold = est_act && !(est_slot - head_slot > 8'd127);
  wire table_free = !(job_valid[0] && job_valid[1]);
  wire rx_busy = (job_rx != 2'd0) || (job_rx_fin != 2'd0);
  reg head_seen;  // flags below were computed from this head
  wire head_idle = head_valid && head_seen && !busy && !act_gnt && (settle == 2'd0) && !in_reset;
  wire head_abort = head_idle && head_late;
  wire want_est = (head_type == JOB_EST) && !est_act && !note_req;
  wire       want_ul = (head_type == JOB_UL) && head_bind && table_free && !rx_busy &&
      !est_slot_hold && !note_req && (egr_room != {ROOM_W{1'b0}});

  assign act_req = head_idle && !head_late && (want_est || want_ul);
  assign act_est = (head_type == JOB_EST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_ok   <= 1'b0;
      head_seen <= 1'b0;
      head_late <= 1'b0;
      head_bind <= 1'b0;
      est_late  <= 1'b0;
      job_late  <= 2'd0;
    end else begin
      lead_ok   <= ({1'b0, time_cyc} + {{(EL_W - 15) {1'b0}}, cfg_dl_lead}) >=
          {{(EL_W - 15) {1'b0}}, host_sym_cycles};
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
      // A new entry is checked from the cycle after its fields are written.
      job_late <= {
        ul_late(
            time_idx, job_tsym[1], time_elapsed, cfg_ul_deadline
        ) && job_valid[1] && !(a3_ul_ok && alloc_e),
        ul_late(
            time_idx, job_tsym[0], time_elapsed, cfg_ul_deadline
        ) && job_valid[0] && !(a3_ul_ok && !alloc_e)
      };
    end
  end

  assign head_pop = head_abort || a3_ul_ok || a3_est_ok || a3_fail;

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

  // UL JOB EVENTS
  wire [1:0] closed_hit;
  wire [1:0] lasti_hit;
  wire [1:0] term_ok;
  generate
    for (ge = 0; ge < 2; ge = ge + 1) begin : g_hit
      assign closed_hit[ge] = closed && !in_reset && job_valid[ge] && !job_zombie[ge] &&
          !job_closed[ge] && (job_jid[ge] == closed_jid);
      assign lasti_hit[ge] = lastj_issued && job_valid[ge] && (job_jid[ge] == lastj_jid);
      // io only honours a term for the tenant's oldest open packet.
      assign term_ok[ge] = job_term[ge] && !job_closed[ge] &&
          ((ge == old) || !job_valid[old] || job_closed[old]);
    end
  endgenerate

  wire term_pick = term_ok[old] ? old : !old;
  assign term_req    = (term_ok != 2'd0) && !in_reset;
  assign term_jid    = job_jid[term_pick];
  assign term_status = job_tstat[term_pick];

  wire rel_pick = job_rel[old] ? old : !old;
  assign rel_req  = mrel_req || (job_rel != 2'd0);
  assign rel_bank = mrel_req ? mrel_bank : job_bank[rel_pick];

  // Skip only behind the tenant's last reserved vector, so a pop never meets a skip.
  wire [POS_W-1:0] job_rest = job_total[ij] - job_taken[ij];
  wire [POS_W-1:0] skip_room = (job_rxd[ij] && (job_rest < avail)) ? job_rest : avail;
  assign skip_req = ij_valid && job_abt[ij] && (resv == {POS_W{1'b0}}) && !pop &&
      (skip_room != {POS_W{1'b0}}) && !in_reset;
  assign skip_cnt = skip_room;

  wire rx_e = job_rx[1];
  assign rx_act = (job_rx != 2'd0);
  assign rx_slot = job_slot[rx_e];
  assign rx_sym = job_sym[rx_e];
  assign rx_nvec = job_total[rx_e];
  assign rx_jid = job_jid[rx_e];

  assign status_rx = rx_act;
  assign status_jobs = {1'b0, job_valid[0]} + {1'b0, job_valid[1]};

  integer e;
  reg [3:0] abort_status[0:1];
  reg [1:0] abort_now;

  // ABORT CAUSES
  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      abort_now[e]    = job_late[e] && !job_lasti[e];
      abort_status[e] = ST_DEADLINE;
      if (rx_done && job_rx[e] && (rx_status != ST_OK)) begin
        abort_now[e]    = 1'b1;
        abort_status[e] = rx_status;
      end
      if (pf_fault && (last_e == e[0])) begin
        abort_now[e]    = 1'b1;
        abort_status[e] = ST_PARTITION;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old         <= 1'b0;
      job_valid   <= 2'd0;
      job_rx      <= 2'd0;
      job_rx_fin  <= 2'd0;
      job_rxd     <= 2'd0;
      job_abt     <= 2'd0;
      job_term    <= 2'd0;
      job_lasti   <= 2'd0;
      job_closed  <= 2'd0;
      job_rel     <= 2'd0;
      job_zombie  <= 2'd0;
      job_wdone   <= 2'd0;
      open        <= 1'b0;
      upost_valid <= 1'b0;
      for (e = 0; e < 2; e = e + 1) begin
        job_tstat[e] <= 4'd0;
        job_total[e] <= {POS_W{1'b0}};
        job_taken[e] <= {POS_W{1'b0}};
      end
    end else begin
      open        <= a3_ul_ok;
      upost_valid <= (closed_hit != 2'd0);
      for (e = 0; e < 2; e = e + 1) begin
        if (ten_rst && job_valid[e] && !job_zombie[e]) begin
          job_zombie[e] <= 1'b1;
          job_rel[e]    <= !job_closed[e] || job_rel[e];
          job_rx[e]     <= 1'b0;
          job_rx_fin[e] <= 1'b0;
          job_term[e]   <= 1'b0;
        end else if (a3_ul_ok && (alloc_e == e[0])) begin
          job_valid[e]  <= 1'b1;
          job_rx[e]     <= 1'b1;
          job_rx_fin[e] <= 1'b0;
          job_rxd[e]    <= 1'b0;
          job_abt[e]    <= 1'b0;
          job_term[e]   <= 1'b0;
          job_lasti[e]  <= 1'b0;
          job_closed[e] <= 1'b0;
          job_rel[e]    <= 1'b0;
          job_zombie[e] <= 1'b0;
          job_wdone[e]  <= 1'b0;
          job_total[e]  <= {head_nprb, 3'd0} + {1'b0, head_nprb, 2'd0};
          job_taken[e]  <= {POS_W{1'b0}};
          if (!job_valid[!e[0]]) begin
            old <= e[0];
          end
        end else if (job_valid[e]) begin
          // receive end
          if (rx_done && job_rx[e]) begin
            job_rx[e]  <= 1'b0;
            job_rxd[e] <= 1'b1;
            if (rx_status != ST_OK) begin
              job_total[e] <= wr_pos - job_start[e];
            end
          end else if (job_rx_fin[e]) begin
            job_rx_fin[e] <= 1'b0;
            job_rxd[e]    <= 1'b1;
            job_total[e]  <= wr_pos - job_start[e];
          end
          if (abort_now[e] && !job_abt[e] && !job_closed[e] && !closed_hit[e] && !job_zombie[e]) begin
            job_abt[e]   <= 1'b1;
            job_term[e]  <= 1'b1;
            job_tstat[e] <= abort_status[e];
            // The abort ends the receive at once, mtr_io discards the rest of the symbol.
            if (job_rx[e] && !(rx_done && job_rx[e])) begin
              job_rx[e]     <= 1'b0;
              job_rx_fin[e] <= 1'b1;
            end
          end
          // batch choice, skip and fault give-back
          if (choose_gnt && (ij == e[0])) begin
            job_taken[e] <= job_taken[e] + {6'd0, batch_v};
            if (cand_lastj) begin
              job_wdone[e] <= 1'b1;
            end
          end else if (skip_gnt && (ij == e[0])) begin
            job_taken[e] <= job_taken[e] + skip_cnt;
          end else if (pf_fault && (last_e == e[0])) begin
            job_taken[e] <= job_taken[e] - {6'd0, last_v};
          end
          if (lasti_hit[e]) begin
            job_lasti[e] <= 1'b1;
          end
          if (term_gnt && (term_pick == e[0])) begin
            job_term[e] <= 1'b0;
          end
          if (closed_hit[e]) begin
            job_closed[e] <= 1'b1;
            job_term[e]   <= 1'b0;
            job_rel[e]    <= 1'b1;
          end else if (rel_gnt && !mrel_req && (rel_pick == e[0])) begin
            job_rel[e] <= 1'b0;
          end
          // retire
          if (job_zombie[e] && !job_rel[e]) begin
            job_valid[e]  <= 1'b0;
            job_zombie[e] <= 1'b0;
            if (old == e[0]) begin
              old <= !e[0];
            end
          end else if (job_closed[e] && !job_rel[e] && job_rxd[e] && (job_taken[e] == job_total[e])) begin
            job_valid[e] <= 1'b0;
            if (old == e[0]) begin
              old <= !e[0];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (a3_ul_ok) begin
      job_jid[alloc_e]    <= head_jid;
      job_mod[alloc_e]    <= head_mod;
      job_lay[alloc_e]    <= head_layers;
      job_kind[alloc_e]   <= head_kind;
      job_iter[alloc_e]   <= head_iter;
      job_bank[alloc_e]   <= a1_bank;
      job_tsym[alloc_e]   <= head_tsym;
      job_slot[alloc_e]   <= head_slot;
      job_sym[alloc_e]    <= head_sym;
      job_p1[alloc_e]     <= head_p1;
      job_bundle[alloc_e] <= head_bundle;
      job_cur[alloc_e]    <= head_prb0;
      job_addr[alloc_e]   <= a1_base + a3_offset;
      job_bpv12[alloc_e]  <= a3_bpv12;
      job_start[alloc_e]  <= wr_pos;
    end
    if (choose_gnt) begin
      job_cur[ij] <= job_cur[ij] + {6'd0, n_batch};
      if (batch_new_group) begin
        job_addr[ij] <= job_addr[ij] + REC_WORDS[AW-1:0];
      end
    end
    open_jid     <= head_jid;
    upost_jid    <= closed_jid;
    upost_status <= closed_status;
  end

  // RING, EGRESS AND DEFICIT
  wire [DEBT_W-1:0] debt_add = choose_gnt ? {7'd0, rd3_bits} : {DEBT_W{1'b0}};
  wire [DEBT_W-1:0] debt_sub = (dm_valid ? {9'd0, dm_bits} : {DEBT_W{1'b0}}) +
      (pf_fault ? {7'd0, last_bits} : {DEBT_W{1'b0}});
  wire [DEBT_W:0] debt_next = {1'b0, debt} + {1'b0, debt_add} - {1'b0, debt_sub};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_pos  <= {POS_W{1'b0}};
      resv      <= {POS_W{1'b0}};
      debt      <= {DEBT_W{1'b0}};
      deficit   <= 16'd0;
      last_e    <= 1'b0;
      last_v    <= 6'd0;
      last_bits <= 13'd0;
    end else begin
      cons_pos <= cons_pos + {{(POS_W - 1) {1'b0}}, pop} + (skip_gnt ? skip_cnt : {POS_W{1'b0}});
      if (ten_rst) begin
        resv <= {POS_W{1'b0}};
        debt <= {DEBT_W{1'b0}};
      end else begin
        resv <= resv + (choose_gnt ? {6'd0, batch_v} : {POS_W{1'b0}}) - {{(POS_W - 1) {1'b0}}, pop} -
            (pf_fault ? {6'd0, last_v} : {POS_W{1'b0}});
        // Ops of a reset tenant may still pass the demapper, so the debt stops at zero.
        debt <= debt_next[DEBT_W] ? {DEBT_W{1'b0}} : debt_next[DEBT_W-1:0];
      end
      if (sym_stb) begin
        deficit <= cfg_rsv;
      end else if (choose_gnt) begin
        deficit <= (deficit > rd3_cost) ? deficit - rd3_cost : 16'd0;
      end
      if (choose_gnt) begin
        last_e    <= ij;
        last_v    <= batch_v;
        last_bits <= rd3_bits;
      end
    end
  end

endmodule
