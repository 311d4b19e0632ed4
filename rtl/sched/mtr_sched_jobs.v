// Tenant side of the scheduler: admission, queues, completion queues, job state and DL skips and terms.

module mtr_sched_jobs #(
    parameter ANT     = 64,
    parameter LAY     = 16,
    parameter TEN     = 4,
    parameter IDX_W   = 12,
    parameter EL_W    = 17,
    parameter SPAN    = 8,
    parameter QE_W    = 96,  // queue entry
    parameter POS_W   = 12,  // antenna ring position
    parameter LPOS_W  = 12,  // layer ring position
    parameter ROOM_W  = 13,
    parameter ID_W    = 2,   // tenant number
    parameter AW      = 13,  // cmem word address
    parameter LAYER_W = 5,
    parameter META_W  = 19,  // op record
    parameter DLQ_W   = 7,   // DL FIFO room
    parameter SLOT_N  = 2    // ADMM slots per tenant
) (
    input wire clk,
    input wire rst_n,
    input wire sym_stb,
    input wire slot_stb,

    // CONFIGURATION
    input wire [TEN-1:0] csr_ten_en,
    input wire [TEN-1:0] csr_ten_rst,
    input wire [TEN-1:0] csr_ten_in_rst,
    input wire [TEN*16-1:0] csr_host_rsv,
    input wire [15:0] csr_host_sym_cycles,
    input wire [TEN*16-1:0] csr_cfg_ul_deadline,
    input wire [TEN*16-1:0] csr_cfg_dl_lead,
    input wire [TEN*8-1:0] csr_host_fbud,
    input wire [TEN*(AW+1)-1:0] csr_host_cmem_base,
    input wire [TEN*(AW+1)-1:0] csr_host_cmem_limit,
    input wire [TEN*9-1:0] csr_cfg_nprb,
    input wire [TEN*2-1:0] csr_cfg_bundle,
    input wire [TEN*4-1:0] csr_cfg_kinds,
    input wire [TEN*8-1:0] csr_cfg_admm_budget,


    // ADMISSION AND COMPLETIONS
    input wire csr_sch_push_valid,
    input wire [ID_W-1:0] csr_sch_push_tenant,
    input wire [95:0] csr_sch_push_desc,
    output wire sch_csr_push_done,
    output wire [3:0] sch_csr_push_err,
    output wire [TEN*5-1:0] queue_count,
    output wire [TEN*5-1:0] cq_alloc_count,
    output wire [TEN*5-1:0] cq_pending,
    input wire [TEN-1:0] csr_sch_cq_pop,
    output wire [TEN*32-1:0] sch_csr_cq_head,
    output wire [TEN*5-1:0] sch_csr_cq_count,
    output wire [TEN-1:0] sch_csr_cnt_admit,
    output wire [TEN-1:0] sch_csr_cnt_done,
    output wire [TEN-1:0] sch_csr_cnt_abort,
    output wire [TEN*32-1:0] sch_csr_status,
    output wire sch_csr_ev_valid,
    output wire [ID_W-1:0] sch_csr_ev_tenant,
    output wire [3:0] sch_csr_ev_src,
    output wire [3:0] sch_csr_ev_code,
    output wire [7:0] sch_csr_ev_tag,
    output wire [15:0] sch_csr_ev_info,

    // SHARED REQUESTS
    output wire [QE_W*TEN-1:0] head_data,
    output wire [TEN-1:0] act_req,
    output wire [TEN-1:0] act_est,
    input wire [TEN-1:0] act_gnt,
    output wire [TEN-1:0] note_req,
    output wire [TEN-1:0] note_cancel,
    output wire [TEN-1:0] note_bank,
    input wire [TEN-1:0] note_gnt,
    output wire [TEN-1:0] rel_req,
    output wire [TEN-1:0] rel_bank,
    input wire [TEN-1:0] rel_gnt,
    output wire [TEN-1:0] skip_req,
    output wire [TEN*POS_W-1:0] skip_cnt,
    input wire [TEN-1:0] skip_gnt,
    output wire [TEN-1:0] term_req,
    output wire [TEN*4-1:0] term_jid,
    output wire [TEN*4-1:0] term_status,
    input wire [TEN-1:0] term_gnt,

    // EST JOB
    output wire [TEN-1:0] sch_gr_est_act,
    output wire [TEN*8-1:0] sch_gr_est_slot,
    output wire [TEN*8-1:0] sch_gr_est_ngroups,
    output wire [TEN*LAYER_W-1:0] sch_gr_est_layers,
    output wire [TEN*4-1:0] sch_gr_est_mask,
    output wire [TEN*2-1:0] sch_gr_est_kind,
    output wire [TEN-1:0] sch_gr_est_bank,
    output wire [TEN*AW-1:0] sch_gr_est_base,
    output wire [TEN*4-1:0] sch_gr_est_jid,
    input wire flt_sch_est_done,
    input wire [ID_W-1:0] flt_sch_est_tenant,
    input wire [3:0] flt_sch_est_jid,
    input wire [7:0] flt_sch_est_nfloor,
    input wire flt_sch_est_fault,

    // BANKS
    input wire cm_sch_claim_ok,
    input wire cm_sch_claim_bank,
    input wire [AW-1:0] cm_sch_claim_base,
    input wire cm_sch_bind_ok,
    input wire cm_sch_bind_bank,
    input wire [AW-1:0] cm_sch_bind_base,
    input wire [1:0] cm_sch_bind_kind,
    input wire [LAYER_W-1:0] cm_sch_bind_layers,
    input wire [3:0] cm_sch_bind_mask,
    input wire [1:0] cm_sch_bind_bundle,
    input wire [8:0] cm_sch_bind_prb0,
    input wire [8:0] cm_sch_bind_nprb,

    // INGRESS AND EGRESS
    output wire [TEN-1:0] sch_io_rx_act,
    output wire [TEN*8-1:0] sch_io_rx_slot,
    output wire [TEN*4-1:0] sch_io_rx_sym,
    output wire [TEN*12-1:0] sch_io_rx_nvec,
    output wire [TEN*4-1:0] sch_io_rx_jid,
    output wire [TEN-1:0] sch_io_rx_next_act,
    output wire [TEN*8-1:0] sch_io_rx_next_slot,
    output wire [TEN*4-1:0] sch_io_rx_next_sym,
    output wire [TEN*12-1:0] sch_io_rx_next_nvec,
    output wire [TEN*4-1:0] sch_io_rx_next_jid,
    input wire [TEN-1:0] io_sch_rx_done,
    input wire [TEN*4-1:0] io_sch_rx_status,
    input wire [TEN*POS_W-1:0] io_sch_avail,
    input wire [TEN*ROOM_W-1:0] io_sch_egr_room,
    output wire [TEN-1:0] sch_io_open,
    output wire [TEN*4-1:0] sch_io_open_jid,
    input wire io_sch_closed_valid,
    input wire [ID_W-1:0] io_sch_closed_tenant,
    input wire [3:0] io_sch_closed_jid,
    input wire [3:0] io_sch_closed_status,

    // ARRAY AND ISSUE
    output wire [TEN-1:0] cand_rdy,
    output wire [TEN-1:0] cand_dl,
    output wire [TEN*4-1:0] cand_jid,
    output wire [TEN*2-1:0] cand_mod,
    output wire [TEN*5-1:0] cand_lay,
    output wire [TEN*3-1:0] cand_n,
    output wire [TEN*AW-1:0] cand_addr,
    output wire [TEN-1:0] cand_lastj,
    output wire [TEN-1:0] cand_rsv,
    output wire [TEN*2-1:0] cand_kind,
    output wire [TEN*4-1:0] cand_iter,
    output wire [TEN-1:0] cand_aslot,
    input wire [TEN-1:0] choose_gnt,
    input wire choose_rsv,
    input wire [TEN*SLOT_N-1:0] adm_sch_slot_busy,
    input wire ap_sch_pf_tready,
    input wire [TEN-1:0] slot_rel,
    input wire [TEN-1:0] slot_rel_slot,
    input wire [TEN-1:0] auto_admm,
    input wire [TEN-1:0] pf_fault_ten,
    input wire sch_io_rd_valid,
    input wire [ID_W-1:0] sch_io_rd_tenant,
    input wire sch_io_lrd_valid,
    input wire [ID_W-1:0] sch_io_lrd_tenant,
    input wire [META_W-1:0] sch_ap_op_meta,
    input wire dm_io_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only tenant, modulation and layers are needed
    input wire [META_W-1:0] dm_io_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [7:0] dl_commit,

    // DOWNLINK
    output wire [TEN-1:0] sch_io_lrx_act,
    output wire [TEN*8-1:0] sch_io_lrx_slot,
    output wire [TEN*4-1:0] sch_io_lrx_sym,
    output wire [TEN*12-1:0] sch_io_lrx_nvec,
    output wire [TEN*4-1:0] sch_io_lrx_jid,
    output wire [TEN-1:0] sch_io_lrx_next_act,
    output wire [TEN*8-1:0] sch_io_lrx_next_slot,
    output wire [TEN*4-1:0] sch_io_lrx_next_sym,
    output wire [TEN*12-1:0] sch_io_lrx_next_nvec,
    output wire [TEN*4-1:0] sch_io_lrx_next_jid,
    input wire [TEN-1:0] io_sch_lrx_done,
    input wire [TEN*4-1:0] io_sch_lrx_status,
    input wire [TEN*LPOS_W-1:0] io_sch_lavail,
    output wire sch_io_lskip_valid,
    output wire [ID_W-1:0] sch_io_lskip_tenant,
    output wire [LPOS_W-1:0] sch_io_lskip_cnt,
    output wire [TEN-1:0] sch_io_dopen,
    output wire [TEN*4-1:0] sch_io_dopen_jid,
    output wire [TEN*8-1:0] sch_io_dopen_slot,
    output wire [TEN*4-1:0] sch_io_dopen_sym,
    output wire sch_io_dterm_valid,
    output wire [ID_W-1:0] sch_io_dterm_tenant,
    output wire [3:0] sch_io_dterm_jid,
    output wire [3:0] sch_io_dterm_status,
    input wire io_sch_dclosed_valid,
    input wire [ID_W-1:0] io_sch_dclosed_tenant,
    input wire [3:0] io_sch_dclosed_jid,
    input wire [3:0] io_sch_dclosed_status,
    input wire [DLQ_W-1:0] io_sch_dlq_room
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam JOB_W = QE_W - 6;

  // TIME
  wire [7:0] time_slot;
  wire [3:0] time_sym;
  wire [IDX_W-1:0] time_idx;
  wire [EL_W-1:0] time_cyc;
  wire [SPAN*EL_W-1:0] time_elapsed;

  mtr_sched_time #(
      .IDX_W(IDX_W),
      .EL_W (EL_W),
      .SPAN (SPAN)
  ) u_time (
      .clk         (clk),
      .rst_n       (rst_n),
      .sym_stb     (sym_stb),
      .slot_stb    (slot_stb),
      .time_slot   (time_slot),
      .time_sym    (time_sym),
      .time_idx    (time_idx),
      .time_cyc    (time_cyc),
      .time_elapsed(time_elapsed)
  );

  // ADMISSION
  wire commit_valid;
  wire [TEN_W-1:0] commit_tenant;
  wire [1:0] commit_type;
  wire [7:0] commit_tag;
  wire [JOB_W-1:0] commit_job;
  wire push_ev_valid;
  wire [TEN_W-1:0] push_ev_tenant;
  wire [3:0] push_ev_code;
  wire [7:0] push_ev_tag;
  wire [15:0] push_ev_info;

  mtr_sched_admit #(
      .ANT  (ANT),
      .LAY  (LAY),
      .TEN  (TEN),
      .IDX_W(IDX_W)
  ) u_admit (
      .clk                (clk),
      .rst_n              (rst_n),
      .push_valid         (csr_sch_push_valid),
      .push_tenant        (csr_sch_push_tenant),
      .push_desc          (csr_sch_push_desc),
      .push_done          (sch_csr_push_done),
      .push_err           (sch_csr_push_err),
      .csr_ten_en         (csr_ten_en),
      .csr_ten_rst        (csr_ten_rst),
      .csr_ten_in_rst     (csr_ten_in_rst),
      .csr_host_rsv       (csr_host_rsv),
      .csr_host_fbud      (csr_host_fbud),
      .csr_host_cmem_base (csr_host_cmem_base),
      .csr_host_cmem_limit(csr_host_cmem_limit),
      .csr_cfg_nprb       (csr_cfg_nprb),
      .csr_cfg_bundle     (csr_cfg_bundle),
      .csr_cfg_kinds      (csr_cfg_kinds),
      .csr_cfg_admm_budget(csr_cfg_admm_budget),
      .csr_cfg_dl_lead    (csr_cfg_dl_lead),
      .csr_host_sym_cycles(csr_host_sym_cycles),
      .sym_stb            (sym_stb),
      .time_slot          (time_slot),
      .time_sym           (time_sym),
      .time_idx           (time_idx),
      .queue_count        (queue_count),
      .cq_count           (cq_alloc_count),
      .commit_valid       (commit_valid),
      .commit_tenant      (commit_tenant),
      .commit_type        (commit_type),
      .commit_tag         (commit_tag),
      .commit_job         (commit_job),
      .ev_valid           (push_ev_valid),
      .ev_tenant          (push_ev_tenant),
      .ev_code            (push_ev_code),
      .ev_tag             (push_ev_tag),
      .ev_info            (push_ev_info)
  );

  wire [  TEN-1:0] cq_ev_req;
  wire [TEN*4-1:0] cq_ev_code;
  wire [TEN*8-1:0] cq_ev_tag;
  wire [TEN*6-1:0] cq_ev_info;
  wire [  TEN-1:0] cq_ev_gnt;


  // SOFT RESET FLAG OF THE STATUS WORD
  reg  [  TEN-1:0] gate_q;  // keeps the reset ports off the status word

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= {TEN{1'b0}};
    end else begin
      gate_q <= csr_ten_rst | csr_ten_in_rst;
    end
  end


  // DEMAPPER OUTPUT BITS
  reg dm_valid;
  reg [TEN_W-1:0] dm_ten;
  reg [10:0] dm_bits;
  wire [4:0] dm_lay = dm_io_meta[OPM_LAY_LSB+:5];
  wire [1:0] dm_mod = dm_io_meta[OPM_MOD_LSB+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_valid <= 1'b0;
    end else begin
      dm_valid <= dm_io_valid;
    end
  end

  always @(posedge clk) begin
    dm_ten  <= dm_io_meta[OPM_TEN_LSB+:TEN_W];
    dm_bits <= {6'd0, dm_lay} * {6'd0, {1'b0, dm_mod} + 3'd1, 1'b0};
  end

  // DL FIFO ROOM
  // A packet opens only with room to spare for the opens of every tenant still in flight.
  wire dlq_open_ok = ({1'b0, io_sch_dlq_room} > TEN[DLQ_AW+1:0]);

  // PER-TENANT QUEUES AND JOBS
  wire [TEN-1:0] head_valid;
  wire [TEN-1:0] head_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // LAY_W bits leave the unit
  wire [TEN*5-1:0] est_layers_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TEN-1:0] status_rx;
  wire [TEN*2-1:0] status_jobs;
  wire [TEN*16-1:0] deficit;
  wire [TEN*4-1:0] alloc_jid;
  wire [TEN*4-1:0] hpost_jid;
  wire [TEN*4-1:0] hpost_status;
  wire [TEN-1:0] hpost_valid;
  wire [TEN*4-1:0] epost_jid;
  wire [TEN*4-1:0] epost_status;
  wire [TEN*8-1:0] epost_info;
  wire [TEN-1:0] epost_valid;
  wire [TEN*4-1:0] upost_jid;
  wire [TEN*4-1:0] upost_status;
  wire [TEN-1:0] upost_valid;
  wire [TEN*4-1:0] dpost_jid;
  wire [TEN*4-1:0] dpost_status;
  wire [TEN-1:0] dpost_valid;
  wire [TEN-1:0] lskip_req;
  wire [TEN*POS_W-1:0] lskip_cnt;
  wire [TEN-1:0] lskip_gnt;
  wire [TEN-1:0] dterm_req;
  wire [TEN*4-1:0] dterm_jid;
  wire [TEN*4-1:0] dterm_status;
  wire [TEN-1:0] dterm_gnt;
  wire [TEN-1:0] admit_pulse;

  genvar t;
  generate
    for (t = 0; t < TEN; t = t + 1) begin : g_ten
      wire [QE_W-1:0] entry_in = {commit_type, alloc_jid[t*4+:4], commit_job};
      wire in_valid_unused;
      // A soft reset in the commit cycle refuses the push, per tenant to keep the gate shallow.
      wire push = commit_valid && (commit_tenant == t) && !csr_ten_rst[t];

      assign admit_pulse[t] = push;

      mtr_fifo #(
          .WIDTH(QE_W),
          .DEPTH(DESCQ_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (csr_ten_rst[t]),
          .in_valid (push),
          .in_ready (in_valid_unused),
          .in_data  (entry_in),
          .out_valid(head_valid[t]),
          .out_ready(head_pop[t]),
          .out_data (head_data[t*QE_W+:QE_W]),
          .count    (queue_count[t*5+:5])
      );

      mtr_sched_cq u_cq (
          .clk          (clk),
          .rst_n        (rst_n),
          .ten_rst      (csr_ten_rst[t]),
          .alloc        (push),
          .alloc_tag    (commit_tag),
          .alloc_type   (commit_type),
          .alloc_jid    (alloc_jid[t*4+:4]),
          .alloc_count  (cq_alloc_count[t*5+:5]),
          .post_a_valid (hpost_valid[t]),
          .post_a_jid   (hpost_jid[t*4+:4]),
          .post_a_status(hpost_status[t*4+:4]),
          .post_b_valid (epost_valid[t]),
          .post_b_jid   (epost_jid[t*4+:4]),
          .post_b_status(epost_status[t*4+:4]),
          .post_b_info  (epost_info[t*8+:8]),
          .post_c_valid (upost_valid[t]),
          .post_c_jid   (upost_jid[t*4+:4]),
          .post_c_status(upost_status[t*4+:4]),
          .post_d_valid (dpost_valid[t]),
          .post_d_jid   (dpost_jid[t*4+:4]),
          .post_d_status(dpost_status[t*4+:4]),
          .pop          (csr_sch_cq_pop[t]),
          .head         (sch_csr_cq_head[t*32+:32]),
          .count        (sch_csr_cq_count[t*5+:5]),
          .ev_req       (cq_ev_req[t]),
          .ev_code      (cq_ev_code[t*4+:4]),
          .ev_tag       (cq_ev_tag[t*8+:8]),
          .ev_info      (cq_ev_info[t*6+:6]),
          .ev_gnt       (cq_ev_gnt[t]),
          .cnt_done     (sch_csr_cnt_done[t]),
          .cnt_abort    (sch_csr_cnt_abort[t]),
          .pending      (cq_pending[t*5+:5])
      );

      mtr_sched_ten #(
          .ANT  (ANT),
          .LAY  (LAY),
          .IDX_W(IDX_W),
          .EL_W (EL_W),
          .SPAN (SPAN)
      ) u_ten (
          .clk(clk),
          .rst_n(rst_n),
          .cfg_ul_deadline(csr_cfg_ul_deadline[t*16+:16]),
          .cfg_dl_lead(csr_cfg_dl_lead[t*16+:16]),
          .cfg_rsv(csr_host_rsv[t*16+:16]),
          .host_sym_cycles(csr_host_sym_cycles),
          .ten_rst(csr_ten_rst[t]),
          .ten_in_rst(csr_ten_in_rst[t]),
          .sym_stb(sym_stb),
          .time_idx(time_idx),
          .time_cyc(time_cyc),
          .time_elapsed(time_elapsed),
          .head_valid(head_valid[t]),
          .head_entry(head_data[t*QE_W+:QE_W]),
          .head_pop(head_pop[t]),
          .act_req(act_req[t]),
          .act_est(act_est[t]),
          .act_gnt(act_gnt[t]),
          .claim_ok(cm_sch_claim_ok),
          .claim_bank(cm_sch_claim_bank),
          .claim_base(cm_sch_claim_base),
          .bind_ok(cm_sch_bind_ok),
          .bind_bank(cm_sch_bind_bank),
          .bind_base(cm_sch_bind_base),
          .bind_kind(cm_sch_bind_kind),
          .bind_layers({{(5 - LAY_W) {1'b0}}, cm_sch_bind_layers}),
          .bind_mask(cm_sch_bind_mask),
          .bind_bundle(cm_sch_bind_bundle),
          .bind_prb0(cm_sch_bind_prb0),
          .bind_nprb(cm_sch_bind_nprb),
          .est_act(sch_gr_est_act[t]),
          .est_slot(sch_gr_est_slot[t*8+:8]),
          .est_ngroups(sch_gr_est_ngroups[t*8+:8]),
          .est_layers(est_layers_full[t*5+:5]),
          .est_mask(sch_gr_est_mask[t*4+:4]),
          .est_kind(sch_gr_est_kind[t*2+:2]),
          .est_bank(sch_gr_est_bank[t]),
          .est_base(sch_gr_est_base[t*CMEM_AW+:CMEM_AW]),
          .est_jid(sch_gr_est_jid[t*4+:4]),
          .est_done(flt_sch_est_done && (flt_sch_est_tenant == t)),
          .est_done_jid(flt_sch_est_jid),
          .est_done_nfloor(flt_sch_est_nfloor),
          .est_done_fault(flt_sch_est_fault),
          .note_req(note_req[t]),
          .note_cancel(note_cancel[t]),
          .note_bank(note_bank[t]),
          .note_gnt(note_gnt[t]),
          .rel_req(rel_req[t]),
          .rel_bank(rel_bank[t]),
          .rel_gnt(rel_gnt[t]),
          .rx_act(sch_io_rx_act[t]),
          .rx_slot(sch_io_rx_slot[t*8+:8]),
          .rx_sym(sch_io_rx_sym[t*4+:4]),
          .rx_nvec(sch_io_rx_nvec[t*12+:12]),
          .rx_jid(sch_io_rx_jid[t*4+:4]),
          .rx_next_act(sch_io_rx_next_act[t]),
          .rx_next_slot(sch_io_rx_next_slot[t*8+:8]),
          .rx_next_sym(sch_io_rx_next_sym[t*4+:4]),
          .rx_next_nvec(sch_io_rx_next_nvec[t*12+:12]),
          .rx_next_jid(sch_io_rx_next_jid[t*4+:4]),
          .rx_done(io_sch_rx_done[t]),
          .rx_status(io_sch_rx_status[t*4+:4]),
          .avail(io_sch_avail[t*POS_W+:POS_W]),
          .egr_room(io_sch_egr_room[t*ROOM_W+:ROOM_W]),
          .open(sch_io_open[t]),
          .open_jid(sch_io_open_jid[t*4+:4]),
          .skip_req(skip_req[t]),
          .skip_cnt(skip_cnt[t*POS_W+:POS_W]),
          .skip_gnt(skip_gnt[t]),
          .term_req(term_req[t]),
          .term_jid(term_jid[t*4+:4]),
          .term_status(term_status[t*4+:4]),
          .term_gnt(term_gnt[t]),
          .closed(io_sch_closed_valid && (io_sch_closed_tenant == t)),
          .closed_jid(io_sch_closed_jid),
          .closed_status(io_sch_closed_status),
          .cand_rdy(cand_rdy[t]),
          .cand_dl(cand_dl[t]),
          .cand_jid(cand_jid[t*4+:4]),
          .cand_mod(cand_mod[t*2+:2]),
          .cand_lay(cand_lay[t*5+:5]),
          .cand_n(cand_n[t*3+:3]),
          .cand_addr(cand_addr[t*CMEM_AW+:CMEM_AW]),
          .cand_lastj(cand_lastj[t]),
          .cand_rsv(cand_rsv[t]),
          .cand_kind(cand_kind[t*2+:2]),
          .cand_iter(cand_iter[t*4+:4]),
          .cand_aslot(cand_aslot[t]),
          .choose_gnt(choose_gnt[t]),
          .choose_rsv(choose_rsv),
          .slot_busy(adm_sch_slot_busy[t*ASLOTS+:2]),
          .pf_tready(ap_sch_pf_tready),
          .slot_rel(slot_rel[t]),
          .slot_rel_slot(slot_rel_slot[t]),
          .auto_admm(auto_admm[t]),
          .pop(sch_io_rd_valid && (sch_io_rd_tenant == t)),
          .lastj_issued(sch_io_rd_valid && sch_ap_op_meta[OPM_LASTJ_BIT] && (sch_io_rd_tenant == t)),
          .dl_lastj_issued(sch_io_lrd_valid && sch_ap_op_meta[OPM_LASTJ_BIT] && (sch_io_lrd_tenant == t)),
          .lpop(sch_io_lrd_valid && (sch_io_lrd_tenant == t)),
          .lastj_jid(sch_ap_op_meta[OPM_JID_LSB+:4]),
          .pf_fault(pf_fault_ten[t]),
          .dm_valid(dm_valid && (dm_ten == t)),
          .dm_bits(dm_bits),
          .hpost_valid(hpost_valid[t]),
          .hpost_jid(hpost_jid[t*4+:4]),
          .hpost_status(hpost_status[t*4+:4]),
          .epost_valid(epost_valid[t]),
          .epost_jid(epost_jid[t*4+:4]),
          .epost_status(epost_status[t*4+:4]),
          .epost_info(epost_info[t*8+:8]),
          .upost_valid(upost_valid[t]),
          .upost_jid(upost_jid[t*4+:4]),
          .upost_status(upost_status[t*4+:4]),
          .dpost_valid(dpost_valid[t]),
          .dpost_jid(dpost_jid[t*4+:4]),
          .dpost_status(dpost_status[t*4+:4]),
          .lrx_act(sch_io_lrx_act[t]),
          .lrx_slot(sch_io_lrx_slot[t*8+:8]),
          .lrx_sym(sch_io_lrx_sym[t*4+:4]),
          .lrx_nvec(sch_io_lrx_nvec[t*12+:12]),
          .lrx_jid(sch_io_lrx_jid[t*4+:4]),
          .lrx_next_act(sch_io_lrx_next_act[t]),
          .lrx_next_slot(sch_io_lrx_next_slot[t*8+:8]),
          .lrx_next_sym(sch_io_lrx_next_sym[t*4+:4]),
          .lrx_next_nvec(sch_io_lrx_next_nvec[t*12+:12]),
          .lrx_next_jid(sch_io_lrx_next_jid[t*4+:4]),
          .lrx_done(io_sch_lrx_done[t]),
          .lrx_status(io_sch_lrx_status[t*4+:4]),
          .lavail({{(POS_W - LPOS_W) {1'b0}}, io_sch_lavail[t*LPOS_W+:LPOS_W]}),
          .dopen(sch_io_dopen[t]),
          .dopen_jid(sch_io_dopen_jid[t*4+:4]),
          .dopen_slot(sch_io_dopen_slot[t*8+:8]),
          .dopen_sym(sch_io_dopen_sym[t*4+:4]),
          .dlq_open_ok(dlq_open_ok),
          .dlq_room(io_sch_dlq_room),
          .dl_commit(dl_commit),
          .lskip_req(lskip_req[t]),
          .lskip_cnt(lskip_cnt[t*POS_W+:POS_W]),
          .lskip_gnt(lskip_gnt[t]),
          .dterm_req(dterm_req[t]),
          .dterm_jid(dterm_jid[t*4+:4]),
          .dterm_status(dterm_status[t*4+:4]),
          .dterm_gnt(dterm_gnt[t]),
          .dclosed(io_sch_dclosed_valid && (io_sch_dclosed_tenant == t)),
          .dclosed_jid(io_sch_dclosed_jid),
          .dclosed_status(io_sch_dclosed_status),
          .status_rx(status_rx[t]),
          .status_jobs(status_jobs[t*2+:2]),
          .deficit(deficit[t*16+:16])
      );

      assign sch_gr_est_layers[t*LAY_W+:LAY_W] = est_layers_full[t*5+:LAY_W];
      assign sch_csr_status[t*32+:32] = {
        deficit[t*16+:16],
        1'b0,
        gate_q[t],
        status_jobs[t*2+:2],
        status_rx[t],
        sch_gr_est_act[t],
        cq_alloc_count[t*5+:5],
        queue_count[t*5+:5]
      };
    end
  endgenerate

  assign sch_csr_cnt_admit = admit_pulse;

  // DL SKIPS AND TERMS
  mtr_sched_rr #(
      .N(TEN)
  ) u_lskip_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (lskip_req),
      .advance(1'b1),
      .gnt    (lskip_gnt)
  );

  mtr_sched_rr #(
      .N(TEN)
  ) u_dterm_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (dterm_req),
      .advance(1'b1),
      .gnt    (dterm_gnt)
  );

  reg [TEN_W-1:0] lskip_ten;
  reg [TEN_W-1:0] dterm_ten;
  integer k;
  always @* begin
    lskip_ten = {TEN_W{1'b0}};
    dterm_ten = {TEN_W{1'b0}};
    for (k = 0; k < TEN; k = k + 1) begin
      if (lskip_gnt[k]) lskip_ten = k[TEN_W-1:0];
      if (dterm_gnt[k]) dterm_ten = k[TEN_W-1:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the layer ring is narrower than the antenna ring
  wire [POS_W-1:0] lskip_pick = lskip_cnt[lskip_ten*POS_W+:POS_W];
  /* verilator lint_on UNUSEDSIGNAL */
  assign sch_io_lskip_valid  = (lskip_gnt != {TEN{1'b0}});
  assign sch_io_lskip_tenant = lskip_ten;
  assign sch_io_lskip_cnt    = lskip_pick[LPOS_W-1:0];
  assign sch_io_dterm_valid  = (dterm_gnt != {TEN{1'b0}});
  assign sch_io_dterm_tenant = dterm_ten;
  assign sch_io_dterm_jid    = dterm_jid[dterm_ten*4+:4];
  assign sch_io_dterm_status = dterm_status[dterm_ten*4+:4];

  // EVENTS
  mtr_sched_ev #(
      .TEN(TEN)
  ) u_ev (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_ev_valid    (push_ev_valid),
      .push_ev_tenant   (push_ev_tenant),
      .push_ev_code     (push_ev_code),
      .push_ev_tag      (push_ev_tag),
      .push_ev_info     (push_ev_info),
      .cq_ev_req        (cq_ev_req),
      .cq_ev_code       (cq_ev_code),
      .cq_ev_tag        (cq_ev_tag),
      .cq_ev_info       (cq_ev_info),
      .cq_ev_gnt        (cq_ev_gnt),
      .sch_csr_ev_valid (sch_csr_ev_valid),
      .sch_csr_ev_tenant(sch_csr_ev_tenant),
      .sch_csr_ev_src   (sch_csr_ev_src),
      .sch_csr_ev_code  (sch_csr_ev_code),
      .sch_csr_ev_tag   (sch_csr_ev_tag),
      .sch_csr_ev_info  (sch_csr_ev_info)
  );

endmodule
