// Tenant side of the scheduler: admission, queues, completion queues, job state and DL skips and terms.

module mtr_sched_jobs #(
    parameter ANT         = 64,
    parameter LAY         = 16,
    parameter TEN         = 4,
    parameter IDX_W       = 12,
    parameter EL_W        = 17,
    parameter SPAN        = 8,
    parameter QE_W        = 136,  // queue entry
    parameter POS_W       = 12,   // antenna ring position
    parameter LPOS_W      = 12,   // layer ring position
    parameter ROOM_W      = 13,
    parameter QUEUE_DEPTH = 16,   // descriptor queue entries
    parameter CQ_DEPTH    = 16,   // completion queue entries
    parameter SYMS        = 14,   // symbol strobes per slot
    parameter ID_W        = 2,    // tenant number
    parameter AW          = 13,   // cmem word address
    parameter LAYER_W     = 5,
    parameter META_W      = 19,   // op record
    parameter DLQ_W       = 7,    // DL FIFO room
    parameter SLOT_N      = 2     // ADMM slots per tenant
) (
    clk,
    rst_n,
    sym_stb,
    slot_stb,
    csr_ten_en,
    csr_ten_rst,
    csr_ten_in_rst,
    csr_host_rsv,
    csr_host_sym_cycles,
    csr_cfg_ul_deadline,
    csr_cfg_dl_lead,
    csr_host_fbud,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_cfg_nprb,
    csr_cfg_bundle,
    csr_cfg_kinds,
    csr_cfg_admm_budget,
    csr_sch_push_valid,
    csr_sch_push_tenant,
    csr_sch_push_desc,
    sch_csr_push_done,
    sch_csr_push_err,
    queue_count,
    cq_alloc_count,
    cq_pending,
    csr_sch_cq_pop,
    sch_csr_cq_head,
    sch_csr_cq_count,
    sch_csr_cnt_admit,
    sch_csr_cnt_done,
    sch_csr_cnt_abort,
    sch_csr_status,
    sch_csr_ev_valid,
    sch_csr_ev_tenant,
    sch_csr_ev_src,
    sch_csr_ev_code,
    sch_csr_ev_tag,
    sch_csr_ev_info,
    head_data,
    act_req,
    act_est,
    act_gnt,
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
    sch_gr_est_act,
    sch_gr_est_slot,
    sch_gr_est_ngroups,
    sch_gr_est_budget,
    sch_gr_est_layers,
    sch_gr_est_mask,
    sch_gr_est_kind,
    sch_gr_est_bank,
    sch_gr_est_base,
    sch_gr_est_jid,
    flt_sch_est_done,
    flt_sch_est_tenant,
    flt_sch_est_jid,
    flt_sch_est_nfloor,
    flt_sch_est_fault,
    cm_sch_claim_ok,
    cm_sch_claim_bank,
    cm_sch_claim_base,
    cm_sch_bind_ok,
    cm_sch_bind_bank,
    cm_sch_bind_base,
    cm_sch_bind_kind,
    cm_sch_bind_layers,
    cm_sch_bind_mask,
    cm_sch_bind_bundle,
    cm_sch_bind_prb0,
    cm_sch_bind_nprb,
    sch_io_rx_act,
    sch_io_rx_slot,
    sch_io_rx_sym,
    sch_io_rx_nvec,
    sch_io_rx_jid,
    sch_io_rx_next_act,
    sch_io_rx_next_slot,
    sch_io_rx_next_sym,
    sch_io_rx_next_nvec,
    sch_io_rx_next_jid,
    io_sch_rx_done,
    io_sch_rx_status,
    io_sch_avail,
    io_sch_egr_room,
    sch_io_open,
    sch_io_open_jid,
    io_sch_closed_valid,
    io_sch_closed_tenant,
    io_sch_closed_jid,
    io_sch_closed_status,
    cand_rdy,
    cand_dl,
    cand_jid,
    cand_mod,
    cand_lay,
    cand_n,
    cand_addr,
    cand_lastj,
    cand_start,
    cand_rsv,
    cand_kind,
    cand_iter,
    cand_aslot,
    cand_cost,
    cand_tiles,
    cand_drain,
    drain_jid,
    drain_egress,
    admit_term,
    admit_jid,
    choose_gnt,
    choose_rsv,
    adm_sch_slot_busy,
    ap_sch_pf_tready,
    adm_sch_tile_wait,
    adm_sch_drain_cnt,
    adm_sch_drain_aslot,
    hold_busy,
    ten_item,
    egr_size,
    sch_adm_start_valid,
    sch_adm_start_tenant,
    sch_adm_start_aslot,
    sch_adm_start_meta,
    slot_rel,
    slot_rel_slot,
    auto_admm,
    pf_fault_ten,
    sch_io_rd_valid,
    sch_io_rd_tenant,
    sch_io_lrd_valid,
    sch_io_lrd_tenant,
    sch_ap_op_meta,
    dm_io_valid,
    dm_io_meta,
    dl_commit,
    sch_io_lrx_act,
    sch_io_lrx_slot,
    sch_io_lrx_sym,
    sch_io_lrx_nvec,
    sch_io_lrx_jid,
    sch_io_lrx_next_act,
    sch_io_lrx_next_slot,
    sch_io_lrx_next_sym,
    sch_io_lrx_next_nvec,
    sch_io_lrx_next_jid,
    io_sch_lrx_done,
    io_sch_lrx_status,
    io_sch_lavail,
    sch_io_lskip_valid,
    sch_io_lskip_tenant,
    sch_io_lskip_cnt,
    sch_io_dopen,
    sch_io_dopen_jid,
    sch_io_dopen_slot,
    sch_io_dopen_sym,
    sch_io_dterm_valid,
    sch_io_dterm_tenant,
    sch_io_dterm_jid,
    sch_io_dterm_status,
    io_sch_dclosed_valid,
    io_sch_dclosed_tenant,
    io_sch_dclosed_jid,
    io_sch_dclosed_status,
    io_sch_dlq_room
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam JOB_W = QE_W - D0_TYPE_W - TAG_JID_W;  // entry below the type and job id
  localparam JOB_INFO_W = D0_TYPE_W + TAG_JID_W;  // type and job id of an aborted job
  localparam QF_KIND = 2 * GROUP_W + BUN_W + ITER_W + D2_MOD_W;  // kind above the budget fields

  input wire clk;
  input wire rst_n;
  input wire sym_stb;
  input wire slot_stb;

  // CONFIGURATION
  input wire [TEN-1:0] csr_ten_en;
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] csr_ten_in_rst;
  input wire [TEN*CYC_W-1:0] csr_host_rsv;
  input wire [CYC_W-1:0] csr_host_sym_cycles;
  input wire [TEN*CYC_W-1:0] csr_cfg_ul_deadline;
  input wire [TEN*CYC_W-1:0] csr_cfg_dl_lead;
  input wire [TEN*GROUP_W-1:0] csr_host_fbud;
  input wire [TEN*(AW+1)-1:0] csr_host_cmem_base;
  input wire [TEN*(AW+1)-1:0] csr_host_cmem_limit;
  input wire [TEN*PRB_W-1:0] csr_cfg_nprb;
  input wire [TEN*BUN_W-1:0] csr_cfg_bundle;
  input wire [TEN*KIND_SET_W-1:0] csr_cfg_kinds;
  input wire [TEN*GROUP_W-1:0] csr_cfg_admm_budget;


  // ADMISSION AND COMPLETIONS
  input wire csr_sch_push_valid;
  input wire [ID_W-1:0] csr_sch_push_tenant;
  input wire [DESC_W-1:0] csr_sch_push_desc;
  output wire sch_csr_push_done;
  output wire [VE_CODE_W-1:0] sch_csr_push_err;
  output wire [TEN*DESCQ_CNT_W-1:0] queue_count;
  output wire [TEN*CPLQ_CNT_W-1:0] cq_alloc_count;
  output wire [TEN*CPLQ_CNT_W-1:0] cq_pending;
  input wire [TEN-1:0] csr_sch_cq_pop;
  output wire [TEN*CQ_ENTRY_W-1:0] sch_csr_cq_head;
  output wire [TEN*CPLQ_CNT_W-1:0] sch_csr_cq_count;
  output wire [TEN-1:0] sch_csr_cnt_admit;
  output wire [TEN-1:0] sch_csr_cnt_done;
  output wire [TEN-1:0] sch_csr_cnt_abort;
  output wire [TEN*SCH_STATUS_W-1:0] sch_csr_status;
  output wire sch_csr_ev_valid;
  output wire [ID_W-1:0] sch_csr_ev_tenant;
  output wire [LOG_SRC_W-1:0] sch_csr_ev_src;
  output wire [LOG_CODE_W-1:0] sch_csr_ev_code;
  output wire [LOG_TAG_W-1:0] sch_csr_ev_tag;
  output wire [LOG_INFO_W-1:0] sch_csr_ev_info;

  // SHARED REQUESTS
  output wire [QE_W*TEN-1:0] head_data;
  output wire [TEN-1:0] act_req;
  output wire [TEN-1:0] act_est;
  input wire [TEN-1:0] act_gnt;
  output wire [TEN-1:0] note_req;
  output wire [TEN-1:0] note_cancel;
  output wire [TEN-1:0] note_bank;
  input wire [TEN-1:0] note_gnt;
  output wire [TEN-1:0] rel_req;
  output wire [TEN-1:0] rel_bank;
  input wire [TEN-1:0] rel_gnt;
  output wire [TEN-1:0] skip_req;
  output wire [TEN*POS_W-1:0] skip_cnt;
  input wire [TEN-1:0] skip_gnt;
  output wire [TEN-1:0] term_req;
  output wire [TEN*TAG_JID_W-1:0] term_jid;
  output wire [TEN*ST_CODE_W-1:0] term_status;
  input wire [TEN-1:0] term_gnt;

  // EST JOB
  output wire [TEN-1:0] sch_gr_est_act;
  output wire [TEN*SLOT_W-1:0] sch_gr_est_slot;
  output wire [TEN*GROUP_W-1:0] sch_gr_est_ngroups;
  output wire [TEN*GROUP_W-1:0] sch_gr_est_budget;
  output wire [TEN*LAYER_W-1:0] sch_gr_est_layers;
  output wire [TEN*D2_MASK_W-1:0] sch_gr_est_mask;
  output wire [TEN*D2_KIND_W-1:0] sch_gr_est_kind;
  output wire [TEN-1:0] sch_gr_est_bank;
  output wire [TEN*AW-1:0] sch_gr_est_base;
  output wire [TEN*TAG_JID_W-1:0] sch_gr_est_jid;
  input wire flt_sch_est_done;
  input wire [ID_W-1:0] flt_sch_est_tenant;
  input wire [TAG_JID_W-1:0] flt_sch_est_jid;
  input wire [GROUP_W-1:0] flt_sch_est_nfloor;
  input wire flt_sch_est_fault;

  // BANKS
  input wire cm_sch_claim_ok;
  input wire cm_sch_claim_bank;
  input wire [AW-1:0] cm_sch_claim_base;
  input wire cm_sch_bind_ok;
  input wire cm_sch_bind_bank;
  input wire [AW-1:0] cm_sch_bind_base;
  input wire [1:0] cm_sch_bind_kind;
  input wire [LAYER_W-1:0] cm_sch_bind_layers;
  input wire [D2_MASK_W-1:0] cm_sch_bind_mask;
  input wire [1:0] cm_sch_bind_bundle;
  input wire [PRB_W-1:0] cm_sch_bind_prb0;
  input wire [PRB_W-1:0] cm_sch_bind_nprb;

  // INGRESS AND EGRESS
  output wire [TEN-1:0] sch_io_rx_act;
  output wire [TEN*SLOT_W-1:0] sch_io_rx_slot;
  output wire [TEN*SYM_W-1:0] sch_io_rx_sym;
  output wire [TEN*JOB_NVEC_W-1:0] sch_io_rx_nvec;
  output wire [TEN*TAG_JID_W-1:0] sch_io_rx_jid;
  output wire [TEN-1:0] sch_io_rx_next_act;
  output wire [TEN*SLOT_W-1:0] sch_io_rx_next_slot;
  output wire [TEN*SYM_W-1:0] sch_io_rx_next_sym;
  output wire [TEN*JOB_NVEC_W-1:0] sch_io_rx_next_nvec;
  output wire [TEN*TAG_JID_W-1:0] sch_io_rx_next_jid;
  input wire [TEN-1:0] io_sch_rx_done;
  input wire [TEN*ST_CODE_W-1:0] io_sch_rx_status;
  input wire [TEN*POS_W-1:0] io_sch_avail;
  input wire [TEN*ROOM_W-1:0] io_sch_egr_room;
  output wire [TEN-1:0] sch_io_open;
  output wire [TEN*TAG_JID_W-1:0] sch_io_open_jid;
  input wire io_sch_closed_valid;
  input wire [ID_W-1:0] io_sch_closed_tenant;
  input wire [TAG_JID_W-1:0] io_sch_closed_jid;
  input wire [ST_CODE_W-1:0] io_sch_closed_status;

  // ARRAY AND ISSUE
  output wire [TEN-1:0] cand_rdy;
  output wire [TEN-1:0] cand_dl;
  output wire [TEN*TAG_JID_W-1:0] cand_jid;
  output wire [TEN*D2_MOD_W-1:0] cand_mod;
  output wire [TEN*D2_LAY_W-1:0] cand_lay;
  output wire [TEN*BATCH_PRB_W-1:0] cand_n;
  output wire [TEN*AW-1:0] cand_addr;
  output wire [TEN-1:0] cand_lastj;
  output wire [TEN-1:0] cand_start;
  output wire [TEN-1:0] cand_rsv;
  output wire [TEN*D2_KIND_W-1:0] cand_kind;
  output wire [TEN*ITER_W-1:0] cand_iter;
  output wire [TEN-1:0] cand_aslot;
  output wire [TEN*CYC_W-1:0] cand_cost;
  output wire [TEN*CYC_W-1:0] cand_tiles;
  output wire [TEN-1:0] cand_drain;
  output wire [TEN*TAG_JID_W-1:0] drain_jid;
  output wire [TEN-1:0] drain_egress;
  output wire [CYC_W-1:0] admit_term;  // drain term of the job admitted last
  output wire [TEN*TAG_JID_W-1:0] admit_jid;
  input wire [TEN-1:0] choose_gnt;
  input wire choose_rsv;
  input wire [TEN*SLOT_N-1:0] adm_sch_slot_busy;
  input wire ap_sch_pf_tready;
  input wire [TEN-1:0] adm_sch_tile_wait;
  input wire [TEN*BATCH_W-1:0] adm_sch_drain_cnt;
  input wire [TEN-1:0] adm_sch_drain_aslot;
  input wire [TEN-1:0] hold_busy;
  input wire [TEN-1:0] ten_item;
  input wire [TEN*ROOM_W-1:0] egr_size;
  input wire sch_adm_start_valid;
  input wire [ID_W-1:0] sch_adm_start_tenant;
  input wire sch_adm_start_aslot;
  /* verilator lint_off UNUSEDSIGNAL */  // only the job id is kept
  input wire [META_W-1:0] sch_adm_start_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TEN-1:0] slot_rel;
  input wire [TEN-1:0] slot_rel_slot;
  input wire [TEN-1:0] auto_admm;
  input wire [TEN-1:0] pf_fault_ten;
  input wire sch_io_rd_valid;
  input wire [ID_W-1:0] sch_io_rd_tenant;
  input wire sch_io_lrd_valid;
  input wire [ID_W-1:0] sch_io_lrd_tenant;
  input wire [META_W-1:0] sch_ap_op_meta;
  input wire dm_io_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only tenant, modulation and layers are needed
  input wire [META_W-1:0] dm_io_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DL_COMMIT_W-1:0] dl_commit;

  // DOWNLINK
  output wire [TEN-1:0] sch_io_lrx_act;
  output wire [TEN*SLOT_W-1:0] sch_io_lrx_slot;
  output wire [TEN*SYM_W-1:0] sch_io_lrx_sym;
  output wire [TEN*JOB_NVEC_W-1:0] sch_io_lrx_nvec;
  output wire [TEN*TAG_JID_W-1:0] sch_io_lrx_jid;
  output wire [TEN-1:0] sch_io_lrx_next_act;
  output wire [TEN*SLOT_W-1:0] sch_io_lrx_next_slot;
  output wire [TEN*SYM_W-1:0] sch_io_lrx_next_sym;
  output wire [TEN*JOB_NVEC_W-1:0] sch_io_lrx_next_nvec;
  output wire [TEN*TAG_JID_W-1:0] sch_io_lrx_next_jid;
  input wire [TEN-1:0] io_sch_lrx_done;
  input wire [TEN*ST_CODE_W-1:0] io_sch_lrx_status;
  input wire [TEN*LPOS_W-1:0] io_sch_lavail;
  output wire sch_io_lskip_valid;
  output wire [ID_W-1:0] sch_io_lskip_tenant;
  output wire [LPOS_W-1:0] sch_io_lskip_cnt;
  output wire [TEN-1:0] sch_io_dopen;
  output wire [TEN*TAG_JID_W-1:0] sch_io_dopen_jid;
  output wire [TEN*SLOT_W-1:0] sch_io_dopen_slot;
  output wire [TEN*SYM_W-1:0] sch_io_dopen_sym;
  output wire sch_io_dterm_valid;
  output wire [ID_W-1:0] sch_io_dterm_tenant;
  output wire [TAG_JID_W-1:0] sch_io_dterm_jid;
  output wire [ST_CODE_W-1:0] sch_io_dterm_status;
  input wire io_sch_dclosed_valid;
  input wire [ID_W-1:0] io_sch_dclosed_tenant;
  input wire [TAG_JID_W-1:0] io_sch_dclosed_jid;
  input wire [ST_CODE_W-1:0] io_sch_dclosed_status;
  input wire [DLQ_W-1:0] io_sch_dlq_room;


  // TIME
  wire [SLOT_W-1:0] time_slot;
  wire [SYM_W-1:0] time_sym;
  wire [IDX_W-1:0] time_idx;
  wire [EL_W-1:0] time_cyc;
  wire [SPAN*EL_W-1:0] time_elapsed;

  mtr_sched_time #(
      .ANT  (ANT),
      .LAY  (LAY),
      .TEN  (TEN),
      .IDX_W(IDX_W),
      .EL_W (EL_W),
      .SPAN (SPAN),
      .SYMS (SYMS)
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
  wire [D0_TAG_W-1:0] commit_tag;
  wire [JOB_W-1:0] commit_job;
  wire [TEN*GROUP_W-1:0] auto_floor;
  wire [TEN-1:0] auto_hold;
  wire push_ev_valid;
  wire [TEN_W-1:0] push_ev_tenant;
  wire [LOG_CODE_W-1:0] push_ev_code;
  wire [LOG_TAG_W-1:0] push_ev_tag;
  wire [LOG_INFO_W-1:0] push_ev_info;

  mtr_sched_admit #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN),
      .IDX_W(IDX_W),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CQ_DEPTH(CQ_DEPTH),
      .SYMS(SYMS)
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
      .auto_floor         (auto_floor),
      .csr_cfg_ul_deadline(csr_cfg_ul_deadline),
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
      .commit_drain       (admit_term),
      .auto_hold          (auto_hold),
      .ev_valid           (push_ev_valid),
      .ev_tenant          (push_ev_tenant),
      .ev_code            (push_ev_code),
      .ev_tag             (push_ev_tag),
      .ev_info            (push_ev_info)
  );

  wire [TEN-1:0] cq_ev_req;
  wire [TEN*ST_CODE_W-1:0] cq_ev_code;
  wire [TEN*D0_TAG_W-1:0] cq_ev_tag;
  wire [TEN*JOB_INFO_W-1:0] cq_ev_info;
  wire [TEN-1:0] cq_ev_gnt;


  // SOFT RESET FLAG OF THE STATUS WORD
  reg [TEN-1:0] gate_q;  // keeps the reset ports off the status word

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
  reg [PRB_LLR_BITS_W-1:0] dm_bits;
  wire [D2_LAY_W-1:0] dm_lay = dm_io_meta[OPM_LAY_LSB+:D2_LAY_W];
  wire [1:0] dm_mod = dm_io_meta[OPM_MOD_LSB+:D2_MOD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_valid <= 1'b0;
    end else begin
      dm_valid <= dm_io_valid;
    end
  end

  always @(posedge clk) begin
    dm_ten <= dm_io_meta[OPM_TEN_LSB+:TEN_W];
    dm_bits <= {{(PRB_LLR_BITS_W - D2_LAY_W) {1'b0}}, dm_lay} *
        {{(PRB_LLR_BITS_W - D2_MOD_W - 2) {1'b0}}, {1'b0, dm_mod} + 3'd1, 1'b0};
  end

  // DL FIFO ROOM
  // A packet opens only with room to spare for the opens of every tenant still in flight.
  wire dlq_open_ok = ({1'b0, io_sch_dlq_room} > TEN[DLQ_AW+1:0]);

  // PER-TENANT QUEUES AND JOBS
  wire [TEN-1:0] head_valid;
  wire [TEN-1:0] head_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // LAY_W bits leave the unit
  wire [TEN*D2_LAY_W-1:0] est_layers_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TEN-1:0] status_rx;
  wire [TEN*JOB_CNT_W-1:0] status_jobs;
  wire [TEN*CYC_W-1:0] deficit;
  wire [TEN*TAG_JID_W-1:0] alloc_jid;
  wire [TEN*TAG_JID_W-1:0] hpost_jid;
  wire [TEN*ST_CODE_W-1:0] hpost_status;
  wire [TEN-1:0] hpost_valid;
  wire [TEN*TAG_JID_W-1:0] epost_jid;
  wire [TEN*ST_CODE_W-1:0] epost_status;
  wire [TEN*CQ_INFO_W-1:0] epost_info;
  wire [TEN-1:0] epost_valid;
  wire [TEN*TAG_JID_W-1:0] upost_jid;
  wire [TEN*ST_CODE_W-1:0] upost_status;
  wire [TEN-1:0] upost_valid;
  wire [TEN*TAG_JID_W-1:0] dpost_jid;
  wire [TEN*ST_CODE_W-1:0] dpost_status;
  wire [TEN-1:0] dpost_valid;
  wire [TEN-1:0] lskip_req;
  wire [TEN*POS_W-1:0] lskip_cnt;
  wire [TEN-1:0] lskip_gnt;
  wire [TEN-1:0] dterm_req;
  wire [TEN*TAG_JID_W-1:0] dterm_jid;
  wire [TEN*ST_CODE_W-1:0] dterm_status;
  wire [TEN-1:0] dterm_gnt;
  wire [TEN-1:0] admit_pulse;

  genvar t;
  generate
    for (t = 0; t < TEN; t = t + 1) begin : g_ten
      wire [QE_W-1:0] entry_in = {commit_type, alloc_jid[t*TAG_JID_W+:TAG_JID_W], commit_job};
      wire in_valid_unused;
      // A soft reset in the commit cycle refuses the push, per tenant to keep the gate shallow.
      wire push = commit_valid && (commit_tenant == t) && !csr_ten_rst[t];

      assign admit_pulse[t] = push;

      wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_fill;

      assign queue_count[t*DESCQ_CNT_W+:DESCQ_CNT_W] = queue_fill;

      mtr_fifo #(
          .WIDTH(QE_W),
          .DEPTH(QUEUE_DEPTH)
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
          .count    (queue_fill)
      );

      // AUTO BUDGETS
      wire est_hold;
      wire [GROUP_W-1:0] est_budget;

      mtr_sched_budget #(
          .ANT        (ANT),
          .LAY        (LAY),
          .TEN        (TEN),
          .QUEUE_DEPTH(QUEUE_DEPTH)
      ) u_budget (
          .clk        (clk),
          .rst_n      (rst_n),
          .ten_rst    (csr_ten_rst[t]),
          .push       (push),
          .push_type  (commit_type),
          .push_kind  (commit_job[QF_KIND+:D2_KIND_W]),
          .push_budget(commit_job[GROUP_W-1:0]),
          .pop        (head_valid[t] && head_pop[t]),
          .auto_hold  (auto_hold[t]),
          .act_gnt    (act_gnt[t]),
          .act_est    (act_est[t]),
          .head_kind  (head_data[t*QE_W+QF_KIND+:D2_KIND_W]),
          .head_budget(head_data[t*QE_W+:GROUP_W]),
          .claim_ok   (cm_sch_claim_ok),
          .claim_bank (cm_sch_claim_bank),
          .note_gnt   (note_gnt[t]),
          .note_cancel(note_cancel[t]),
          .note_bank  (note_bank[t]),
          .floor      (auto_floor[t*GROUP_W+:GROUP_W]),
          .est_hold   (est_hold),
          .est_budget (est_budget)
      );

      mtr_sched_cq #(
          .ANT  (ANT),
          .LAY  (LAY),
          .TEN  (TEN),
          .DEPTH(CQ_DEPTH)
      ) u_cq (
          .clk          (clk),
          .rst_n        (rst_n),
          .ten_rst      (csr_ten_rst[t]),
          .alloc        (push),
          .alloc_tag    (commit_tag),
          .alloc_type   (commit_type),
          .alloc_jid    (alloc_jid[t*TAG_JID_W+:TAG_JID_W]),
          .alloc_count  (cq_alloc_count[t*CPLQ_CNT_W+:CPLQ_CNT_W]),
          .post_a_valid (hpost_valid[t]),
          .post_a_jid   (hpost_jid[t*TAG_JID_W+:TAG_JID_W]),
          .post_a_status(hpost_status[t*ST_CODE_W+:ST_CODE_W]),
          .post_b_valid (epost_valid[t]),
          .post_b_jid   (epost_jid[t*TAG_JID_W+:TAG_JID_W]),
          .post_b_status(epost_status[t*ST_CODE_W+:ST_CODE_W]),
          .post_b_info  (epost_info[t*CQ_INFO_W+:CQ_INFO_W]),
          .post_c_valid (upost_valid[t]),
          .post_c_jid   (upost_jid[t*TAG_JID_W+:TAG_JID_W]),
          .post_c_status(upost_status[t*ST_CODE_W+:ST_CODE_W]),
          .post_d_valid (dpost_valid[t]),
          .post_d_jid   (dpost_jid[t*TAG_JID_W+:TAG_JID_W]),
          .post_d_status(dpost_status[t*ST_CODE_W+:ST_CODE_W]),
          .pop          (csr_sch_cq_pop[t]),
          .head         (sch_csr_cq_head[t*CQ_ENTRY_W+:CQ_ENTRY_W]),
          .count        (sch_csr_cq_count[t*CPLQ_CNT_W+:CPLQ_CNT_W]),
          .ev_req       (cq_ev_req[t]),
          .ev_code      (cq_ev_code[t*ST_CODE_W+:ST_CODE_W]),
          .ev_tag       (cq_ev_tag[t*D0_TAG_W+:D0_TAG_W]),
          .ev_info      (cq_ev_info[t*JOB_INFO_W+:JOB_INFO_W]),
          .ev_gnt       (cq_ev_gnt[t]),
          .cnt_done     (sch_csr_cnt_done[t]),
          .cnt_abort    (sch_csr_cnt_abort[t]),
          .pending      (cq_pending[t*CPLQ_CNT_W+:CPLQ_CNT_W])
      );

      mtr_sched_ten #(
          .ANT  (ANT),
          .LAY  (LAY),
          .TEN  (TEN),
          .IDX_W(IDX_W),
          .EL_W (EL_W),
          .SPAN (SPAN),
          .AW   (AW),
          .POS_W(POS_W),
          .ROOM_W(ROOM_W),
          .QE_W (QE_W)
      ) u_ten (
          .clk(clk),
          .rst_n(rst_n),
          .cfg_rsv(csr_host_rsv[t*CYC_W+:CYC_W]),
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
          .bind_layers({{(D2_LAY_W - LAY_W) {1'b0}}, cm_sch_bind_layers}),
          .bind_mask(cm_sch_bind_mask),
          .bind_bundle(cm_sch_bind_bundle),
          .bind_prb0(cm_sch_bind_prb0),
          .bind_nprb(cm_sch_bind_nprb),
          .est_act(sch_gr_est_act[t]),
          .est_slot(sch_gr_est_slot[t*SLOT_W+:SLOT_W]),
          .est_ngroups(sch_gr_est_ngroups[t*GROUP_W+:GROUP_W]),
          .est_budget(sch_gr_est_budget[t*GROUP_W+:GROUP_W]),
          .est_hold(est_hold),
          .est_effective(est_budget),
          .est_layers(est_layers_full[t*D2_LAY_W+:D2_LAY_W]),
          .est_mask(sch_gr_est_mask[t*D2_MASK_W+:D2_MASK_W]),
          .est_kind(sch_gr_est_kind[t*D2_KIND_W+:D2_KIND_W]),
          .est_bank(sch_gr_est_bank[t]),
          .est_base(sch_gr_est_base[t*CMEM_AW+:CMEM_AW]),
          .est_jid(sch_gr_est_jid[t*TAG_JID_W+:TAG_JID_W]),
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
          .rx_slot(sch_io_rx_slot[t*SLOT_W+:SLOT_W]),
          .rx_sym(sch_io_rx_sym[t*SYM_W+:SYM_W]),
          .rx_nvec(sch_io_rx_nvec[t*JOB_NVEC_W+:JOB_NVEC_W]),
          .rx_jid(sch_io_rx_jid[t*TAG_JID_W+:TAG_JID_W]),
          .rx_next_act(sch_io_rx_next_act[t]),
          .rx_next_slot(sch_io_rx_next_slot[t*SLOT_W+:SLOT_W]),
          .rx_next_sym(sch_io_rx_next_sym[t*SYM_W+:SYM_W]),
          .rx_next_nvec(sch_io_rx_next_nvec[t*JOB_NVEC_W+:JOB_NVEC_W]),
          .rx_next_jid(sch_io_rx_next_jid[t*TAG_JID_W+:TAG_JID_W]),
          .rx_done(io_sch_rx_done[t]),
          .rx_status(io_sch_rx_status[t*ST_CODE_W+:ST_CODE_W]),
          .avail(io_sch_avail[t*POS_W+:POS_W]),
          .egr_room(io_sch_egr_room[t*ROOM_W+:ROOM_W]),
          .egr_size(egr_size[t*ROOM_W+:ROOM_W]),
          .open(sch_io_open[t]),
          .open_jid(sch_io_open_jid[t*TAG_JID_W+:TAG_JID_W]),
          .skip_req(skip_req[t]),
          .skip_cnt(skip_cnt[t*POS_W+:POS_W]),
          .skip_gnt(skip_gnt[t]),
          .term_req(term_req[t]),
          .term_jid(term_jid[t*TAG_JID_W+:TAG_JID_W]),
          .term_status(term_status[t*ST_CODE_W+:ST_CODE_W]),
          .term_gnt(term_gnt[t]),
          .closed(io_sch_closed_valid && (io_sch_closed_tenant == t)),
          .closed_jid(io_sch_closed_jid),
          .closed_status(io_sch_closed_status),
          .cand_rdy(cand_rdy[t]),
          .cand_dl(cand_dl[t]),
          .cand_jid(cand_jid[t*TAG_JID_W+:TAG_JID_W]),
          .cand_mod(cand_mod[t*D2_MOD_W+:D2_MOD_W]),
          .cand_lay(cand_lay[t*D2_LAY_W+:D2_LAY_W]),
          .cand_n(cand_n[t*BATCH_PRB_W+:BATCH_PRB_W]),
          .cand_addr(cand_addr[t*CMEM_AW+:CMEM_AW]),
          .cand_lastj(cand_lastj[t]),
          .cand_start(cand_start[t]),
          .cand_rsv(cand_rsv[t]),
          .cand_kind(cand_kind[t*D2_KIND_W+:D2_KIND_W]),
          .cand_iter(cand_iter[t*ITER_W+:ITER_W]),
          .cand_aslot(cand_aslot[t]),
          .cand_cost(cand_cost[t*CYC_W+:CYC_W]),
          .cand_tiles(cand_tiles[t*CYC_W+:CYC_W]),
          .cand_drain(cand_drain[t]),
          .choose_gnt(choose_gnt[t]),
          .choose_rsv(choose_rsv),
          .slot_busy(adm_sch_slot_busy[t*ASLOTS+:ASLOTS]),
          .pf_tready(ap_sch_pf_tready),
          .tile_wait(adm_sch_tile_wait[t]),
          .slot_rel(slot_rel[t]),
          .slot_rel_slot(slot_rel_slot[t]),
          .auto_admm(auto_admm[t]),
          .drain_cnt(adm_sch_drain_cnt[t*BATCH_W+:BATCH_W]),
          .drain_aslot(adm_sch_drain_aslot[t]),
          .hold_busy(hold_busy[t]),
          .ten_item(ten_item[t]),
          .adm_start(sch_adm_start_valid && (sch_adm_start_tenant == t)),
          .adm_start_aslot(sch_adm_start_aslot),
          .adm_start_jid(sch_adm_start_meta[OPM_JID_LSB+:TAG_JID_W]),
          .drain_jid(drain_jid[t*TAG_JID_W+:TAG_JID_W]),
          .drain_egress(drain_egress[t]),
          .pop(sch_io_rd_valid && (sch_io_rd_tenant == t)),
          .lastj_issued(sch_io_rd_valid && sch_ap_op_meta[OPM_LASTJ_BIT] && (sch_io_rd_tenant == t)),
          .dl_lastj_issued(sch_io_lrd_valid && sch_ap_op_meta[OPM_LASTJ_BIT] && (sch_io_lrd_tenant == t)),
          .lpop(sch_io_lrd_valid && (sch_io_lrd_tenant == t)),
          .lastj_jid(sch_ap_op_meta[OPM_JID_LSB+:TAG_JID_W]),
          .pf_fault(pf_fault_ten[t]),
          .dm_valid(dm_valid && (dm_ten == t)),
          .dm_bits(dm_bits),
          .hpost_valid(hpost_valid[t]),
          .hpost_jid(hpost_jid[t*TAG_JID_W+:TAG_JID_W]),
          .hpost_status(hpost_status[t*ST_CODE_W+:ST_CODE_W]),
          .epost_valid(epost_valid[t]),
          .epost_jid(epost_jid[t*TAG_JID_W+:TAG_JID_W]),
          .epost_status(epost_status[t*ST_CODE_W+:ST_CODE_W]),
          .epost_info(epost_info[t*CQ_INFO_W+:CQ_INFO_W]),
          .upost_valid(upost_valid[t]),
          .upost_jid(upost_jid[t*TAG_JID_W+:TAG_JID_W]),
          .upost_status(upost_status[t*ST_CODE_W+:ST_CODE_W]),
          .dpost_valid(dpost_valid[t]),
          .dpost_jid(dpost_jid[t*TAG_JID_W+:TAG_JID_W]),
          .dpost_status(dpost_status[t*ST_CODE_W+:ST_CODE_W]),
          .lrx_act(sch_io_lrx_act[t]),
          .lrx_slot(sch_io_lrx_slot[t*SLOT_W+:SLOT_W]),
          .lrx_sym(sch_io_lrx_sym[t*SYM_W+:SYM_W]),
          .lrx_nvec(sch_io_lrx_nvec[t*JOB_NVEC_W+:JOB_NVEC_W]),
          .lrx_jid(sch_io_lrx_jid[t*TAG_JID_W+:TAG_JID_W]),
          .lrx_next_act(sch_io_lrx_next_act[t]),
          .lrx_next_slot(sch_io_lrx_next_slot[t*SLOT_W+:SLOT_W]),
          .lrx_next_sym(sch_io_lrx_next_sym[t*SYM_W+:SYM_W]),
          .lrx_next_nvec(sch_io_lrx_next_nvec[t*JOB_NVEC_W+:JOB_NVEC_W]),
          .lrx_next_jid(sch_io_lrx_next_jid[t*TAG_JID_W+:TAG_JID_W]),
          .lrx_done(io_sch_lrx_done[t]),
          .lrx_status(io_sch_lrx_status[t*ST_CODE_W+:ST_CODE_W]),
          .lavail({{(POS_W - LPOS_W) {1'b0}}, io_sch_lavail[t*LPOS_W+:LPOS_W]}),
          .dopen(sch_io_dopen[t]),
          .dopen_jid(sch_io_dopen_jid[t*TAG_JID_W+:TAG_JID_W]),
          .dopen_slot(sch_io_dopen_slot[t*SLOT_W+:SLOT_W]),
          .dopen_sym(sch_io_dopen_sym[t*SYM_W+:SYM_W]),
          .dlq_open_ok(dlq_open_ok),
          .dlq_room(io_sch_dlq_room),
          .dl_commit(dl_commit),
          .lskip_req(lskip_req[t]),
          .lskip_cnt(lskip_cnt[t*POS_W+:POS_W]),
          .lskip_gnt(lskip_gnt[t]),
          .dterm_req(dterm_req[t]),
          .dterm_jid(dterm_jid[t*TAG_JID_W+:TAG_JID_W]),
          .dterm_status(dterm_status[t*ST_CODE_W+:ST_CODE_W]),
          .dterm_gnt(dterm_gnt[t]),
          .dclosed(io_sch_dclosed_valid && (io_sch_dclosed_tenant == t)),
          .dclosed_jid(io_sch_dclosed_jid),
          .dclosed_status(io_sch_dclosed_status),
          .status_rx(status_rx[t]),
          .status_jobs(status_jobs[t*JOB_CNT_W+:JOB_CNT_W]),
          .deficit(deficit[t*CYC_W+:CYC_W])
      );

      assign sch_gr_est_layers[t*LAY_W+:LAY_W] = est_layers_full[t*D2_LAY_W+:LAY_W];
      assign sch_csr_status[t*SCH_STATUS_W+:SCH_STATUS_W] = {
        deficit[t*CYC_W+:CYC_W],
        1'b0,
        gate_q[t],
        status_jobs[t*JOB_CNT_W+:JOB_CNT_W],
        status_rx[t],
        sch_gr_est_act[t],
        cq_alloc_count[t*CPLQ_CNT_W+:CPLQ_CNT_W],
        queue_count[t*DESCQ_CNT_W+:DESCQ_CNT_W]
      };
    end
  endgenerate

  assign sch_csr_cnt_admit = admit_pulse;
  assign admit_jid = alloc_jid;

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
  assign sch_io_dterm_jid    = dterm_jid[dterm_ten*TAG_JID_W+:TAG_JID_W];
  assign sch_io_dterm_status = dterm_status[dterm_ten*ST_CODE_W+:ST_CODE_W];

  // EVENTS
  mtr_sched_ev #(
      .ANT(ANT),
      .LAY(LAY),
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
