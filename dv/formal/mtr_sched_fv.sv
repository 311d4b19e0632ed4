// Formal harness of the deep scheduler runs, with the neighbours fixed or left to the script.

module mtr_sched_fv #(
    parameter ANT = 8,
    parameter LAY = 4,
    parameter TEN = 2,
    parameter QUEUE_DEPTH = 4,
    parameter CQ_DEPTH = 4,
    parameter SYMS = 2,
    parameter FLOW = 0,  // job flow of mtr_sched_script
    parameter PIN = 0  // one job for the covers
) (
    clk,
    rst_n,
    sym_stb,
    slot_stb,
    push_valid,
    push_type,
    push_kind,
    push_mod,
    push_tag,
    budget,
    cq_pop,
    bind_kind,
    pf_kind,
    slot_busy,
    tile_next,
    drain_cnt,
    drain_aslot,
    tile_wait,
    closed_valid,
    closed_jid,
    closed_status,
    dclosed_valid,
    dclosed_jid,
    dclosed_status
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CM_W = CMEM_AW + 1;
  localparam POS_W = AING_AW + 1;
  localparam ROOM_W = EGR_AW + 1;
  localparam LPOS_W = LING_AW + 1;
  localparam [CM_W-1:0] PART_WORDS = CMEM_DEPTH / TEN;
  localparam [POS_W-1:0] RING_FULL = 96;  // vectors of 8 PRBs
  localparam [LPOS_W-1:0] LRING_FULL = 96;
  localparam [ROOM_W-1:0] EGR_EMPTY = 256;

  input wire clk;
  input wire rst_n;
  input wire sym_stb;
  input wire slot_stb;
  input wire push_valid;
  input wire [1:0] push_type;
  input wire [1:0] push_kind;
  input wire [1:0] push_mod;
  input wire [D0_TAG_W-1:0] push_tag;
  input wire [1:0] budget;  // ADMM budget, committed in any cycle
  input wire cq_pop;  // tenant 0
  input wire [1:0] bind_kind;
  input wire [1:0] pf_kind;
  input wire [TEN*ASLOTS-1:0] slot_busy;
  input wire tile_next;
  input wire [TEN*BATCH_W-1:0] drain_cnt;
  input wire [TEN-1:0] drain_aslot;
  input wire [TEN-1:0] tile_wait;
  input wire closed_valid;
  input wire [TAG_JID_W-1:0] closed_jid;
  input wire [ST_CODE_W-1:0] closed_status;
  input wire dclosed_valid;
  input wire [TAG_JID_W-1:0] dclosed_jid;
  input wire [ST_CODE_W-1:0] dclosed_status;

  // SETTINGS
  // Wide partitions and filter budgets, a quantum of 31 cycles, a DL lead of a whole symbol and no
  // soft reset. The ADMM budget moves freely between 0 and 3.
  wire [TEN-1:0] csr_ten_en = {TEN{1'b1}};
  wire [TEN-1:0] csr_ten_rst = {TEN{1'b0}};
  wire [TEN-1:0] csr_ten_in_rst = {TEN{1'b0}};
  wire [TEN*CYC_W-1:0] csr_host_rsv = {TEN{16'd1000}};
  wire [TEN*GROUP_W-1:0] csr_host_fbud = {TEN{8'd16}};
  wire [CYC_W-1:0] csr_host_sym_cycles = 16'd16;
  wire [TEN*CM_W-1:0] csr_host_cmem_base;
  wire [TEN*CM_W-1:0] csr_host_cmem_limit;
  wire [TEN*ROOM_W-1:0] csr_host_egr_size = {TEN{EGR_EMPTY}};
  wire [TEN*PRB_W-1:0] csr_cfg_nprb = {TEN{9'd4}};
  wire [TEN*BUN_W-1:0] csr_cfg_bundle = {TEN{2'd0}};
  wire [TEN*KIND_SET_W-1:0] csr_cfg_kinds = {TEN{4'hf}};
  wire [TEN*CYC_W-1:0] csr_cfg_ul_deadline = {TEN{16'hffff}};
  wire [TEN*CYC_W-1:0] csr_cfg_dl_lead = {TEN{16'd16}};
  wire [TEN*GROUP_W-1:0] csr_cfg_admm_budget = {TEN{{6'd0, budget}}};

  genvar t;
  generate
    for (t = 0; t < TEN; t = t + 1) begin : g_part
      assign csr_host_cmem_base[t*CM_W+:CM_W]  = PART_WORDS * t;
      assign csr_host_cmem_limit[t*CM_W+:CM_W] = PART_WORDS * (t + 1);
    end
  endgenerate

  // PUSHES
  // One-PRB jobs of tenant 0 for slot 1, symbol 0, on the first antenna group with one layer and
  // one iteration.
  wire csr_sch_push_valid = push_valid;
  wire [TEN_W-1:0] csr_sch_push_tenant = {TEN_W{1'b0}};
  wire [DESC_W-1:0] csr_sch_push_desc;
  wire [DESC_WORD_W-1:0] desc_word0 = {8'd0, 8'd1, push_tag, 6'd0, push_type};
  wire [DESC_WORD_W-1:0] desc_word1 = {16'd1, 16'd0};
  wire [DESC_WORD_W-1:0] desc_word2 = {8'd1, 2'd0, push_mod, 2'd0, push_kind, 8'd1, 8'd1};

  assign csr_sch_push_desc = {desc_word2, desc_word1, desc_word0};

  wire [TEN-1:0] csr_sch_cq_pop = {{(TEN - 1) {1'b0}}, cq_pop};

  // FILTER
  // An EST job of tenant 0 ends in the cycle it becomes active.
  wire flt_sch_est_done;
  wire [TEN_W-1:0] flt_sch_est_tenant = {TEN_W{1'b0}};
  wire [TAG_JID_W-1:0] flt_sch_est_jid;
  wire [GROUP_W-1:0] flt_sch_est_nfloor = {GROUP_W{1'b0}};
  wire flt_sch_est_fault = 1'b0;

  // BANKS
  // Every claim and bind is granted, with the mask and PRB range of the job.
  wire cm_sch_claim_ok;
  wire cm_sch_claim_bank = 1'b0;
  wire [CMEM_AW-1:0] cm_sch_claim_base = {CMEM_AW{1'b0}};
  wire cm_sch_bind_ok;
  wire cm_sch_bind_bank = 1'b0;
  wire [CMEM_AW-1:0] cm_sch_bind_base = {CMEM_AW{1'b0}};
  wire [1:0] cm_sch_bind_kind = bind_kind;
  wire [LAY_W-1:0] cm_sch_bind_layers = {{(LAY_W - 1) {1'b0}}, 1'b1};
  wire [D2_MASK_W-1:0] cm_sch_bind_mask = 4'd1;
  wire [1:0] cm_sch_bind_bundle = 2'd0;
  wire [PRB_W-1:0] cm_sch_bind_prb0 = 9'd0;
  wire [PRB_W-1:0] cm_sch_bind_nprb = 9'd1;

  // INGRESS, EGRESS AND DL FIFO
  // Rings full, egress partitions of 256 beats and empty, the DL FIFO empty, receives never reported.
  wire [TEN-1:0] io_sch_rx_done = {TEN{1'b0}};
  wire [TEN*ST_CODE_W-1:0] io_sch_rx_status = {TEN * ST_CODE_W{1'b0}};
  wire [TEN*POS_W-1:0] io_sch_avail = {TEN{RING_FULL}};
  wire [TEN*ROOM_W-1:0] io_sch_egr_room = {TEN{EGR_EMPTY}};
  wire dm_io_valid = 1'b0;
  wire [OPM_W-1:0] dm_io_meta = {OPM_W{1'b0}};
  wire io_sch_closed_valid = closed_valid;
  wire [TEN_W-1:0] io_sch_closed_tenant = {TEN_W{1'b0}};
  wire [TAG_JID_W-1:0] io_sch_closed_jid = closed_jid;
  wire [ST_CODE_W-1:0] io_sch_closed_status = closed_status;
  wire [TEN-1:0] io_sch_lrx_done = {TEN{1'b0}};
  wire [TEN*ST_CODE_W-1:0] io_sch_lrx_status = {TEN * ST_CODE_W{1'b0}};
  wire [TEN*LPOS_W-1:0] io_sch_lavail = {TEN{LRING_FULL}};
  wire io_sch_dclosed_valid = dclosed_valid;
  wire [TEN_W-1:0] io_sch_dclosed_tenant = {TEN_W{1'b0}};
  wire [TAG_JID_W-1:0] io_sch_dclosed_jid = dclosed_jid;
  wire [ST_CODE_W-1:0] io_sch_dclosed_status = dclosed_status;
  wire [DLQ_AW:0] io_sch_dlq_room = DLQ_DEPTH;

  // ARRAY AND ADMM
  // Every prefetch is accepted and done in the cycle after its accept.
  reg pf_wait;
  wire ap_sch_pf_ready = 1'b1;
  wire ap_sch_pf_tready = 1'b1;
  wire ap_sch_pf_done = pf_wait;
  wire ap_sch_pf_fault = 1'b0;
  wire [1:0] ap_sch_pf_kind = pf_kind;
  wire [TEN*ASLOTS-1:0] adm_sch_slot_busy = slot_busy;
  wire adm_sch_tile_next = tile_next;
  wire [TEN*BATCH_W-1:0] adm_sch_drain_cnt = drain_cnt;
  wire [TEN-1:0] adm_sch_drain_aslot = drain_aslot;
  wire [TEN-1:0] adm_sch_tile_wait = tile_wait;

  // SCHEDULER OUTPUTS
  wire sch_csr_push_done;
  wire [VE_CODE_W-1:0] sch_csr_push_err;
  wire [TEN*CQ_ENTRY_W-1:0] sch_csr_cq_head;
  wire [TEN*CPLQ_CNT_W-1:0] sch_csr_cq_count;
  wire sch_csr_ev_valid;
  wire [TEN_W-1:0] sch_csr_ev_tenant;
  wire [LOG_SRC_W-1:0] sch_csr_ev_src;
  wire [LOG_CODE_W-1:0] sch_csr_ev_code;
  wire [LOG_TAG_W-1:0] sch_csr_ev_tag;
  wire [LOG_INFO_W-1:0] sch_csr_ev_info;
  wire [TEN-1:0] sch_csr_cnt_admit;
  wire [TEN-1:0] sch_csr_cnt_done;
  wire [TEN-1:0] sch_csr_cnt_abort;
  wire [TEN*SCH_STATUS_W-1:0] sch_csr_status;
  wire [TEN-1:0] sch_csr_live;
  wire [TEN-1:0] sch_gr_est_act;
  wire [TEN*SLOT_W-1:0] sch_gr_est_slot;
  wire [TEN*GROUP_W-1:0] sch_gr_est_ngroups;
  wire [TEN*GROUP_W-1:0] sch_gr_est_budget;
  wire [TEN*LAY_W-1:0] sch_gr_est_layers;
  wire [TEN*D2_MASK_W-1:0] sch_gr_est_mask;
  wire [TEN*D2_KIND_W-1:0] sch_gr_est_kind;
  wire [TEN-1:0] sch_gr_est_bank;
  wire [TEN*CMEM_AW-1:0] sch_gr_est_base;
  wire [TEN*TAG_JID_W-1:0] sch_gr_est_jid;
  wire sch_cm_claim_valid;
  wire [TEN_W-1:0] sch_cm_claim_tenant;
  wire [SLOT_W-1:0] sch_cm_claim_slot;
  wire [1:0] sch_cm_claim_kind;
  wire [LAY_W-1:0] sch_cm_claim_layers;
  wire [D2_MASK_W-1:0] sch_cm_claim_mask;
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
  wire [TEN-1:0] sch_io_rx_act;
  wire [TEN*SLOT_W-1:0] sch_io_rx_slot;
  wire [TEN*SYM_W-1:0] sch_io_rx_sym;
  wire [TEN*JOB_NVEC_W-1:0] sch_io_rx_nvec;
  wire [TEN*TAG_JID_W-1:0] sch_io_rx_jid;
  wire [TEN-1:0] sch_io_rx_next_act;
  wire [TEN*SLOT_W-1:0] sch_io_rx_next_slot;
  wire [TEN*SYM_W-1:0] sch_io_rx_next_sym;
  wire [TEN*JOB_NVEC_W-1:0] sch_io_rx_next_nvec;
  wire [TEN*TAG_JID_W-1:0] sch_io_rx_next_jid;
  wire sch_io_rd_valid;
  wire [TEN_W-1:0] sch_io_rd_tenant;
  wire sch_io_skip_valid;
  wire [TEN_W-1:0] sch_io_skip_tenant;
  wire [POS_W-1:0] sch_io_skip_cnt;
  wire [TEN-1:0] sch_io_open;
  wire [TEN*TAG_JID_W-1:0] sch_io_open_jid;
  wire sch_io_term_valid;
  wire [TEN_W-1:0] sch_io_term_tenant;
  wire [TAG_JID_W-1:0] sch_io_term_jid;
  wire [ST_CODE_W-1:0] sch_io_term_status;
  wire sch_ap_pf_valid;
  wire [TEN_W-1:0] sch_ap_pf_tenant;
  wire sch_ap_pf_job_start;
  wire sch_ap_pf_ul;
  wire [CMEM_AW-1:0] sch_ap_pf_addr;
  wire sch_ap_pf_aslot;
  wire sch_ap_pf_drop;
  wire sch_ap_op_valid;
  wire [OPM_W-1:0] sch_ap_op_meta;
  wire sch_adm_start_valid;
  wire [TEN_W-1:0] sch_adm_start_tenant;
  wire sch_adm_start_aslot;
  wire [ITER_W-1:0] sch_adm_start_iter;
  wire [BATCH_W-1:0] sch_adm_start_nvec;
  wire [OPM_W-1:0] sch_adm_start_meta;
  wire sch_adm_own_valid;
  wire [TEN_W-1:0] sch_adm_own_tenant;
  wire [TEN-1:0] sch_io_lrx_act;
  wire [TEN*SLOT_W-1:0] sch_io_lrx_slot;
  wire [TEN*SYM_W-1:0] sch_io_lrx_sym;
  wire [TEN*JOB_NVEC_W-1:0] sch_io_lrx_nvec;
  wire [TEN*TAG_JID_W-1:0] sch_io_lrx_jid;
  wire [TEN-1:0] sch_io_lrx_next_act;
  wire [TEN*SLOT_W-1:0] sch_io_lrx_next_slot;
  wire [TEN*SYM_W-1:0] sch_io_lrx_next_sym;
  wire [TEN*JOB_NVEC_W-1:0] sch_io_lrx_next_nvec;
  wire [TEN*TAG_JID_W-1:0] sch_io_lrx_next_jid;
  wire sch_io_lrd_valid;
  wire [TEN_W-1:0] sch_io_lrd_tenant;
  wire sch_io_lskip_valid;
  wire [TEN_W-1:0] sch_io_lskip_tenant;
  wire [LPOS_W-1:0] sch_io_lskip_cnt;
  wire [TEN-1:0] sch_io_dopen;
  wire [TEN*TAG_JID_W-1:0] sch_io_dopen_jid;
  wire [TEN*SLOT_W-1:0] sch_io_dopen_slot;
  wire [TEN*SYM_W-1:0] sch_io_dopen_sym;
  wire sch_io_dterm_valid;
  wire [TEN_W-1:0] sch_io_dterm_tenant;
  wire [TAG_JID_W-1:0] sch_io_dterm_jid;
  wire [ST_CODE_W-1:0] sch_io_dterm_status;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_wait <= 1'b0;
    end else begin
      pf_wait <= sch_ap_pf_valid;
    end
  end

  assign flt_sch_est_done = sch_gr_est_act[0];
  assign flt_sch_est_jid  = sch_gr_est_jid[TAG_JID_W-1:0];
  assign cm_sch_claim_ok  = sch_cm_claim_valid;
  assign cm_sch_bind_ok   = sch_cm_bind_valid;

  mtr_sched #(
      .ANT        (ANT),
      .LAY        (LAY),
      .TEN        (TEN),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CQ_DEPTH   (CQ_DEPTH),
      .SYMS       (SYMS)
  ) u_sched (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sym_stb              (sym_stb),
      .slot_stb             (slot_stb),
      .csr_ten_en           (csr_ten_en),
      .csr_ten_rst          (csr_ten_rst),
      .csr_ten_in_rst       (csr_ten_in_rst),
      .csr_host_rsv         (csr_host_rsv),
      .csr_host_fbud        (csr_host_fbud),
      .csr_host_sym_cycles  (csr_host_sym_cycles),
      .csr_host_cmem_base   (csr_host_cmem_base),
      .csr_host_cmem_limit  (csr_host_cmem_limit),
      .csr_host_egr_size    (csr_host_egr_size),
      .csr_cfg_nprb         (csr_cfg_nprb),
      .csr_cfg_bundle       (csr_cfg_bundle),
      .csr_cfg_kinds        (csr_cfg_kinds),
      .csr_cfg_ul_deadline  (csr_cfg_ul_deadline),
      .csr_cfg_dl_lead      (csr_cfg_dl_lead),
      .csr_cfg_admm_budget  (csr_cfg_admm_budget),
      .csr_sch_push_valid   (csr_sch_push_valid),
      .csr_sch_push_tenant  (csr_sch_push_tenant),
      .csr_sch_push_desc    (csr_sch_push_desc),
      .sch_csr_push_done    (sch_csr_push_done),
      .sch_csr_push_err     (sch_csr_push_err),
      .csr_sch_cq_pop       (csr_sch_cq_pop),
      .sch_csr_cq_head      (sch_csr_cq_head),
      .sch_csr_cq_count     (sch_csr_cq_count),
      .sch_csr_ev_valid     (sch_csr_ev_valid),
      .sch_csr_ev_tenant    (sch_csr_ev_tenant),
      .sch_csr_ev_src       (sch_csr_ev_src),
      .sch_csr_ev_code      (sch_csr_ev_code),
      .sch_csr_ev_tag       (sch_csr_ev_tag),
      .sch_csr_ev_info      (sch_csr_ev_info),
      .sch_csr_cnt_admit    (sch_csr_cnt_admit),
      .sch_csr_cnt_done     (sch_csr_cnt_done),
      .sch_csr_cnt_abort    (sch_csr_cnt_abort),
      .sch_csr_status       (sch_csr_status),
      .sch_csr_live         (sch_csr_live),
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
      .sch_cm_claim_valid   (sch_cm_claim_valid),
      .sch_cm_claim_tenant  (sch_cm_claim_tenant),
      .sch_cm_claim_slot    (sch_cm_claim_slot),
      .sch_cm_claim_kind    (sch_cm_claim_kind),
      .sch_cm_claim_layers  (sch_cm_claim_layers),
      .sch_cm_claim_mask    (sch_cm_claim_mask),
      .sch_cm_claim_bundle  (sch_cm_claim_bundle),
      .sch_cm_claim_prb0    (sch_cm_claim_prb0),
      .sch_cm_claim_nprb    (sch_cm_claim_nprb),
      .cm_sch_claim_ok      (cm_sch_claim_ok),
      .cm_sch_claim_bank    (cm_sch_claim_bank),
      .cm_sch_claim_base    (cm_sch_claim_base),
      .sch_cm_ready_valid   (sch_cm_ready_valid),
      .sch_cm_ready_tenant  (sch_cm_ready_tenant),
      .sch_cm_ready_bank    (sch_cm_ready_bank),
      .sch_cm_cancel_valid  (sch_cm_cancel_valid),
      .sch_cm_cancel_tenant (sch_cm_cancel_tenant),
      .sch_cm_cancel_bank   (sch_cm_cancel_bank),
      .sch_cm_bind_valid    (sch_cm_bind_valid),
      .sch_cm_bind_tenant   (sch_cm_bind_tenant),
      .sch_cm_bind_slot     (sch_cm_bind_slot),
      .cm_sch_bind_ok       (cm_sch_bind_ok),
      .cm_sch_bind_bank     (cm_sch_bind_bank),
      .cm_sch_bind_base     (cm_sch_bind_base),
      .cm_sch_bind_kind     (cm_sch_bind_kind),
      .cm_sch_bind_layers   (cm_sch_bind_layers),
      .cm_sch_bind_mask     (cm_sch_bind_mask),
      .cm_sch_bind_bundle   (cm_sch_bind_bundle),
      .cm_sch_bind_prb0     (cm_sch_bind_prb0),
      .cm_sch_bind_nprb     (cm_sch_bind_nprb),
      .sch_cm_rel_valid     (sch_cm_rel_valid),
      .sch_cm_rel_tenant    (sch_cm_rel_tenant),
      .sch_cm_rel_bank      (sch_cm_rel_bank),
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
      .sch_io_rd_valid      (sch_io_rd_valid),
      .sch_io_rd_tenant     (sch_io_rd_tenant),
      .sch_io_skip_valid    (sch_io_skip_valid),
      .sch_io_skip_tenant   (sch_io_skip_tenant),
      .sch_io_skip_cnt      (sch_io_skip_cnt),
      .io_sch_egr_room      (io_sch_egr_room),
      .sch_io_open          (sch_io_open),
      .sch_io_open_jid      (sch_io_open_jid),
      .dm_io_valid          (dm_io_valid),
      .dm_io_meta           (dm_io_meta),
      .sch_io_term_valid    (sch_io_term_valid),
      .sch_io_term_tenant   (sch_io_term_tenant),
      .sch_io_term_jid      (sch_io_term_jid),
      .sch_io_term_status   (sch_io_term_status),
      .io_sch_closed_valid  (io_sch_closed_valid),
      .io_sch_closed_tenant (io_sch_closed_tenant),
      .io_sch_closed_jid    (io_sch_closed_jid),
      .io_sch_closed_status (io_sch_closed_status),
      .sch_ap_pf_valid      (sch_ap_pf_valid),
      .sch_ap_pf_tenant     (sch_ap_pf_tenant),
      .sch_ap_pf_job_start  (sch_ap_pf_job_start),
      .sch_ap_pf_ul         (sch_ap_pf_ul),
      .sch_ap_pf_addr       (sch_ap_pf_addr),
      .sch_ap_pf_aslot      (sch_ap_pf_aslot),
      .ap_sch_pf_ready      (ap_sch_pf_ready),
      .ap_sch_pf_tready     (ap_sch_pf_tready),
      .ap_sch_pf_done       (ap_sch_pf_done),
      .ap_sch_pf_fault      (ap_sch_pf_fault),
      .ap_sch_pf_kind       (ap_sch_pf_kind),
      .sch_ap_pf_drop       (sch_ap_pf_drop),
      .sch_ap_op_valid      (sch_ap_op_valid),
      .sch_ap_op_meta       (sch_ap_op_meta),
      .sch_adm_start_valid  (sch_adm_start_valid),
      .sch_adm_start_tenant (sch_adm_start_tenant),
      .sch_adm_start_aslot  (sch_adm_start_aslot),
      .sch_adm_start_iter   (sch_adm_start_iter),
      .sch_adm_start_nvec   (sch_adm_start_nvec),
      .sch_adm_start_meta   (sch_adm_start_meta),
      .adm_sch_slot_busy    (adm_sch_slot_busy),
      .adm_sch_tile_next    (adm_sch_tile_next),
      .sch_adm_own_valid    (sch_adm_own_valid),
      .sch_adm_own_tenant   (sch_adm_own_tenant),
      .adm_sch_drain_cnt    (adm_sch_drain_cnt),
      .adm_sch_drain_aslot  (adm_sch_drain_aslot),
      .adm_sch_tile_wait    (adm_sch_tile_wait),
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
      .sch_io_lrd_valid     (sch_io_lrd_valid),
      .sch_io_lrd_tenant    (sch_io_lrd_tenant),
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

endmodule
