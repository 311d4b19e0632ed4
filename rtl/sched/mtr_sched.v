// Scheduler: descriptor and completion queues, admission, activation, deadlines and array issue.

module mtr_sched #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    // Proof sizes: descriptor and completion queue entries (powers of two), symbols per slot
    parameter QUEUE_DEPTH = 16,
    parameter CQ_DEPTH = 16,
    parameter SYMS = 14
) (
    clk,
    rst_n,
    sym_stb,
    slot_stb,
    csr_ten_en,
    csr_ten_rst,
    csr_ten_in_rst,
    csr_host_rsv,
    csr_host_fbud,
    csr_host_sym_cycles,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_host_egr_size,
    csr_cfg_nprb,
    csr_cfg_bundle,
    csr_cfg_kinds,
    csr_cfg_ul_deadline,
    csr_cfg_dl_lead,
    csr_cfg_admm_budget,
    csr_sch_push_valid,
    csr_sch_push_tenant,
    csr_sch_push_desc,
    sch_csr_push_done,
    sch_csr_push_err,
    csr_sch_cq_pop,
    sch_csr_cq_head,
    sch_csr_cq_count,
    sch_csr_ev_valid,
    sch_csr_ev_tenant,
    sch_csr_ev_src,
    sch_csr_ev_code,
    sch_csr_ev_tag,
    sch_csr_ev_info,
    sch_csr_cnt_admit,
    sch_csr_cnt_done,
    sch_csr_cnt_abort,
    sch_csr_status,
    sch_csr_live,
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
    sch_io_rd_valid,
    sch_io_rd_tenant,
    sch_io_skip_valid,
    sch_io_skip_tenant,
    sch_io_skip_cnt,
    io_sch_egr_room,
    sch_io_open,
    sch_io_open_jid,
    dm_io_valid,
    dm_io_meta,
    sch_io_term_valid,
    sch_io_term_tenant,
    sch_io_term_jid,
    sch_io_term_status,
    io_sch_closed_valid,
    io_sch_closed_tenant,
    io_sch_closed_jid,
    io_sch_closed_status,
    sch_ap_pf_valid,
    sch_ap_pf_tenant,
    sch_ap_pf_job_start,
    sch_ap_pf_ul,
    sch_ap_pf_addr,
    sch_ap_pf_aslot,
    ap_sch_pf_ready,
    ap_sch_pf_tready,
    ap_sch_pf_done,
    ap_sch_pf_fault,
    ap_sch_pf_kind,
    sch_ap_pf_drop,
    sch_ap_op_valid,
    sch_ap_op_meta,
    sch_adm_start_valid,
    sch_adm_start_tenant,
    sch_adm_start_aslot,
    sch_adm_start_iter,
    sch_adm_start_nvec,
    sch_adm_start_meta,
    adm_sch_slot_busy,
    adm_sch_tile_next,
    sch_adm_own_valid,
    sch_adm_own_tenant,
    adm_sch_drain_cnt,
    adm_sch_drain_aslot,
    adm_sch_tile_wait,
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
    sch_io_lrd_valid,
    sch_io_lrd_tenant,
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

  localparam IDX_W = 12;
  localparam EL_W = 17;
  localparam SPAN = 8;
  localparam CM_W = CMEM_AW + 1;
  localparam POS_W = AING_AW + 1;
  localparam ROOM_W = EGR_AW + 1;
  localparam LPOS_W = LING_AW + 1;
  localparam QE_W = D0_TYPE_W + TAG_JID_W + JOB_TIME_W + 2 * IDX_W + SLOT_W + SYM_W + 3 * PRB_W + D2_MASK_W +
      D2_LAY_W + D2_KIND_W + D2_MOD_W + ITER_W + BUN_W + 2 * GROUP_W;  // queue entry

  // CLOCK, RESET AND STROBES
  input wire clk;
  input wire rst_n;
  input wire sym_stb;
  input wire slot_stb;

  // CONFIGURATION
  input wire [TEN-1:0] csr_ten_en;
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] csr_ten_in_rst;
  input wire [TEN*CYC_W-1:0] csr_host_rsv;
  input wire [TEN*GROUP_W-1:0] csr_host_fbud;
  input wire [CYC_W-1:0] csr_host_sym_cycles;
  input wire [TEN*CM_W-1:0] csr_host_cmem_base;
  input wire [TEN*CM_W-1:0] csr_host_cmem_limit;
  input wire [TEN*ROOM_W-1:0] csr_host_egr_size;
  input wire [TEN*PRB_W-1:0] csr_cfg_nprb;
  input wire [TEN*BUN_W-1:0] csr_cfg_bundle;
  input wire [TEN*KIND_SET_W-1:0] csr_cfg_kinds;
  input wire [TEN*CYC_W-1:0] csr_cfg_ul_deadline;
  input wire [TEN*CYC_W-1:0] csr_cfg_dl_lead;
  input wire [TEN*GROUP_W-1:0] csr_cfg_admm_budget;

  // APB SIDE
  input wire csr_sch_push_valid;
  input wire [TEN_W-1:0] csr_sch_push_tenant;
  input wire [DESC_W-1:0] csr_sch_push_desc;
  output wire sch_csr_push_done;
  output wire [VE_CODE_W-1:0] sch_csr_push_err;
  input wire [TEN-1:0] csr_sch_cq_pop;
  output wire [TEN*CQ_ENTRY_W-1:0] sch_csr_cq_head;
  output wire [TEN*CPLQ_CNT_W-1:0] sch_csr_cq_count;
  output wire sch_csr_ev_valid;
  output wire [TEN_W-1:0] sch_csr_ev_tenant;
  output wire [LOG_SRC_W-1:0] sch_csr_ev_src;
  output wire [LOG_CODE_W-1:0] sch_csr_ev_code;
  output wire [LOG_TAG_W-1:0] sch_csr_ev_tag;
  output wire [LOG_INFO_W-1:0] sch_csr_ev_info;
  output wire [TEN-1:0] sch_csr_cnt_admit;
  output wire [TEN-1:0] sch_csr_cnt_done;
  output wire [TEN-1:0] sch_csr_cnt_abort;
  output wire [TEN*SCH_STATUS_W-1:0] sch_csr_status;
  output wire [TEN-1:0] sch_csr_live;  // an admitted job without its completion entry

  // EST JOB
  output wire [TEN-1:0] sch_gr_est_act;
  output wire [TEN*SLOT_W-1:0] sch_gr_est_slot;
  output wire [TEN*GROUP_W-1:0] sch_gr_est_ngroups;
  output wire [TEN*GROUP_W-1:0] sch_gr_est_budget;
  output wire [TEN*LAY_W-1:0] sch_gr_est_layers;
  output wire [TEN*D2_MASK_W-1:0] sch_gr_est_mask;
  output wire [TEN*D2_KIND_W-1:0] sch_gr_est_kind;
  output wire [TEN-1:0] sch_gr_est_bank;
  output wire [TEN*CMEM_AW-1:0] sch_gr_est_base;
  output wire [TEN*TAG_JID_W-1:0] sch_gr_est_jid;
  input wire flt_sch_est_done;
  input wire [TEN_W-1:0] flt_sch_est_tenant;
  input wire [TAG_JID_W-1:0] flt_sch_est_jid;
  input wire [GROUP_W-1:0] flt_sch_est_nfloor;
  input wire flt_sch_est_fault;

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
  input wire cm_sch_claim_ok;
  input wire cm_sch_claim_bank;
  input wire [CMEM_AW-1:0] cm_sch_claim_base;
  output wire sch_cm_ready_valid;
  output wire [TEN_W-1:0] sch_cm_ready_tenant;
  output wire sch_cm_ready_bank;
  output wire sch_cm_cancel_valid;
  output wire [TEN_W-1:0] sch_cm_cancel_tenant;
  output wire sch_cm_cancel_bank;
  output wire sch_cm_bind_valid;
  output wire [TEN_W-1:0] sch_cm_bind_tenant;
  output wire [SLOT_W-1:0] sch_cm_bind_slot;
  input wire cm_sch_bind_ok;
  input wire cm_sch_bind_bank;
  input wire [CMEM_AW-1:0] cm_sch_bind_base;
  input wire [1:0] cm_sch_bind_kind;
  input wire [LAY_W-1:0] cm_sch_bind_layers;
  input wire [D2_MASK_W-1:0] cm_sch_bind_mask;
  input wire [1:0] cm_sch_bind_bundle;
  input wire [PRB_W-1:0] cm_sch_bind_prb0;
  input wire [PRB_W-1:0] cm_sch_bind_nprb;
  output wire sch_cm_rel_valid;
  output wire [TEN_W-1:0] sch_cm_rel_tenant;
  output wire sch_cm_rel_bank;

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
  output wire sch_io_rd_valid;
  output wire [TEN_W-1:0] sch_io_rd_tenant;
  output wire sch_io_skip_valid;
  output wire [TEN_W-1:0] sch_io_skip_tenant;
  output wire [POS_W-1:0] sch_io_skip_cnt;
  input wire [TEN*ROOM_W-1:0] io_sch_egr_room;
  output wire [TEN-1:0] sch_io_open;
  output wire [TEN*TAG_JID_W-1:0] sch_io_open_jid;
  input wire dm_io_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only tenant, modulation and layers are needed
  input wire [OPM_W-1:0] dm_io_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire sch_io_term_valid;
  output wire [TEN_W-1:0] sch_io_term_tenant;
  output wire [TAG_JID_W-1:0] sch_io_term_jid;
  output wire [ST_CODE_W-1:0] sch_io_term_status;
  input wire io_sch_closed_valid;
  input wire [TEN_W-1:0] io_sch_closed_tenant;
  input wire [TAG_JID_W-1:0] io_sch_closed_jid;
  input wire [ST_CODE_W-1:0] io_sch_closed_status;

  // ARRAY
  output wire sch_ap_pf_valid;
  output wire [TEN_W-1:0] sch_ap_pf_tenant;
  output wire sch_ap_pf_job_start;  // first batch of its job
  output wire sch_ap_pf_ul;  // batch of an UL job
  output wire [CMEM_AW-1:0] sch_ap_pf_addr;
  output wire sch_ap_pf_aslot;
  input wire ap_sch_pf_ready;
  input wire ap_sch_pf_tready;
  input wire ap_sch_pf_done;
  input wire ap_sch_pf_fault;
  input wire [1:0] ap_sch_pf_kind;
  output wire sch_ap_pf_drop;
  output wire sch_ap_op_valid;
  output wire [OPM_W-1:0] sch_ap_op_meta;

  // ADMM
  output wire sch_adm_start_valid;
  output wire [TEN_W-1:0] sch_adm_start_tenant;
  output wire sch_adm_start_aslot;
  output wire [ITER_W-1:0] sch_adm_start_iter;
  output wire [BATCH_W-1:0] sch_adm_start_nvec;
  output wire [OPM_W-1:0] sch_adm_start_meta;
  input wire [TEN*ASLOTS-1:0] adm_sch_slot_busy;
  input wire adm_sch_tile_next;
  output wire sch_adm_own_valid;
  output wire [TEN_W-1:0] sch_adm_own_tenant;
  input wire [TEN*BATCH_W-1:0] adm_sch_drain_cnt;
  input wire [TEN-1:0] adm_sch_drain_aslot;
  input wire [TEN-1:0] adm_sch_tile_wait;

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
  output wire sch_io_lrd_valid;
  output wire [TEN_W-1:0] sch_io_lrd_tenant;
  output wire sch_io_lskip_valid;
  output wire [TEN_W-1:0] sch_io_lskip_tenant;
  output wire [LPOS_W-1:0] sch_io_lskip_cnt;
  output wire [TEN-1:0] sch_io_dopen;
  output wire [TEN*TAG_JID_W-1:0] sch_io_dopen_jid;
  output wire [TEN*SLOT_W-1:0] sch_io_dopen_slot;
  output wire [TEN*SYM_W-1:0] sch_io_dopen_sym;
  output wire sch_io_dterm_valid;
  output wire [TEN_W-1:0] sch_io_dterm_tenant;
  output wire [TAG_JID_W-1:0] sch_io_dterm_jid;
  output wire [ST_CODE_W-1:0] sch_io_dterm_status;
  input wire io_sch_dclosed_valid;
  input wire [TEN_W-1:0] io_sch_dclosed_tenant;
  input wire [TAG_JID_W-1:0] io_sch_dclosed_jid;
  input wire [ST_CODE_W-1:0] io_sch_dclosed_status;
  input wire [DLQ_AW:0] io_sch_dlq_room;

  // SHARED REQUEST BUSES
  wire [TEN-1:0] act_req;
  wire [TEN-1:0] act_est;
  wire [TEN-1:0] act_gnt;
  wire [TEN-1:0] note_req;
  wire [TEN-1:0] note_cancel;
  wire [TEN-1:0] note_bank;
  wire [TEN-1:0] note_gnt;
  wire [TEN-1:0] rel_req;
  wire [TEN-1:0] rel_bank;
  wire [TEN-1:0] rel_gnt;
  wire [TEN-1:0] skip_req;
  wire [TEN*POS_W-1:0] skip_cnt;
  wire [TEN-1:0] skip_gnt;
  wire [TEN-1:0] term_req;
  wire [TEN*TAG_JID_W-1:0] term_jid;
  wire [TEN*ST_CODE_W-1:0] term_status;
  wire [TEN-1:0] term_gnt;
  wire [TEN-1:0] cand_rdy;
  wire [TEN*TAG_JID_W-1:0] cand_jid;
  wire [TEN*D2_MOD_W-1:0] cand_mod;
  wire [TEN*D2_LAY_W-1:0] cand_lay;
  wire [TEN*BATCH_PRB_W-1:0] cand_n;
  wire [TEN*CMEM_AW-1:0] cand_addr;
  wire [TEN-1:0] cand_lastj;
  wire [TEN-1:0] cand_start;
  wire [TEN-1:0] cand_rsv;
  wire [TEN*D2_KIND_W-1:0] cand_kind;
  wire [TEN*ITER_W-1:0] cand_iter;
  wire [TEN-1:0] cand_aslot;
  wire [TEN-1:0] cand_dl;
  wire [TEN-1:0] cand_drain;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  wire [TEN*TAG_JID_W-1:0] drain_jid;
  wire [TEN-1:0] drain_egress;
  wire [CYC_W-1:0] admit_term;
  wire [TEN*TAG_JID_W-1:0] admit_jid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TEN-1:0] hold_busy;
  wire [TEN-1:0] ten_item;
  wire [TEN*CYC_W-1:0] cand_cost;
  wire [TEN*CYC_W-1:0] cand_tiles;
  wire [DL_COMMIT_W-1:0] dl_commit;
  wire [TEN-1:0] choose_gnt;
  wire choose_rsv;
  wire [TEN-1:0] slot_rel;
  wire [TEN-1:0] slot_rel_slot;
  wire [TEN-1:0] auto_admm;
  wire [TEN-1:0] pf_fault_ten;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  wire [TEN*DESCQ_CNT_W-1:0] queue_count;
  wire [TEN*CPLQ_CNT_W-1:0] cq_alloc_count;
  wire [TEN*CPLQ_CNT_W-1:0] cq_pending;
  wire [TEN*CREDIT_W-1:0] turn_credit;
  wire [TEN*TURN_Q_W-1:0] turn_quantum;
  wire turn_round;
  wire [TEN-1:0] turn_late;
  wire [CYC_W-1:0] turn_late_ops;
  wire choose_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TEN-1:0] gate = csr_ten_rst | csr_ten_in_rst;

  // The host changes a partition size only while its tenant is not counted, so a registered copy
  // keeps the host page off the drain offer.
  reg [TEN*ROOM_W-1:0] egr_size;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_size <= {(TEN * ROOM_W) {1'b0}};
    end else begin
      egr_size <= csr_host_egr_size;
    end
  end
  wire [QE_W*TEN-1:0] head_data;
  // ISSUE
  mtr_sched_issue #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cand_rdy            (cand_rdy),
      .cand_jid            (cand_jid),
      .cand_mod            (cand_mod),
      .cand_lay            (cand_lay),
      .cand_n              (cand_n),
      .cand_addr           (cand_addr),
      .cand_lastj          (cand_lastj),
      .cand_start          (cand_start),
      .cand_rsv            (cand_rsv),
      .cand_kind           (cand_kind),
      .cand_iter           (cand_iter),
      .cand_aslot          (cand_aslot),
      .cand_dl             (cand_dl),
      .cand_drain          (cand_drain),
      .choose_gnt          (choose_gnt),
      .choose_rsv          (choose_rsv),
      .gate                (gate),
      .host_rsv            (csr_host_rsv),
      .cand_cost           (cand_cost),
      .cand_tiles          (cand_tiles),
      .turn_credit         (turn_credit),
      .turn_quantum        (turn_quantum),
      .turn_round          (turn_round),
      .turn_late           (turn_late),
      .turn_late_ops       (turn_late_ops),
      .choose_slot         (choose_slot),
      .sch_ap_pf_valid     (sch_ap_pf_valid),
      .sch_ap_pf_tenant    (sch_ap_pf_tenant),
      .sch_ap_pf_job_start (sch_ap_pf_job_start),
      .sch_ap_pf_ul        (sch_ap_pf_ul),
      .sch_ap_pf_addr      (sch_ap_pf_addr),
      .sch_ap_pf_aslot     (sch_ap_pf_aslot),
      .ap_sch_pf_ready     (ap_sch_pf_ready),
      .ap_sch_pf_done      (ap_sch_pf_done),
      .ap_sch_pf_fault     (ap_sch_pf_fault),
      .ap_sch_pf_kind      (ap_sch_pf_kind),
      .sch_ap_pf_drop      (sch_ap_pf_drop),
      .pf_fault_ten        (pf_fault_ten),
      .slot_rel            (slot_rel),
      .slot_rel_slot       (slot_rel_slot),
      .auto_admm           (auto_admm),
      .adm_sch_tile_next   (adm_sch_tile_next),
      .sch_adm_start_valid (sch_adm_start_valid),
      .sch_adm_start_tenant(sch_adm_start_tenant),
      .sch_adm_start_aslot (sch_adm_start_aslot),
      .sch_adm_start_iter  (sch_adm_start_iter),
      .sch_adm_start_nvec  (sch_adm_start_nvec),
      .sch_adm_start_meta  (sch_adm_start_meta),
      .sch_ap_op_valid     (sch_ap_op_valid),
      .sch_ap_op_meta      (sch_ap_op_meta),
      .sch_io_rd_valid     (sch_io_rd_valid),
      .sch_io_rd_tenant    (sch_io_rd_tenant),
      .sch_io_lrd_valid    (sch_io_lrd_valid),
      .sch_io_lrd_tenant   (sch_io_lrd_tenant),
      .sch_adm_own_valid   (sch_adm_own_valid),
      .sch_adm_own_tenant  (sch_adm_own_tenant),
      .hold_busy           (hold_busy),
      .ten_item            (ten_item),
      .dl_commit           (dl_commit)
  );

  // ADMISSION, QUEUES AND JOBS
  mtr_sched_jobs #(
      .ANT        (ANT),
      .LAY        (LAY),
      .TEN        (TEN),
      .IDX_W      (IDX_W),
      .EL_W       (EL_W),
      .SPAN       (SPAN),
      .QE_W       (QE_W),
      .POS_W      (POS_W),
      .LPOS_W     (LPOS_W),
      .ROOM_W     (ROOM_W),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CQ_DEPTH   (CQ_DEPTH),
      .SYMS       (SYMS),
      .ID_W       (TEN_W),
      .AW         (CMEM_AW),
      .LAYER_W    (LAY_W),
      .META_W     (OPM_W),
      .DLQ_W      (DLQ_AW + 1),
      .SLOT_N     (ASLOTS)
  ) u_jobs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sym_stb              (sym_stb),
      .slot_stb             (slot_stb),
      .csr_ten_en           (csr_ten_en),
      .csr_ten_rst          (csr_ten_rst),
      .csr_ten_in_rst       (csr_ten_in_rst),
      .csr_host_rsv         (csr_host_rsv),
      .csr_host_sym_cycles  (csr_host_sym_cycles),
      .csr_cfg_ul_deadline  (csr_cfg_ul_deadline),
      .csr_cfg_dl_lead      (csr_cfg_dl_lead),
      .csr_host_fbud        (csr_host_fbud),
      .csr_host_cmem_base   (csr_host_cmem_base),
      .csr_host_cmem_limit  (csr_host_cmem_limit),
      .csr_cfg_nprb         (csr_cfg_nprb),
      .csr_cfg_bundle       (csr_cfg_bundle),
      .csr_cfg_kinds        (csr_cfg_kinds),
      .csr_cfg_admm_budget  (csr_cfg_admm_budget),
      .csr_sch_push_valid   (csr_sch_push_valid),
      .csr_sch_push_tenant  (csr_sch_push_tenant),
      .csr_sch_push_desc    (csr_sch_push_desc),
      .sch_csr_push_done    (sch_csr_push_done),
      .sch_csr_push_err     (sch_csr_push_err),
      .queue_count          (queue_count),
      .cq_alloc_count       (cq_alloc_count),
      .cq_pending           (cq_pending),
      .csr_sch_cq_pop       (csr_sch_cq_pop),
      .sch_csr_cq_head      (sch_csr_cq_head),
      .sch_csr_cq_count     (sch_csr_cq_count),
      .sch_csr_cnt_admit    (sch_csr_cnt_admit),
      .sch_csr_cnt_done     (sch_csr_cnt_done),
      .sch_csr_cnt_abort    (sch_csr_cnt_abort),
      .sch_csr_status       (sch_csr_status),
      .sch_csr_ev_valid     (sch_csr_ev_valid),
      .sch_csr_ev_tenant    (sch_csr_ev_tenant),
      .sch_csr_ev_src       (sch_csr_ev_src),
      .sch_csr_ev_code      (sch_csr_ev_code),
      .sch_csr_ev_tag       (sch_csr_ev_tag),
      .sch_csr_ev_info      (sch_csr_ev_info),
      .head_data            (head_data),
      .act_req              (act_req),
      .act_est              (act_est),
      .act_gnt              (act_gnt),
      .note_req             (note_req),
      .note_cancel          (note_cancel),
      .note_bank            (note_bank),
      .note_gnt             (note_gnt),
      .rel_req              (rel_req),
      .rel_bank             (rel_bank),
      .rel_gnt              (rel_gnt),
      .skip_req             (skip_req),
      .skip_cnt             (skip_cnt),
      .skip_gnt             (skip_gnt),
      .term_req             (term_req),
      .term_jid             (term_jid),
      .term_status          (term_status),
      .term_gnt             (term_gnt),
      .sch_gr_est_act       (sch_gr_est_act),
      .sch_gr_est_slot      (sch_gr_est_slot),
      .sch_gr_est_ngroups   (sch_gr_est_ngroups),
      .sch_gr_est_budget    (sch_gr_est_budget),
      .sch_gr_est_layers    (sch_gr_est_layers),
      .sch_gr_est_mask      (sch_gr_est_mask),
      .sch_gr_est_kind      (sch_gr_est_kind),
      .sch_gr_est_bank      (sch_gr_est_bank),
      .sch_gr_est_base      (sch_gr_est_base),
      .sch_gr_est_jid       (sch_gr_est_jid),
      .flt_sch_est_done     (flt_sch_est_done),
      .flt_sch_est_tenant   (flt_sch_est_tenant),
      .flt_sch_est_jid      (flt_sch_est_jid),
      .flt_sch_est_nfloor   (flt_sch_est_nfloor),
      .flt_sch_est_fault    (flt_sch_est_fault),
      .cm_sch_claim_ok      (cm_sch_claim_ok),
      .cm_sch_claim_bank    (cm_sch_claim_bank),
      .cm_sch_claim_base    (cm_sch_claim_base),
      .cm_sch_bind_ok       (cm_sch_bind_ok),
      .cm_sch_bind_bank     (cm_sch_bind_bank),
      .cm_sch_bind_base     (cm_sch_bind_base),
      .cm_sch_bind_kind     (cm_sch_bind_kind),
      .cm_sch_bind_layers   (cm_sch_bind_layers),
      .cm_sch_bind_mask     (cm_sch_bind_mask),
      .cm_sch_bind_bundle   (cm_sch_bind_bundle),
      .cm_sch_bind_prb0     (cm_sch_bind_prb0),
      .cm_sch_bind_nprb     (cm_sch_bind_nprb),
      .sch_io_rx_act        (sch_io_rx_act),
      .sch_io_rx_slot       (sch_io_rx_slot),
      .sch_io_rx_sym        (sch_io_rx_sym),
      .sch_io_rx_nvec       (sch_io_rx_nvec),
      .sch_io_rx_jid        (sch_io_rx_jid),
      .sch_io_rx_next_act   (sch_io_rx_next_act),
      .sch_io_rx_next_slot  (sch_io_rx_next_slot),
      .sch_io_rx_next_sym   (sch_io_rx_next_sym),
      .sch_io_rx_next_nvec  (sch_io_rx_next_nvec),
      .sch_io_rx_next_jid   (sch_io_rx_next_jid),
      .io_sch_rx_done       (io_sch_rx_done),
      .io_sch_rx_status     (io_sch_rx_status),
      .io_sch_avail         (io_sch_avail),
      .io_sch_egr_room      (io_sch_egr_room),
      .sch_io_open          (sch_io_open),
      .sch_io_open_jid      (sch_io_open_jid),
      .io_sch_closed_valid  (io_sch_closed_valid),
      .io_sch_closed_tenant (io_sch_closed_tenant),
      .io_sch_closed_jid    (io_sch_closed_jid),
      .io_sch_closed_status (io_sch_closed_status),
      .cand_rdy             (cand_rdy),
      .cand_dl              (cand_dl),
      .cand_jid             (cand_jid),
      .cand_mod             (cand_mod),
      .cand_lay             (cand_lay),
      .cand_n               (cand_n),
      .cand_addr            (cand_addr),
      .cand_lastj           (cand_lastj),
      .cand_start           (cand_start),
      .cand_rsv             (cand_rsv),
      .cand_kind            (cand_kind),
      .cand_iter            (cand_iter),
      .cand_aslot           (cand_aslot),
      .cand_cost            (cand_cost),
      .cand_tiles           (cand_tiles),
      .cand_drain           (cand_drain),
      .drain_jid            (drain_jid),
      .drain_egress         (drain_egress),
      .admit_term           (admit_term),
      .admit_jid            (admit_jid),
      .choose_gnt           (choose_gnt),
      .choose_rsv           (choose_rsv),
      .adm_sch_slot_busy    (adm_sch_slot_busy),
      .ap_sch_pf_tready     (ap_sch_pf_tready),
      .adm_sch_drain_cnt    (adm_sch_drain_cnt),
      .adm_sch_drain_aslot  (adm_sch_drain_aslot),
      .adm_sch_tile_wait    (adm_sch_tile_wait),
      .hold_busy            (hold_busy),
      .ten_item             (ten_item),
      .egr_size             (egr_size),
      .sch_adm_start_valid  (sch_adm_start_valid),
      .sch_adm_start_tenant (sch_adm_start_tenant),
      .sch_adm_start_aslot  (sch_adm_start_aslot),
      .sch_adm_start_meta   (sch_adm_start_meta),
      .slot_rel             (slot_rel),
      .slot_rel_slot        (slot_rel_slot),
      .auto_admm            (auto_admm),
      .pf_fault_ten         (pf_fault_ten),
      .sch_io_rd_valid      (sch_io_rd_valid),
      .sch_io_rd_tenant     (sch_io_rd_tenant),
      .sch_io_lrd_valid     (sch_io_lrd_valid),
      .sch_io_lrd_tenant    (sch_io_lrd_tenant),
      .sch_ap_op_meta       (sch_ap_op_meta),
      .dm_io_valid          (dm_io_valid),
      .dm_io_meta           (dm_io_meta),
      .dl_commit            (dl_commit),
      .sch_io_lrx_act       (sch_io_lrx_act),
      .sch_io_lrx_slot      (sch_io_lrx_slot),
      .sch_io_lrx_sym       (sch_io_lrx_sym),
      .sch_io_lrx_nvec      (sch_io_lrx_nvec),
      .sch_io_lrx_jid       (sch_io_lrx_jid),
      .sch_io_lrx_next_act  (sch_io_lrx_next_act),
      .sch_io_lrx_next_slot (sch_io_lrx_next_slot),
      .sch_io_lrx_next_sym  (sch_io_lrx_next_sym),
      .sch_io_lrx_next_nvec (sch_io_lrx_next_nvec),
      .sch_io_lrx_next_jid  (sch_io_lrx_next_jid),
      .io_sch_lrx_done      (io_sch_lrx_done),
      .io_sch_lrx_status    (io_sch_lrx_status),
      .io_sch_lavail        (io_sch_lavail),
      .sch_io_lskip_valid   (sch_io_lskip_valid),
      .sch_io_lskip_tenant  (sch_io_lskip_tenant),
      .sch_io_lskip_cnt     (sch_io_lskip_cnt),
      .sch_io_dopen         (sch_io_dopen),
      .sch_io_dopen_jid     (sch_io_dopen_jid),
      .sch_io_dopen_slot    (sch_io_dopen_slot),
      .sch_io_dopen_sym     (sch_io_dopen_sym),
      .sch_io_dterm_valid   (sch_io_dterm_valid),
      .sch_io_dterm_tenant  (sch_io_dterm_tenant),
      .sch_io_dterm_jid     (sch_io_dterm_jid),
      .sch_io_dterm_status  (sch_io_dterm_status),
      .io_sch_dclosed_valid (io_sch_dclosed_valid),
      .io_sch_dclosed_tenant(io_sch_dclosed_tenant),
      .io_sch_dclosed_jid   (io_sch_dclosed_jid),
      .io_sch_dclosed_status(io_sch_dclosed_status),
      .io_sch_dlq_room      (io_sch_dlq_room)
  );

  // LIVE TENANTS
  // An entry retires into the visible completion queue when it is written there.
  genvar gl;
  generate
    for (gl = 0; gl < TEN; gl = gl + 1) begin : g_live
      assign sch_csr_live[gl] = (cq_pending[gl*CPLQ_CNT_W+:CPLQ_CNT_W] != {CPLQ_CNT_W{1'b0}});
    end
  endgenerate

  // SHARED REQUESTS AND EVENTS
  mtr_sched_req #(
      .ANT (ANT),
      .LAY (LAY),
      .TEN (TEN),
      .QE_W(QE_W)
  ) u_req (
      .clk                 (clk),
      .rst_n               (rst_n),
      .act_req             (act_req),
      .act_est             (act_est),
      .act_gnt             (act_gnt),
      .head_data           (head_data),
      .note_req            (note_req),
      .note_cancel         (note_cancel),
      .note_bank           (note_bank),
      .note_gnt            (note_gnt),
      .rel_req             (rel_req),
      .rel_bank            (rel_bank),
      .rel_gnt             (rel_gnt),
      .skip_req            (skip_req),
      .skip_cnt            (skip_cnt),
      .skip_gnt            (skip_gnt),
      .term_req            (term_req),
      .term_jid            (term_jid),
      .term_status         (term_status),
      .term_gnt            (term_gnt),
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
      .sch_io_skip_valid   (sch_io_skip_valid),
      .sch_io_skip_tenant  (sch_io_skip_tenant),
      .sch_io_skip_cnt     (sch_io_skip_cnt),
      .sch_io_term_valid   (sch_io_term_valid),
      .sch_io_term_tenant  (sch_io_term_tenant),
      .sch_io_term_jid     (sch_io_term_jid),
      .sch_io_term_status  (sch_io_term_status)
  );


endmodule
