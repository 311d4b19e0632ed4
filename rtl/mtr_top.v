// Monterosso-MIMO top level, wiring only.

module mtr_top #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    sym_stb,
    slot_stb,
    ul_ant_s_tdata,
    ul_ant_s_tvalid,
    ul_ant_s_tready,
    ul_ant_s_tlast,
    ul_ant_s_tid,
    ul_ant_s_tuser,
    est_s_tdata,
    est_s_tvalid,
    est_s_tready,
    est_s_tlast,
    est_s_tid,
    est_s_tuser,
    lay_s_tdata,
    lay_s_tvalid,
    lay_s_tready,
    lay_s_tlast,
    lay_s_tid,
    lay_s_tuser,
    dl_ant_m_tdata,
    dl_ant_m_tvalid,
    dl_ant_m_tready,
    dl_ant_m_tlast,
    dl_ant_m_tid,
    dl_ant_m_tuser,
    llr_m_tdata,
    llr_m_tvalid,
    llr_m_tready,
    llr_m_tlast,
    llr_m_tdest,
    llr_m_tuser,
    llr_credit,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq_tenant,
    irq_host
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CMB_W = CMEM_AW + 1;
  localparam AING_CW = AING_AW + 1;
  localparam LING_CW = LING_AW + 1;
  localparam EGR_CW = EGR_AW + 1;
  localparam TRI_W = (LAY * (LAY + 1) / 2) * 48;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire sym_stb;
  input wire slot_stb;

  input wire [LANES*LANE_W-1:0] ul_ant_s_tdata;
  input wire [LANES-1:0] ul_ant_s_tvalid;
  output wire [LANES-1:0] ul_ant_s_tready;
  input wire [LANES-1:0] ul_ant_s_tlast;
  input wire [LANES*TID_W-1:0] ul_ant_s_tid;
  input wire [LANES*UL_TUSER_W-1:0] ul_ant_s_tuser;

  input wire [LVEC_W-1:0] est_s_tdata;
  input wire est_s_tvalid;
  output wire est_s_tready;
  input wire est_s_tlast;
  input wire [TID_W-1:0] est_s_tid;
  input wire [EST_TUSER_W-1:0] est_s_tuser;

  input wire [LVEC_W-1:0] lay_s_tdata;
  input wire lay_s_tvalid;
  output wire lay_s_tready;
  input wire lay_s_tlast;
  input wire [TID_W-1:0] lay_s_tid;
  input wire [UL_TUSER_W-1:0] lay_s_tuser;

  output wire [LANES*LANE_W-1:0] dl_ant_m_tdata;
  output wire [LANES-1:0] dl_ant_m_tvalid;
  input wire [LANES-1:0] dl_ant_m_tready;
  output wire [LANES-1:0] dl_ant_m_tlast;
  output wire [LANES*TID_W-1:0] dl_ant_m_tid;
  output wire [LANES*DL_TUSER_W-1:0] dl_ant_m_tuser;

  output wire [LLR_BEAT_W-1:0] llr_m_tdata;
  output wire llr_m_tvalid;
  input wire llr_m_tready;
  output wire llr_m_tlast;
  output wire [TID_W-1:0] llr_m_tdest;
  output wire [LLR_TUSER_W-1:0] llr_m_tuser;
  input wire [TEN-1:0] llr_credit;

  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_AW-1:0] paddr;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire [TEN-1:0] irq_tenant;
  output wire irq_host;

  // RESET
  wire rst_n_sync;

  // CONFIGURATION
  wire [TEN-1:0] csr_ten_en;
  wire [TEN-1:0] csr_ten_rst;
  wire [TEN-1:0] csr_ten_in_rst;
  wire [TEN-1:0] csr_ten_rst_next;
  wire [TEN-1:0] csr_ten_in_rst_next;
  wire [TEN*16-1:0] csr_host_rsv;
  wire [TEN*8-1:0] csr_host_fbud;
  wire [TEN*CMB_W-1:0] csr_host_cmem_base;
  wire [TEN*CMB_W-1:0] csr_host_cmem_limit;
  wire [TEN*AING_CW-1:0] csr_host_aing_base;
  wire [TEN*AING_CW-1:0] csr_host_aing_size;
  wire [TEN*LING_CW-1:0] csr_host_ling_base;
  wire [TEN*LING_CW-1:0] csr_host_ling_size;
  wire [TEN*EGR_CW-1:0] csr_host_egr_base;
  wire [TEN*EGR_CW-1:0] csr_host_egr_size;
  wire [TEN*8-1:0] csr_host_rate;
  wire [15:0] csr_host_sym_cycles;
  wire [TEN*9-1:0] csr_cfg_nprb;
  wire [TEN*2-1:0] csr_cfg_bundle;
  wire [TEN*4-1:0] csr_cfg_kinds;
  wire [TEN*32-1:0] csr_cfg_rho;
  wire [TEN*32-1:0] csr_cfg_floor;
  wire [TEN*16-1:0] csr_cfg_llr_scale;
  wire [TEN*16-1:0] csr_cfg_ul_deadline;
  wire [TEN*16-1:0] csr_cfg_dl_lead;
  wire [TEN*8-1:0] csr_cfg_admm_budget;
  wire [TEN*32-1:0] csr_cfg_auto_thr;

  // MTR_CSR, DOWNLINK AND ZF
  wire [TEN*32-1:0] csr_cfg_zf_sigma2;
  wire [TEN*32-1:0] csr_cfg_zf_power;
  wire [TEN*ANT*32-1:0] csr_cfg_dl_gain;
  wire [TEN*ANT*32-1:0] csr_cfg_dl_gain_shadow;
  wire [TEN-1:0] csr_cfg_dl_gain_pending;
  wire [TEN-1:0] dlo_csr_gain_take;
  wire csr_dlo_rd_valid;
  wire [TEN_W-1:0] csr_dlo_rd_tenant;
  wire csr_dlo_rd_sel;
  wire [ANT_IDX_W-1:0] csr_dlo_rd_ant;

  // MTR_IO, DOWNLINK
  wire [TEN-1:0] io_sch_lrx_done;
  wire [TEN*4-1:0] io_sch_lrx_status;
  wire [TEN*(LING_AW+1)-1:0] io_sch_lavail;
  wire [LVEC_W-1:0] io_ap_lvec;
  wire io_sch_dclosed_valid;
  wire [TEN_W-1:0] io_sch_dclosed_tenant;
  wire [3:0] io_sch_dclosed_jid;
  wire [3:0] io_sch_dclosed_status;
  wire [DLQ_AW:0] io_sch_dlq_room;

  // MTR_DLOUT
  wire dlo_io_valid;
  wire [OPM_W-1:0] dlo_io_meta;
  wire [AVEC_W-1:0] dlo_io_vec;
  wire [31:0] dlo_csr_rd_data;
  wire [TEN-1:0] dlo_csr_report;
  wire [3:0] dlo_csr_report_jid;
  wire [TEN-1:0] dlo_csr_clip;

  // APB SIDE OF THE SCHEDULER
  wire csr_sch_push_valid;
  wire [TEN_W-1:0] csr_sch_push_tenant;
  wire [95:0] csr_sch_push_desc;
  wire sch_csr_push_done;
  wire [3:0] sch_csr_push_err;
  wire [TEN-1:0] csr_sch_cq_pop;
  wire [TEN*32-1:0] sch_csr_cq_head;
  wire [TEN*5-1:0] sch_csr_cq_count;
  wire [TEN*32-1:0] sch_csr_status;
  wire [TEN-1:0] sch_csr_live;
  wire [TEN-1:0] io_csr_egr_busy;
  wire [TEN-1:0] sch_csr_cnt_admit;
  wire [TEN-1:0] sch_csr_cnt_done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TEN-1:0] sch_csr_cnt_abort;  // the register page counts aborts per cause from the events
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  wire sch_csr_ev_valid;
  wire [TEN_W-1:0] sch_csr_ev_tenant;
  wire [3:0] sch_csr_ev_src;
  wire [3:0] sch_csr_ev_code;
  wire [7:0] sch_csr_ev_tag;
  wire [15:0] sch_csr_ev_info;
  wire io_csr_ev_valid;
  wire [TEN_W-1:0] io_csr_ev_tenant;
  wire [3:0] io_csr_ev_src;
  wire [3:0] io_csr_ev_code;
  wire [7:0] io_csr_ev_tag;
  wire [15:0] io_csr_ev_info;
  wire gr_csr_ev_valid;
  wire [TEN_W-1:0] gr_csr_ev_tenant;
  wire [3:0] gr_csr_ev_src;
  wire [3:0] gr_csr_ev_code;
  wire [7:0] gr_csr_ev_tag;
  wire [15:0] gr_csr_ev_info;
  wire ldl_csr_ev_valid;
  wire [TEN_W-1:0] ldl_csr_ev_tenant;
  wire [3:0] ldl_csr_ev_src;
  wire [3:0] ldl_csr_ev_code;
  wire [7:0] ldl_csr_ev_tag;
  wire [15:0] ldl_csr_ev_info;
  wire cm_csr_ev_valid;
  wire [TEN_W-1:0] cm_csr_ev_tenant;
  wire [3:0] cm_csr_ev_src;
  wire [3:0] cm_csr_ev_code;
  wire [7:0] cm_csr_ev_tag;
  wire [15:0] cm_csr_ev_info;

  // COUNTER PULSES AND RANKING
  wire [TEN-1:0] io_csr_cnt_drop;
  wire [TEN-1:0] io_csr_cnt_lay_drop;
  wire io_csr_host_lockstep;
  wire [TEN-1:0] gr_csr_cnt_est_drop;
  wire [TEN-1:0] ldl_csr_cnt_floor;
  wire [TEN-1:0] cm_csr_cnt_rdfault;
  wire [TEN-1:0] cm_csr_cnt_wrfault;
  wire [TEN-1:0] gr_csr_rank_valid;
  wire [TEN*LAY*LAY_IDX_W-1:0] gr_csr_rank;

  // EST JOBS
  wire [TEN-1:0] sch_gr_est_act;
  wire [TEN*8-1:0] sch_gr_est_slot;
  wire [TEN*8-1:0] sch_gr_est_ngroups;
  wire [TEN*8-1:0] sch_gr_est_budget;
  wire [TEN*LAY_W-1:0] sch_gr_est_layers;
  wire [TEN*4-1:0] sch_gr_est_mask;
  wire [TEN*2-1:0] sch_gr_est_kind;
  wire [TEN-1:0] sch_gr_est_bank;
  wire [TEN*CMEM_AW-1:0] sch_gr_est_base;
  wire [TEN*4-1:0] sch_gr_est_jid;

  // GRAM TO LDL
  wire gr_ldl_valid;
  wire ldl_gr_ready;
  wire [TRI_W-1:0] gr_ldl_gram;
  wire [5:0] gr_ldl_exp;
  wire [23:0] gr_ldl_rho;
  wire [23:0] gr_ldl_floor;
  wire [TEN_W-1:0] gr_ldl_tenant;
  wire [3:0] gr_ldl_jid;
  wire [GROUP_W-1:0] gr_ldl_group;
  wire gr_ldl_lastg;
  wire [1:0] gr_ldl_kind;
  wire [LAY_W-1:0] gr_ldl_layers;
  wire [3:0] gr_ldl_mask;
  wire gr_ldl_bank;
  wire [CMEM_AW-1:0] gr_ldl_base;
  wire [1:0] gr_ldl_hslot;

  // LDL TO FILT
  wire ldl_flt_valid;
  wire flt_ldl_ready;
  wire [LAY_IDX_W-1:0] ldl_flt_row;
  wire ldl_flt_last;
  wire [LAY*48-1:0] ldl_flt_linv;
  wire [23:0] ldl_flt_dinv_mant;
  wire [4:0] ldl_flt_dinv_exp;
  wire [23:0] ldl_flt_pivot;
  wire [23:0] ldl_flt_delta;
  wire [5:0] ldl_flt_exp;
  wire [23:0] ldl_flt_rho;
  wire [23:0] ldl_flt_minpiv;
  wire ldl_flt_floor;
  wire [TEN_W-1:0] ldl_flt_tenant;
  wire [3:0] ldl_flt_jid;
  wire [GROUP_W-1:0] ldl_flt_group;
  wire ldl_flt_lastg;
  wire [1:0] ldl_flt_kind;
  wire [LAY_W-1:0] ldl_flt_layers;
  wire [3:0] ldl_flt_mask;
  wire ldl_flt_bank;
  wire [CMEM_AW-1:0] ldl_flt_base;
  wire [1:0] ldl_flt_hslot;

  // GRAM, LDL AND FILT SOFT RESET
  wire gr_ldl_drop;
  wire [GROUP_W-1:0] gr_ldl_ngroups;
  wire [GROUP_W-1:0] ldl_flt_ngroups;

  // JOB SETTINGS WITH THE GROUP TAG
  wire [ZF_CFG_W-1:0] gr_ldl_zf_power;
  wire [TCFG_W-1:0] gr_ldl_auto_thr;
  wire [GROUP_W-1:0] gr_ldl_admm_budget;
  wire [ZF_CFG_W-1:0] ldl_flt_zf_power;
  wire [TCFG_W-1:0] ldl_flt_auto_thr;
  wire [GROUP_W-1:0] ldl_flt_admm_budget;

  // FILT AUTO CHOICE
  wire flt_csr_auto_valid;
  wire [TEN_W-1:0] flt_csr_auto_tenant;
  wire flt_csr_auto_bank;
  wire flt_csr_auto_admm;
  wire ldl_flt_drop;
  wire ldl_gr_hb_free;
  wire [1:0] ldl_gr_hb_free_slot;

  // H BUFFER
  wire flt_gr_hb_re;
  wire [HBUF_AW-1:0] flt_gr_hb_raddr;
  wire [LVEC_W-1:0] gr_flt_hb_rdata;
  wire flt_gr_hb_free;
  wire [1:0] flt_gr_hb_free_slot;

  // FILT TO CMEM AND SCHEDULER
  wire flt_cm_wr_valid;
  wire [TEN_W-1:0] flt_cm_wr_tenant;
  wire [CMEM_AW-1:0] flt_cm_wr_addr;
  wire [CMEM_W-1:0] flt_cm_wr_data;
  wire cm_flt_fault;
  wire [TEN_W-1:0] cm_flt_fault_tenant;
  wire flt_sch_est_done;
  wire [TEN_W-1:0] flt_sch_est_tenant;
  wire [3:0] flt_sch_est_jid;
  wire [7:0] flt_sch_est_nfloor;
  wire flt_sch_est_fault;

  // BANKS

  // INGRESS AND EGRESS CONTROL
  wire [TEN-1:0] sch_io_rx_act;
  wire [TEN*SLOT_W-1:0] sch_io_rx_slot;
  wire [TEN*SYM_W-1:0] sch_io_rx_sym;
  wire [TEN*12-1:0] sch_io_rx_nvec;
  wire [TEN*4-1:0] sch_io_rx_jid;
  wire [TEN-1:0] sch_io_rx_next_act;
  wire [TEN*SLOT_W-1:0] sch_io_rx_next_slot;
  wire [TEN*SYM_W-1:0] sch_io_rx_next_sym;
  wire [TEN*12-1:0] sch_io_rx_next_nvec;
  wire [TEN*4-1:0] sch_io_rx_next_jid;
  wire [TEN-1:0] io_sch_rx_done;
  wire [TEN*4-1:0] io_sch_rx_status;
  wire [TEN*AING_CW-1:0] io_sch_avail;
  wire sch_io_rd_valid;
  wire [TEN_W-1:0] sch_io_rd_tenant;
  wire sch_io_skip_valid;
  wire [TEN_W-1:0] sch_io_skip_tenant;
  wire [AING_CW-1:0] sch_io_skip_cnt;
  wire [TEN*EGR_CW-1:0] io_sch_egr_room;
  wire [TEN-1:0] sch_io_open;
  wire [TEN*4-1:0] sch_io_open_jid;
  wire sch_io_term_valid;
  wire [TEN_W-1:0] sch_io_term_tenant;
  wire [3:0] sch_io_term_jid;
  wire [3:0] sch_io_term_status;
  wire io_sch_closed_valid;
  wire [TEN_W-1:0] io_sch_closed_tenant;
  wire [3:0] io_sch_closed_jid;
  wire [3:0] io_sch_closed_status;

  // ARRAY PATH
  wire sch_ap_pf_valid;
  wire [TEN_W-1:0] sch_ap_pf_tenant;
  wire sch_ap_pf_job_start;
  wire sch_ap_pf_ul;
  wire [CMEM_AW-1:0] sch_ap_pf_addr;
  wire ap_sch_pf_ready;
  wire ap_sch_pf_done;
  wire ap_sch_pf_fault;
  wire sch_ap_pf_drop;
  wire sch_ap_op_valid;
  wire [OPM_W-1:0] sch_ap_op_meta;
  wire [AVEC_W-1:0] io_ap_vec;
  wire sch_cm_claim_valid;
  wire [TEN_W-1:0] sch_cm_claim_tenant;
  wire [SLOT_W-1:0] sch_cm_claim_slot;
  wire [1:0] sch_cm_claim_kind;
  wire [LAY_W-1:0] sch_cm_claim_layers;
  wire [3:0] sch_cm_claim_mask;
  wire [1:0] sch_cm_claim_bundle;
  wire [PRB_W-1:0] sch_cm_claim_prb0;
  wire [PRB_W-1:0] sch_cm_claim_nprb;
  wire sch_cm_ready_valid;
  wire [TEN_W-1:0] sch_cm_ready_tenant;
  wire sch_cm_ready_bank;
  wire sch_cm_cancel_valid;
  wire [TEN_W-1:0] sch_cm_cancel_tenant;
  wire sch_cm_cancel_bank;
  wire sch_cm_bind_valid;
  wire [TEN_W-1:0] sch_cm_bind_tenant;
  wire [SLOT_W-1:0] sch_cm_bind_slot;
  wire sch_cm_rel_valid;
  wire [TEN_W-1:0] sch_cm_rel_tenant;
  wire sch_cm_rel_bank;
  wire cm_sch_claim_ok;
  wire cm_sch_claim_bank;
  wire [CMEM_AW-1:0] cm_sch_claim_base;
  wire cm_sch_bind_ok;
  wire cm_sch_bind_bank;
  wire [CMEM_AW-1:0] cm_sch_bind_base;
  wire [1:0] cm_sch_bind_kind;
  wire [LAY_W-1:0] cm_sch_bind_layers;
  wire [3:0] cm_sch_bind_mask;
  wire [1:0] cm_sch_bind_bundle;
  wire [PRB_W-1:0] cm_sch_bind_prb0;
  wire [PRB_W-1:0] cm_sch_bind_nprb;
  wire ap_cm_rd_valid;
  wire [TEN_W-1:0] ap_cm_rd_tenant;
  wire [CMEM_AW-1:0] ap_cm_rd_addr;
  wire cm_ap_rd_valid;
  wire [CMEM_W-1:0] cm_ap_rd_data;
  wire cm_ap_rd_fault;
  wire ap_dm_hdr_valid;
  wire [CMEM_W-1:0] ap_dm_hdr;
  wire [TEN_W-1:0] ap_dm_hdr_tenant;
  wire ap_dm_hdr_job_start;
  wire ap_dm_hdr_ul;
  wire ap_dm_valid;
  wire [OPM_W-1:0] ap_dm_meta;
  wire [LVEC_W-1:0] ap_dm_x;

  // MTR_APPLY
  wire ap_dm_hdr_aslot;
  wire ap_dm_busy_next;
  wire ap_adm_valid;
  wire [ADM_TAG_W-1:0] ap_adm_tag;
  wire [TVEC_W-1:0] ap_adm_x;
  wire ap_sch_pf_tready;
  wire [1:0] ap_sch_pf_kind;
  wire ap_dl_valid;
  wire [OPM_W-1:0] ap_dl_meta;
  wire ap_dl_job_start;
  wire [AVEC_W-1:0] ap_dl_y;
  wire dm_io_valid;
  wire [OPM_W-1:0] dm_io_meta;
  wire [LLR_VEC_W-1:0] dm_io_llr;

  // MTR_SCHED, DOWNLINK
  wire [TEN-1:0] sch_io_lrx_act;
  wire [TEN*8-1:0] sch_io_lrx_slot;
  wire [TEN*4-1:0] sch_io_lrx_sym;
  wire [TEN*12-1:0] sch_io_lrx_nvec;
  wire [TEN*4-1:0] sch_io_lrx_jid;
  wire [TEN-1:0] sch_io_lrx_next_act;
  wire [TEN*8-1:0] sch_io_lrx_next_slot;
  wire [TEN*4-1:0] sch_io_lrx_next_sym;
  wire [TEN*12-1:0] sch_io_lrx_next_nvec;
  wire [TEN*4-1:0] sch_io_lrx_next_jid;
  wire sch_io_lrd_valid;
  wire [TEN_W-1:0] sch_io_lrd_tenant;
  wire sch_io_lskip_valid;
  wire [TEN_W-1:0] sch_io_lskip_tenant;
  wire [LING_AW:0] sch_io_lskip_cnt;
  wire [TEN-1:0] sch_io_dopen;
  wire [TEN*4-1:0] sch_io_dopen_jid;
  wire [TEN*8-1:0] sch_io_dopen_slot;
  wire [TEN*4-1:0] sch_io_dopen_sym;
  wire sch_io_dterm_valid;
  wire [TEN_W-1:0] sch_io_dterm_tenant;
  wire [3:0] sch_io_dterm_jid;
  wire [3:0] sch_io_dterm_status;

  // MTR_SCHED, ADMM BATCHES
  wire sch_ap_pf_aslot;
  wire sch_adm_start_valid;
  wire [TEN_W-1:0] sch_adm_start_tenant;
  wire sch_adm_start_aslot;
  wire [ITER_W-1:0] sch_adm_start_iter;
  wire [BATCH_W-1:0] sch_adm_start_nvec;
  wire [OPM_W-1:0] sch_adm_start_meta;

  // MTR_ADMM
  wire [TEN*ASLOTS-1:0] adm_sch_slot_busy;
  wire adm_sch_tile_next;
  wire sch_adm_own_valid;
  wire [TEN_W-1:0] sch_adm_own_tenant;
  wire [TEN*BATCH_W-1:0] adm_sch_drain_cnt;
  wire [TEN-1:0] adm_sch_drain_aslot;
  wire [TEN-1:0] adm_sch_tile_wait;
  wire adm_ap_tile_valid;
  wire adm_ap_tile_first;
  wire [ADM_TAG_W-1:0] adm_ap_tile_tag;
  wire [TVEC_W-1:0] adm_ap_u;
  wire [TEN-1:0] adm_csr_cnt_iter;
  wire adm_dm_valid;
  wire [OPM_W-1:0] adm_dm_meta;
  wire [LVEC_W-1:0] adm_dm_x;

  // RESET SYNCHRONIZER
  mtr_rst_sync u_rst_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // STREAM INPUT READY
  // No stream input accepts a beat in reset. The gate sits here, after the synchronizer register,
  // so that no unit has a path from its reset input to an output. The ingress streams never stall.
  wire gr_est_s_tready;

  assign ul_ant_s_tready = {LANES{rst_n_sync}};
  assign lay_s_tready = rst_n_sync;
  assign est_s_tready = rst_n_sync && gr_est_s_tready;

  // REGISTERS
  mtr_csr #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .slot_stb           (slot_stb),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq_tenant         (irq_tenant),
      .irq_host           (irq_host),
      .csr_ten_en         (csr_ten_en),
      .csr_ten_rst        (csr_ten_rst),
      .csr_ten_in_rst     (csr_ten_in_rst),
      .csr_ten_rst_next   (csr_ten_rst_next),
      .csr_ten_in_rst_next(csr_ten_in_rst_next),
      .csr_host_rsv       (csr_host_rsv),
      .csr_host_fbud      (csr_host_fbud),
      .csr_host_cmem_base (csr_host_cmem_base),
      .csr_host_cmem_limit(csr_host_cmem_limit),
      .csr_host_aing_base (csr_host_aing_base),
      .csr_host_aing_size (csr_host_aing_size),
      .csr_host_ling_base (csr_host_ling_base),
      .csr_host_ling_size (csr_host_ling_size),
      .csr_host_egr_base  (csr_host_egr_base),
      .csr_host_egr_size  (csr_host_egr_size),
      .csr_host_rate      (csr_host_rate),
      .csr_host_sym_cycles(csr_host_sym_cycles),
      .csr_cfg_nprb       (csr_cfg_nprb),
      .csr_cfg_bundle     (csr_cfg_bundle),
      .csr_cfg_kinds      (csr_cfg_kinds),
      .csr_cfg_rho        (csr_cfg_rho),
      .csr_cfg_floor      (csr_cfg_floor),
      .csr_cfg_llr_scale  (csr_cfg_llr_scale),
      .csr_cfg_ul_deadline(csr_cfg_ul_deadline),
      .csr_cfg_dl_lead    (csr_cfg_dl_lead),
      .csr_cfg_admm_budget(csr_cfg_admm_budget),
      .csr_cfg_auto_thr   (csr_cfg_auto_thr),
      .csr_cfg_zf_sigma2  (csr_cfg_zf_sigma2),
      .csr_cfg_zf_power   (csr_cfg_zf_power),
      .csr_cfg_dl_gain    (csr_cfg_dl_gain),
      .csr_cfg_dl_gain_shadow(csr_cfg_dl_gain_shadow),
      .csr_cfg_dl_gain_pending(csr_cfg_dl_gain_pending),
      .dlo_csr_gain_take  (dlo_csr_gain_take),
      .csr_sch_push_valid (csr_sch_push_valid),
      .csr_sch_push_tenant(csr_sch_push_tenant),
      .csr_sch_push_desc  (csr_sch_push_desc),
      .sch_csr_push_done  (sch_csr_push_done),
      .sch_csr_push_err   (sch_csr_push_err),
      .csr_sch_cq_pop     (csr_sch_cq_pop),
      .sch_csr_cq_head    (sch_csr_cq_head),
      .sch_csr_cq_count   (sch_csr_cq_count),
      .sch_csr_status     (sch_csr_status),
      .sch_csr_live       (sch_csr_live),
      .io_csr_egr_busy    (io_csr_egr_busy),
      .ev_valid           ({cm_csr_ev_valid, ldl_csr_ev_valid, gr_csr_ev_valid, io_csr_ev_valid,
                            sch_csr_ev_valid}),
      .ev_tenant          ({cm_csr_ev_tenant, ldl_csr_ev_tenant, gr_csr_ev_tenant, io_csr_ev_tenant,
                            sch_csr_ev_tenant}),
      .ev_src             ({cm_csr_ev_src, ldl_csr_ev_src, gr_csr_ev_src, io_csr_ev_src,
                            sch_csr_ev_src}),
      .ev_code            ({cm_csr_ev_code, ldl_csr_ev_code, gr_csr_ev_code, io_csr_ev_code,
                            sch_csr_ev_code}),
      .ev_tag             ({cm_csr_ev_tag, ldl_csr_ev_tag, gr_csr_ev_tag, io_csr_ev_tag,
                            sch_csr_ev_tag}),
      .ev_info            ({cm_csr_ev_info, ldl_csr_ev_info, gr_csr_ev_info, io_csr_ev_info,
                            sch_csr_ev_info}),
      .sch_csr_cnt_admit  (sch_csr_cnt_admit),
      .sch_csr_cnt_done   (sch_csr_cnt_done),
      .io_csr_cnt_drop    (io_csr_cnt_drop),
      .io_csr_cnt_lay_drop(io_csr_cnt_lay_drop),
      .gr_csr_cnt_est_drop(gr_csr_cnt_est_drop),
      .ldl_csr_cnt_floor  (ldl_csr_cnt_floor),
      .cm_csr_cnt_rdfault (cm_csr_cnt_rdfault),
      .cm_csr_cnt_wrfault (cm_csr_cnt_wrfault),
      .io_csr_host_lockstep(io_csr_host_lockstep),
      .gr_csr_rank_valid  (gr_csr_rank_valid),
      .gr_csr_rank        (gr_csr_rank),
      .adm_csr_cnt_iter   (adm_csr_cnt_iter),
      .flt_csr_auto_valid (flt_csr_auto_valid),
      .flt_csr_auto_tenant(flt_csr_auto_tenant),
      .flt_csr_auto_bank  (flt_csr_auto_bank),
      .flt_csr_auto_admm  (flt_csr_auto_admm),
      .csr_dlo_rd_valid   (csr_dlo_rd_valid),
      .csr_dlo_rd_tenant  (csr_dlo_rd_tenant),
      .csr_dlo_rd_sel     (csr_dlo_rd_sel),
      .csr_dlo_rd_ant     (csr_dlo_rd_ant),
      .dlo_csr_rd_data    (dlo_csr_rd_data),
      .dlo_csr_report     (dlo_csr_report),
      .dlo_csr_report_jid (dlo_csr_report_jid),
      .dlo_csr_clip       (dlo_csr_clip)
  );

  // STREAMS
  mtr_io #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_io (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .ul_ant_s_tdata      (ul_ant_s_tdata),
      .ul_ant_s_tvalid     (ul_ant_s_tvalid),
      .ul_ant_s_tlast      (ul_ant_s_tlast),
      .ul_ant_s_tid        (ul_ant_s_tid),
      .ul_ant_s_tuser      (ul_ant_s_tuser),
      .lay_s_tdata         (lay_s_tdata),
      .lay_s_tvalid        (lay_s_tvalid),
      .lay_s_tlast         (lay_s_tlast),
      .lay_s_tid           (lay_s_tid),
      .lay_s_tuser         (lay_s_tuser),
      .dl_ant_m_tdata      (dl_ant_m_tdata),
      .dl_ant_m_tvalid     (dl_ant_m_tvalid),
      .dl_ant_m_tready     (dl_ant_m_tready),
      .dl_ant_m_tlast      (dl_ant_m_tlast),
      .dl_ant_m_tid        (dl_ant_m_tid),
      .dl_ant_m_tuser      (dl_ant_m_tuser),
      .llr_m_tdata         (llr_m_tdata),
      .llr_m_tvalid        (llr_m_tvalid),
      .llr_m_tready        (llr_m_tready),
      .llr_m_tlast         (llr_m_tlast),
      .llr_m_tdest         (llr_m_tdest),
      .llr_m_tuser         (llr_m_tuser),
      .llr_credit          (llr_credit),
      .csr_host_aing_base  (csr_host_aing_base),
      .csr_host_aing_size  (csr_host_aing_size),
      .csr_host_ling_base  (csr_host_ling_base),
      .csr_host_ling_size  (csr_host_ling_size),
      .csr_host_egr_base   (csr_host_egr_base),
      .csr_host_egr_size   (csr_host_egr_size),
      .csr_host_rate       (csr_host_rate),
      .csr_ten_en          (csr_ten_en),
      .csr_ten_rst_next         (csr_ten_rst_next),
      .csr_ten_in_rst_next(csr_ten_in_rst_next),
      .sch_csr_live        (sch_csr_live),
      .io_csr_egr_busy     (io_csr_egr_busy),
      .io_csr_ev_valid     (io_csr_ev_valid),
      .io_csr_ev_tenant    (io_csr_ev_tenant),
      .io_csr_ev_src       (io_csr_ev_src),
      .io_csr_ev_code      (io_csr_ev_code),
      .io_csr_ev_tag       (io_csr_ev_tag),
      .io_csr_ev_info      (io_csr_ev_info),
      .io_csr_host_lockstep(io_csr_host_lockstep),
      .io_csr_cnt_drop     (io_csr_cnt_drop),
      .io_csr_cnt_lay_drop (io_csr_cnt_lay_drop),
      .sch_io_rx_act       (sch_io_rx_act),
      .sch_io_rx_slot      (sch_io_rx_slot),
      .sch_io_rx_sym       (sch_io_rx_sym),
      .sch_io_rx_nvec      (sch_io_rx_nvec),
      .sch_io_rx_jid       (sch_io_rx_jid),
      .sch_io_rx_next_act  (sch_io_rx_next_act),
      .sch_io_rx_next_slot (sch_io_rx_next_slot),
      .sch_io_rx_next_sym  (sch_io_rx_next_sym),
      .sch_io_rx_next_nvec (sch_io_rx_next_nvec),
      .sch_io_rx_next_jid  (sch_io_rx_next_jid),
      .io_sch_rx_done      (io_sch_rx_done),
      .io_sch_rx_status    (io_sch_rx_status),
      .io_sch_avail        (io_sch_avail),
      .sch_io_rd_valid     (sch_io_rd_valid),
      .sch_io_rd_tenant    (sch_io_rd_tenant),
      .io_ap_vec           (io_ap_vec),
      .sch_io_skip_valid   (sch_io_skip_valid),
      .sch_io_skip_tenant  (sch_io_skip_tenant),
      .sch_io_skip_cnt     (sch_io_skip_cnt),
      .io_sch_egr_room     (io_sch_egr_room),
      .sch_io_open         (sch_io_open),
      .sch_io_open_jid     (sch_io_open_jid),
      .dm_io_valid         (dm_io_valid),
      .dm_io_meta          (dm_io_meta),
      .dm_io_llr           (dm_io_llr),
      .sch_io_term_valid   (sch_io_term_valid),
      .sch_io_term_tenant  (sch_io_term_tenant),
      .sch_io_term_jid     (sch_io_term_jid),
      .sch_io_term_status  (sch_io_term_status),
      .io_sch_closed_valid (io_sch_closed_valid),
      .io_sch_closed_tenant(io_sch_closed_tenant),
      .io_sch_closed_jid   (io_sch_closed_jid),
      .io_sch_closed_status(io_sch_closed_status),
      .sch_io_lrx_act      (sch_io_lrx_act),
      .sch_io_lrx_slot     (sch_io_lrx_slot),
      .sch_io_lrx_sym      (sch_io_lrx_sym),
      .sch_io_lrx_nvec     (sch_io_lrx_nvec),
      .sch_io_lrx_jid      (sch_io_lrx_jid),
      .sch_io_lrx_next_act (sch_io_lrx_next_act),
      .sch_io_lrx_next_slot(sch_io_lrx_next_slot),
      .sch_io_lrx_next_sym (sch_io_lrx_next_sym),
      .sch_io_lrx_next_nvec(sch_io_lrx_next_nvec),
      .sch_io_lrx_next_jid (sch_io_lrx_next_jid),
      .io_sch_lrx_done     (io_sch_lrx_done),
      .io_sch_lrx_status   (io_sch_lrx_status),
      .io_sch_lavail       (io_sch_lavail),
      .sch_io_lrd_valid    (sch_io_lrd_valid),
      .sch_io_lrd_tenant   (sch_io_lrd_tenant),
      .io_ap_lvec          (io_ap_lvec),
      .sch_io_lskip_valid  (sch_io_lskip_valid),
      .sch_io_lskip_tenant (sch_io_lskip_tenant),
      .sch_io_lskip_cnt    (sch_io_lskip_cnt),
      .dlo_io_valid        (dlo_io_valid),
      .dlo_io_meta         (dlo_io_meta),
      .dlo_io_vec          (dlo_io_vec),
      .sch_io_dopen        (sch_io_dopen),
      .sch_io_dopen_jid    (sch_io_dopen_jid),
      .sch_io_dopen_slot   (sch_io_dopen_slot),
      .sch_io_dopen_sym    (sch_io_dopen_sym),
      .sch_io_dterm_valid  (sch_io_dterm_valid),
      .sch_io_dterm_tenant (sch_io_dterm_tenant),
      .sch_io_dterm_jid    (sch_io_dterm_jid),
      .sch_io_dterm_status (sch_io_dterm_status),
      .io_sch_dclosed_valid(io_sch_dclosed_valid),
      .io_sch_dclosed_tenant(io_sch_dclosed_tenant),
      .io_sch_dclosed_jid  (io_sch_dclosed_jid),
      .io_sch_dclosed_status(io_sch_dclosed_status),
      .io_sch_dlq_room     (io_sch_dlq_room)
  );

  // DL OUTPUT SCALING
  mtr_dlout #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_dlout (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .csr_ten_rst       (csr_ten_rst),
      .csr_ten_in_rst    (csr_ten_in_rst),
      .csr_cfg_dl_gain   (csr_cfg_dl_gain),
      .csr_cfg_dl_gain_shadow(csr_cfg_dl_gain_shadow),
      .csr_cfg_dl_gain_pending(csr_cfg_dl_gain_pending),
      .dlo_csr_gain_take (dlo_csr_gain_take),
      .ap_dl_valid       (ap_dl_valid),
      .ap_dl_meta        (ap_dl_meta),
      .ap_dl_job_start   (ap_dl_job_start),
      .ap_dl_y           (ap_dl_y),
      .dlo_io_valid      (dlo_io_valid),
      .dlo_io_meta       (dlo_io_meta),
      .dlo_io_vec        (dlo_io_vec),
      .csr_dlo_rd_valid  (csr_dlo_rd_valid),
      .csr_dlo_rd_tenant (csr_dlo_rd_tenant),
      .csr_dlo_rd_sel    (csr_dlo_rd_sel),
      .csr_dlo_rd_ant    (csr_dlo_rd_ant),
      .dlo_csr_rd_data   (dlo_csr_rd_data),
      .dlo_csr_report    (dlo_csr_report),
      .dlo_csr_report_jid(dlo_csr_report_jid),
      .dlo_csr_clip      (dlo_csr_clip)
  );

  // SCHEDULER
  mtr_sched #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cm_sch_claim_ok     (cm_sch_claim_ok),
      .cm_sch_claim_bank   (cm_sch_claim_bank),
      .cm_sch_claim_base   (cm_sch_claim_base),
      .cm_sch_bind_ok      (cm_sch_bind_ok),
      .cm_sch_bind_bank    (cm_sch_bind_bank),
      .cm_sch_bind_base    (cm_sch_bind_base),
      .cm_sch_bind_kind    (cm_sch_bind_kind),
      .cm_sch_bind_layers  (cm_sch_bind_layers),
      .cm_sch_bind_mask    (cm_sch_bind_mask),
      .cm_sch_bind_bundle  (cm_sch_bind_bundle),
      .cm_sch_bind_prb0    (cm_sch_bind_prb0),
      .cm_sch_bind_nprb    (cm_sch_bind_nprb),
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
      .sym_stb             (sym_stb),
      .slot_stb            (slot_stb),
      .csr_ten_en          (csr_ten_en),
      .csr_ten_rst         (csr_ten_rst),
      .csr_ten_in_rst      (csr_ten_in_rst),
      .csr_host_rsv        (csr_host_rsv),
      .csr_host_fbud       (csr_host_fbud),
      .csr_host_sym_cycles (csr_host_sym_cycles),
      .csr_host_cmem_base  (csr_host_cmem_base),
      .csr_host_cmem_limit (csr_host_cmem_limit),
      .csr_host_egr_size   (csr_host_egr_size),
      .csr_cfg_nprb        (csr_cfg_nprb),
      .csr_cfg_bundle      (csr_cfg_bundle),
      .csr_cfg_kinds       (csr_cfg_kinds),
      .csr_cfg_ul_deadline (csr_cfg_ul_deadline),
      .csr_cfg_dl_lead     (csr_cfg_dl_lead),
      .csr_cfg_admm_budget (csr_cfg_admm_budget),
      .csr_sch_push_valid  (csr_sch_push_valid),
      .csr_sch_push_tenant (csr_sch_push_tenant),
      .csr_sch_push_desc   (csr_sch_push_desc),
      .sch_csr_push_done   (sch_csr_push_done),
      .sch_csr_push_err    (sch_csr_push_err),
      .csr_sch_cq_pop      (csr_sch_cq_pop),
      .sch_csr_cq_head     (sch_csr_cq_head),
      .sch_csr_cq_count    (sch_csr_cq_count),
      .sch_csr_ev_valid    (sch_csr_ev_valid),
      .sch_csr_ev_tenant   (sch_csr_ev_tenant),
      .sch_csr_ev_src      (sch_csr_ev_src),
      .sch_csr_ev_code     (sch_csr_ev_code),
      .sch_csr_ev_tag      (sch_csr_ev_tag),
      .sch_csr_ev_info     (sch_csr_ev_info),
      .sch_csr_cnt_admit   (sch_csr_cnt_admit),
      .sch_csr_cnt_done    (sch_csr_cnt_done),
      .sch_csr_cnt_abort   (sch_csr_cnt_abort),
      .sch_csr_status      (sch_csr_status),
      .sch_csr_live        (sch_csr_live),
      .sch_gr_est_act      (sch_gr_est_act),
      .sch_gr_est_slot     (sch_gr_est_slot),
      .sch_gr_est_ngroups  (sch_gr_est_ngroups),
      .sch_gr_est_budget   (sch_gr_est_budget),
      .sch_gr_est_layers   (sch_gr_est_layers),
      .sch_gr_est_mask     (sch_gr_est_mask),
      .sch_gr_est_kind     (sch_gr_est_kind),
      .sch_gr_est_bank     (sch_gr_est_bank),
      .sch_gr_est_base     (sch_gr_est_base),
      .sch_gr_est_jid      (sch_gr_est_jid),
      .flt_sch_est_done    (flt_sch_est_done),
      .flt_sch_est_tenant  (flt_sch_est_tenant),
      .flt_sch_est_jid     (flt_sch_est_jid),
      .flt_sch_est_nfloor  (flt_sch_est_nfloor),
      .flt_sch_est_fault   (flt_sch_est_fault),
      .sch_io_rx_act       (sch_io_rx_act),
      .sch_io_rx_slot      (sch_io_rx_slot),
      .sch_io_rx_sym       (sch_io_rx_sym),
      .sch_io_rx_nvec      (sch_io_rx_nvec),
      .sch_io_rx_jid       (sch_io_rx_jid),
      .sch_io_rx_next_act  (sch_io_rx_next_act),
      .sch_io_rx_next_slot (sch_io_rx_next_slot),
      .sch_io_rx_next_sym  (sch_io_rx_next_sym),
      .sch_io_rx_next_nvec (sch_io_rx_next_nvec),
      .sch_io_rx_next_jid  (sch_io_rx_next_jid),
      .io_sch_rx_done      (io_sch_rx_done),
      .io_sch_rx_status    (io_sch_rx_status),
      .io_sch_avail        (io_sch_avail),
      .sch_io_rd_valid     (sch_io_rd_valid),
      .sch_io_rd_tenant    (sch_io_rd_tenant),
      .sch_io_skip_valid   (sch_io_skip_valid),
      .sch_io_skip_tenant  (sch_io_skip_tenant),
      .sch_io_skip_cnt     (sch_io_skip_cnt),
      .io_sch_egr_room     (io_sch_egr_room),
      .sch_io_open         (sch_io_open),
      .sch_io_open_jid     (sch_io_open_jid),
      .dm_io_valid         (dm_io_valid),
      .dm_io_meta          (dm_io_meta),
      .sch_io_term_valid   (sch_io_term_valid),
      .sch_io_term_tenant  (sch_io_term_tenant),
      .sch_io_term_jid     (sch_io_term_jid),
      .sch_io_term_status  (sch_io_term_status),
      .io_sch_closed_valid (io_sch_closed_valid),
      .io_sch_closed_tenant(io_sch_closed_tenant),
      .io_sch_closed_jid   (io_sch_closed_jid),
      .io_sch_closed_status(io_sch_closed_status),
      .sch_ap_pf_valid     (sch_ap_pf_valid),
      .sch_ap_pf_tenant    (sch_ap_pf_tenant),
      .sch_ap_pf_job_start (sch_ap_pf_job_start),
      .sch_ap_pf_ul        (sch_ap_pf_ul),
      .sch_ap_pf_addr      (sch_ap_pf_addr),
      .sch_ap_pf_aslot     (sch_ap_pf_aslot),
      .ap_sch_pf_ready     (ap_sch_pf_ready),
      .ap_sch_pf_tready    (ap_sch_pf_tready),
      .ap_sch_pf_done      (ap_sch_pf_done),
      .ap_sch_pf_fault     (ap_sch_pf_fault),
      .ap_sch_pf_kind      (ap_sch_pf_kind),
      .sch_ap_pf_drop      (sch_ap_pf_drop),
      .sch_ap_op_valid     (sch_ap_op_valid),
      .sch_ap_op_meta      (sch_ap_op_meta),
      .sch_adm_start_valid (sch_adm_start_valid),
      .sch_adm_start_tenant(sch_adm_start_tenant),
      .sch_adm_start_aslot (sch_adm_start_aslot),
      .sch_adm_start_iter  (sch_adm_start_iter),
      .sch_adm_start_nvec  (sch_adm_start_nvec),
      .sch_adm_start_meta  (sch_adm_start_meta),
      .adm_sch_slot_busy   (adm_sch_slot_busy),
      .adm_sch_tile_next   (adm_sch_tile_next),
      .sch_adm_own_valid   (sch_adm_own_valid),
      .sch_adm_own_tenant  (sch_adm_own_tenant),
      .adm_sch_drain_cnt   (adm_sch_drain_cnt),
      .adm_sch_drain_aslot (adm_sch_drain_aslot),
      .adm_sch_tile_wait   (adm_sch_tile_wait),
      .sch_io_lrx_act(sch_io_lrx_act),
      .sch_io_lrx_slot(sch_io_lrx_slot),
      .sch_io_lrx_sym(sch_io_lrx_sym),
      .sch_io_lrx_nvec(sch_io_lrx_nvec),
      .sch_io_lrx_jid(sch_io_lrx_jid),
      .sch_io_lrx_next_act(sch_io_lrx_next_act),
      .sch_io_lrx_next_slot(sch_io_lrx_next_slot),
      .sch_io_lrx_next_sym(sch_io_lrx_next_sym),
      .sch_io_lrx_next_nvec(sch_io_lrx_next_nvec),
      .sch_io_lrx_next_jid(sch_io_lrx_next_jid),
      .sch_io_lrd_valid(sch_io_lrd_valid),
      .sch_io_lrd_tenant(sch_io_lrd_tenant),
      .sch_io_lskip_valid(sch_io_lskip_valid),
      .sch_io_lskip_tenant(sch_io_lskip_tenant),
      .sch_io_lskip_cnt(sch_io_lskip_cnt),
      .sch_io_dopen(sch_io_dopen),
      .sch_io_dopen_jid(sch_io_dopen_jid),
      .sch_io_dopen_slot(sch_io_dopen_slot),
      .sch_io_dopen_sym(sch_io_dopen_sym),
      .sch_io_dterm_valid(sch_io_dterm_valid),
      .sch_io_dterm_tenant(sch_io_dterm_tenant),
      .sch_io_dterm_jid(sch_io_dterm_jid),
      .sch_io_dterm_status(sch_io_dterm_status),
      .io_sch_lrx_done(io_sch_lrx_done),
      .io_sch_lrx_status(io_sch_lrx_status),
      .io_sch_lavail(io_sch_lavail),
      .io_sch_dclosed_valid(io_sch_dclosed_valid),
      .io_sch_dclosed_tenant(io_sch_dclosed_tenant),
      .io_sch_dclosed_jid(io_sch_dclosed_jid),
      .io_sch_dclosed_status(io_sch_dclosed_status),
      .io_sch_dlq_room(io_sch_dlq_room)
  );

  // GRAM
  mtr_gram #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_gram (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .est_s_tdata        (est_s_tdata),
      .est_s_tvalid       (est_s_tvalid),
      .est_s_tready       (gr_est_s_tready),
      .est_s_tlast        (est_s_tlast),
      .est_s_tid          (est_s_tid),
      .est_s_tuser        (est_s_tuser),
      .sch_gr_est_act     (sch_gr_est_act),
      .sch_gr_est_slot    (sch_gr_est_slot),
      .sch_gr_est_ngroups (sch_gr_est_ngroups),
      .sch_gr_est_budget  (sch_gr_est_budget),
      .sch_gr_est_layers  (sch_gr_est_layers),
      .sch_gr_est_mask    (sch_gr_est_mask),
      .sch_gr_est_kind    (sch_gr_est_kind),
      .sch_gr_est_bank    (sch_gr_est_bank),
      .sch_gr_est_base    (sch_gr_est_base),
      .sch_gr_est_jid     (sch_gr_est_jid),
      .csr_cfg_rho        (csr_cfg_rho),
      .csr_cfg_floor      (csr_cfg_floor),
      .csr_cfg_zf_sigma2  (csr_cfg_zf_sigma2),
      .csr_cfg_zf_power   (csr_cfg_zf_power),
      .csr_cfg_auto_thr   (csr_cfg_auto_thr),
      .csr_ten_rst        (csr_ten_rst),
      .csr_ten_in_rst     (csr_ten_in_rst),
      .gr_ldl_valid       (gr_ldl_valid),
      .ldl_gr_ready       (ldl_gr_ready),
      .gr_ldl_gram        (gr_ldl_gram),
      .gr_ldl_exp         (gr_ldl_exp),
      .gr_ldl_rho         (gr_ldl_rho),
      .gr_ldl_floor       (gr_ldl_floor),
      .gr_ldl_tenant      (gr_ldl_tenant),
      .gr_ldl_jid         (gr_ldl_jid),
      .gr_ldl_group       (gr_ldl_group),
      .gr_ldl_lastg       (gr_ldl_lastg),
      .gr_ldl_kind        (gr_ldl_kind),
      .gr_ldl_layers      (gr_ldl_layers),
      .gr_ldl_mask        (gr_ldl_mask),
      .gr_ldl_bank        (gr_ldl_bank),
      .gr_ldl_base        (gr_ldl_base),
      .gr_ldl_hslot       (gr_ldl_hslot),
      .gr_ldl_ngroups     (gr_ldl_ngroups),
      .gr_ldl_zf_power    (gr_ldl_zf_power),
      .gr_ldl_auto_thr    (gr_ldl_auto_thr),
      .gr_ldl_admm_budget (gr_ldl_admm_budget),
      .gr_ldl_drop        (gr_ldl_drop),
      .ldl_gr_hb_free     (ldl_gr_hb_free),
      .ldl_gr_hb_free_slot(ldl_gr_hb_free_slot),
      .flt_gr_hb_re       (flt_gr_hb_re),
      .flt_gr_hb_raddr    (flt_gr_hb_raddr),
      .gr_flt_hb_rdata    (gr_flt_hb_rdata),
      .flt_gr_hb_free     (flt_gr_hb_free),
      .flt_gr_hb_free_slot(flt_gr_hb_free_slot),
      .gr_csr_cnt_est_drop(gr_csr_cnt_est_drop),
      .gr_csr_ev_valid    (gr_csr_ev_valid),
      .gr_csr_ev_tenant   (gr_csr_ev_tenant),
      .gr_csr_ev_src      (gr_csr_ev_src),
      .gr_csr_ev_code     (gr_csr_ev_code),
      .gr_csr_ev_tag      (gr_csr_ev_tag),
      .gr_csr_ev_info     (gr_csr_ev_info),
      .gr_csr_rank_valid  (gr_csr_rank_valid),
      .gr_csr_rank        (gr_csr_rank)
  );

  // LDL
  mtr_ldl #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_ldl (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .gr_ldl_valid     (gr_ldl_valid),
      .ldl_gr_ready     (ldl_gr_ready),
      .gr_ldl_gram      (gr_ldl_gram),
      .gr_ldl_exp       (gr_ldl_exp),
      .gr_ldl_rho       (gr_ldl_rho),
      .gr_ldl_floor     (gr_ldl_floor),
      .gr_ldl_tenant    (gr_ldl_tenant),
      .gr_ldl_jid       (gr_ldl_jid),
      .gr_ldl_group     (gr_ldl_group),
      .gr_ldl_lastg     (gr_ldl_lastg),
      .gr_ldl_kind      (gr_ldl_kind),
      .gr_ldl_layers    (gr_ldl_layers),
      .gr_ldl_mask      (gr_ldl_mask),
      .gr_ldl_bank      (gr_ldl_bank),
      .gr_ldl_base      (gr_ldl_base),
      .gr_ldl_hslot     (gr_ldl_hslot),
      .gr_ldl_ngroups   (gr_ldl_ngroups),
      .gr_ldl_zf_power  (gr_ldl_zf_power),
      .gr_ldl_auto_thr  (gr_ldl_auto_thr),
      .gr_ldl_admm_budget(gr_ldl_admm_budget),
      .gr_ldl_drop      (gr_ldl_drop),
      .ldl_flt_valid    (ldl_flt_valid),
      .flt_ldl_ready    (flt_ldl_ready),
      .ldl_flt_row      (ldl_flt_row),
      .ldl_flt_last     (ldl_flt_last),
      .ldl_flt_linv     (ldl_flt_linv),
      .ldl_flt_dinv_mant(ldl_flt_dinv_mant),
      .ldl_flt_dinv_exp (ldl_flt_dinv_exp),
      .ldl_flt_pivot    (ldl_flt_pivot),
      .ldl_flt_delta    (ldl_flt_delta),
      .ldl_flt_exp      (ldl_flt_exp),
      .ldl_flt_rho      (ldl_flt_rho),
      .ldl_flt_minpiv   (ldl_flt_minpiv),
      .ldl_flt_floor    (ldl_flt_floor),
      .ldl_flt_tenant   (ldl_flt_tenant),
      .ldl_flt_jid      (ldl_flt_jid),
      .ldl_flt_group    (ldl_flt_group),
      .ldl_flt_lastg    (ldl_flt_lastg),
      .ldl_flt_kind     (ldl_flt_kind),
      .ldl_flt_layers   (ldl_flt_layers),
      .ldl_flt_mask     (ldl_flt_mask),
      .ldl_flt_bank     (ldl_flt_bank),
      .ldl_flt_base     (ldl_flt_base),
      .ldl_flt_hslot    (ldl_flt_hslot),
      .ldl_flt_ngroups  (ldl_flt_ngroups),
      .ldl_flt_zf_power (ldl_flt_zf_power),
      .ldl_flt_auto_thr (ldl_flt_auto_thr),
      .ldl_flt_admm_budget(ldl_flt_admm_budget),
      .ldl_flt_drop     (ldl_flt_drop),
      .csr_ten_rst      (csr_ten_rst),
      .csr_ten_in_rst   (csr_ten_in_rst),
      .ldl_gr_hb_free   (ldl_gr_hb_free),
      .ldl_gr_hb_free_slot(ldl_gr_hb_free_slot),
      .ldl_csr_cnt_floor(ldl_csr_cnt_floor),
      .ldl_csr_ev_valid (ldl_csr_ev_valid),
      .ldl_csr_ev_tenant(ldl_csr_ev_tenant),
      .ldl_csr_ev_src   (ldl_csr_ev_src),
      .ldl_csr_ev_code  (ldl_csr_ev_code),
      .ldl_csr_ev_tag   (ldl_csr_ev_tag),
      .ldl_csr_ev_info  (ldl_csr_ev_info)
  );

  // FILTER
  mtr_filt #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_filt (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .ldl_flt_valid      (ldl_flt_valid),
      .flt_ldl_ready      (flt_ldl_ready),
      .ldl_flt_row        (ldl_flt_row),
      .ldl_flt_last       (ldl_flt_last),
      .ldl_flt_pivot      (ldl_flt_pivot),
      .ldl_flt_minpiv     (ldl_flt_minpiv),
      .ldl_flt_kind       (ldl_flt_kind),
      .ldl_flt_mask       (ldl_flt_mask),
      .ldl_flt_bank       (ldl_flt_bank),
      .ldl_flt_linv       (ldl_flt_linv),
      .ldl_flt_dinv_mant  (ldl_flt_dinv_mant),
      .ldl_flt_dinv_exp   (ldl_flt_dinv_exp),
      .ldl_flt_delta      (ldl_flt_delta),
      .ldl_flt_exp        (ldl_flt_exp),
      .ldl_flt_rho        (ldl_flt_rho),
      .ldl_flt_floor      (ldl_flt_floor),
      .ldl_flt_tenant     (ldl_flt_tenant),
      .ldl_flt_jid        (ldl_flt_jid),
      .ldl_flt_group      (ldl_flt_group),
      .ldl_flt_lastg      (ldl_flt_lastg),
      .ldl_flt_layers     (ldl_flt_layers),
      .ldl_flt_base       (ldl_flt_base),
      .ldl_flt_hslot      (ldl_flt_hslot),
      .ldl_flt_drop       (ldl_flt_drop),
      .ldl_flt_ngroups    (ldl_flt_ngroups),
      .ldl_flt_zf_power   (ldl_flt_zf_power),
      .ldl_flt_auto_thr   (ldl_flt_auto_thr),
      .ldl_flt_admm_budget(ldl_flt_admm_budget),
      .flt_csr_auto_valid (flt_csr_auto_valid),
      .flt_csr_auto_tenant(flt_csr_auto_tenant),
      .flt_csr_auto_bank  (flt_csr_auto_bank),
      .flt_csr_auto_admm  (flt_csr_auto_admm),
      .csr_ten_rst_next        (csr_ten_rst_next),
      .csr_ten_in_rst_next(csr_ten_in_rst_next),
      .flt_gr_hb_re       (flt_gr_hb_re),
      .flt_gr_hb_raddr    (flt_gr_hb_raddr),
      .gr_flt_hb_rdata    (gr_flt_hb_rdata),
      .flt_gr_hb_free     (flt_gr_hb_free),
      .flt_gr_hb_free_slot(flt_gr_hb_free_slot),
      .flt_cm_wr_valid    (flt_cm_wr_valid),
      .ap_cm_rd_valid     (ap_cm_rd_valid),
      .ap_cm_rd_addr      (ap_cm_rd_addr),
      .flt_cm_wr_tenant   (flt_cm_wr_tenant),
      .flt_cm_wr_addr     (flt_cm_wr_addr),
      .flt_cm_wr_data     (flt_cm_wr_data),
      .cm_flt_fault       (cm_flt_fault),
      .cm_flt_fault_tenant(cm_flt_fault_tenant),
      .flt_sch_est_done   (flt_sch_est_done),
      .flt_sch_est_tenant (flt_sch_est_tenant),
      .flt_sch_est_jid    (flt_sch_est_jid),
      .flt_sch_est_nfloor (flt_sch_est_nfloor),
      .flt_sch_est_fault  (flt_sch_est_fault)
  );

  // COEFFICIENT MEMORY
  mtr_cmem #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_cmem (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cm_sch_claim_ok     (cm_sch_claim_ok),
      .cm_sch_claim_bank   (cm_sch_claim_bank),
      .cm_sch_claim_base   (cm_sch_claim_base),
      .cm_sch_bind_ok      (cm_sch_bind_ok),
      .cm_sch_bind_bank    (cm_sch_bind_bank),
      .cm_sch_bind_base    (cm_sch_bind_base),
      .cm_sch_bind_kind    (cm_sch_bind_kind),
      .cm_sch_bind_layers  (cm_sch_bind_layers),
      .cm_sch_bind_mask    (cm_sch_bind_mask),
      .cm_sch_bind_bundle  (cm_sch_bind_bundle),
      .cm_sch_bind_prb0    (cm_sch_bind_prb0),
      .cm_sch_bind_nprb    (cm_sch_bind_nprb),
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
      .ap_cm_rd_valid      (ap_cm_rd_valid),
      .ap_cm_rd_tenant     (ap_cm_rd_tenant),
      .ap_cm_rd_addr       (ap_cm_rd_addr),
      .cm_ap_rd_valid      (cm_ap_rd_valid),
      .cm_ap_rd_data       (cm_ap_rd_data),
      .cm_ap_rd_fault      (cm_ap_rd_fault),
      .flt_cm_wr_valid     (flt_cm_wr_valid),
      .flt_cm_wr_tenant    (flt_cm_wr_tenant),
      .flt_cm_wr_addr      (flt_cm_wr_addr),
      .flt_cm_wr_data      (flt_cm_wr_data),
      .cm_flt_fault        (cm_flt_fault),
      .cm_flt_fault_tenant (cm_flt_fault_tenant),
      .csr_host_cmem_base  (csr_host_cmem_base),
      .csr_host_cmem_limit (csr_host_cmem_limit),
      .csr_ten_rst         (csr_ten_rst),
      .cm_csr_ev_valid     (cm_csr_ev_valid),
      .cm_csr_ev_tenant    (cm_csr_ev_tenant),
      .cm_csr_ev_src       (cm_csr_ev_src),
      .cm_csr_ev_code      (cm_csr_ev_code),
      .cm_csr_ev_tag       (cm_csr_ev_tag),
      .cm_csr_ev_info      (cm_csr_ev_info),
      .cm_csr_cnt_rdfault  (cm_csr_cnt_rdfault),
      .cm_csr_cnt_wrfault  (cm_csr_cnt_wrfault)
  );

  // APPLY ARRAY
  mtr_apply #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_apply (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .sch_ap_pf_valid  (sch_ap_pf_valid),
      .sch_ap_pf_tenant (sch_ap_pf_tenant),
      .sch_ap_pf_job_start(sch_ap_pf_job_start),
      .sch_ap_pf_ul     (sch_ap_pf_ul),
      .sch_ap_pf_addr   (sch_ap_pf_addr),
      .sch_ap_pf_aslot  (sch_ap_pf_aslot),
      .ap_sch_pf_ready  (ap_sch_pf_ready),
      .ap_sch_pf_tready (ap_sch_pf_tready),
      .ap_sch_pf_done   (ap_sch_pf_done),
      .ap_sch_pf_fault  (ap_sch_pf_fault),
      .ap_sch_pf_kind   (ap_sch_pf_kind),
      .sch_ap_pf_drop   (sch_ap_pf_drop),
      .sch_ap_op_valid  (sch_ap_op_valid),
      .sch_ap_op_meta   (sch_ap_op_meta),
      .io_ap_vec        (io_ap_vec),
      .io_ap_lvec       (io_ap_lvec),
      .adm_ap_tile_valid(adm_ap_tile_valid),
      .adm_ap_tile_first(adm_ap_tile_first),
      .adm_ap_tile_tag  (adm_ap_tile_tag),
      .adm_ap_u         (adm_ap_u),
      .ap_cm_rd_valid   (ap_cm_rd_valid),
      .ap_cm_rd_tenant  (ap_cm_rd_tenant),
      .ap_cm_rd_addr    (ap_cm_rd_addr),
      .cm_ap_rd_valid   (cm_ap_rd_valid),
      .cm_ap_rd_data    (cm_ap_rd_data),
      .cm_ap_rd_fault   (cm_ap_rd_fault),
      .ap_dm_hdr_valid  (ap_dm_hdr_valid),
      .ap_dm_hdr        (ap_dm_hdr),
      .ap_dm_hdr_tenant (ap_dm_hdr_tenant),
      .ap_dm_hdr_aslot  (ap_dm_hdr_aslot),
      .ap_dm_hdr_job_start(ap_dm_hdr_job_start),
      .ap_dm_hdr_ul     (ap_dm_hdr_ul),
      .ap_dm_valid      (ap_dm_valid),
      .ap_dm_meta       (ap_dm_meta),
      .ap_dm_x          (ap_dm_x),
      .ap_dm_busy_next  (ap_dm_busy_next),
      .ap_dl_valid      (ap_dl_valid),
      .ap_dl_meta       (ap_dl_meta),
      .ap_dl_job_start  (ap_dl_job_start),
      .ap_dl_y          (ap_dl_y),
      .ap_adm_valid     (ap_adm_valid),
      .ap_adm_tag       (ap_adm_tag),
      .ap_adm_x         (ap_adm_x)
  );

  // DEMAPPER
  mtr_demap #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_demap (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .ap_dm_hdr_valid  (ap_dm_hdr_valid),
      .ap_dm_hdr        (ap_dm_hdr),
      .ap_dm_hdr_tenant (ap_dm_hdr_tenant),
      .ap_dm_hdr_aslot  (ap_dm_hdr_aslot),
      .ap_dm_hdr_job_start(ap_dm_hdr_job_start),
      .ap_dm_hdr_ul     (ap_dm_hdr_ul),
      .ap_dm_valid      (ap_dm_valid),
      .ap_dm_meta       (ap_dm_meta),
      .ap_dm_x          (ap_dm_x),
      .sch_ap_pf_drop   (sch_ap_pf_drop),
      .adm_dm_valid     (adm_dm_valid),
      .adm_dm_meta      (adm_dm_meta),
      .adm_dm_x         (adm_dm_x),
      .csr_cfg_llr_scale(csr_cfg_llr_scale),
      .dm_io_valid      (dm_io_valid),
      .dm_io_meta       (dm_io_meta),
      .dm_io_llr        (dm_io_llr)
  );

  // ADMM DETECTION
  mtr_admm #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_admm (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .sch_adm_start_valid (sch_adm_start_valid),
      .sch_adm_start_tenant(sch_adm_start_tenant),
      .sch_adm_start_aslot (sch_adm_start_aslot),
      .sch_adm_start_iter  (sch_adm_start_iter),
      .sch_adm_start_nvec  (sch_adm_start_nvec),
      .sch_adm_start_meta  (sch_adm_start_meta),
      .adm_sch_slot_busy   (adm_sch_slot_busy),
      .adm_sch_tile_next   (adm_sch_tile_next),
      .sch_adm_own_valid   (sch_adm_own_valid),
      .sch_adm_own_tenant  (sch_adm_own_tenant),
      .adm_sch_drain_cnt   (adm_sch_drain_cnt),
      .adm_sch_drain_aslot (adm_sch_drain_aslot),
      .adm_sch_tile_wait   (adm_sch_tile_wait),
      .adm_ap_tile_valid   (adm_ap_tile_valid),
      .adm_ap_tile_first   (adm_ap_tile_first),
      .adm_ap_tile_tag     (adm_ap_tile_tag),
      .adm_ap_u            (adm_ap_u),
      .ap_adm_valid        (ap_adm_valid),
      .ap_adm_tag          (ap_adm_tag),
      .ap_adm_x            (ap_adm_x),
      .ap_dm_valid         (ap_dm_valid),
      .ap_dm_meta          (ap_dm_meta),
      .ap_dm_x             (ap_dm_x),
      .ap_dm_busy_next     (ap_dm_busy_next),
      .ap_dm_hdr_valid     (ap_dm_hdr_valid),
      .ap_dm_hdr           (ap_dm_hdr),
      .ap_dm_hdr_tenant    (ap_dm_hdr_tenant),
      .ap_dm_hdr_aslot     (ap_dm_hdr_aslot),
      .ap_dm_hdr_ul        (ap_dm_hdr_ul),
      .adm_dm_valid        (adm_dm_valid),
      .adm_dm_meta         (adm_dm_meta),
      .adm_dm_x            (adm_dm_x),
      .adm_csr_cnt_iter    (adm_csr_cnt_iter),
      .csr_ten_rst         (csr_ten_rst),
      .csr_ten_in_rst      (csr_ten_in_rst)
  );

endmodule
