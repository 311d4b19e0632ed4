// Channel estimate intake, Gram accumulation, H buffer and hand-off of each group to mtr_ldl.

module mtr_gram #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    est_s_tdata,
    est_s_tvalid,
    est_s_tready,
    est_s_tlast,
    est_s_tid,
    est_s_tuser,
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
    csr_cfg_rho,
    csr_cfg_floor,
    csr_cfg_zf_sigma2,
    csr_cfg_zf_power,
    csr_cfg_auto_thr,
    csr_ten_rst,
    csr_ten_in_rst,
    gr_ldl_valid,
    ldl_gr_ready,
    gr_ldl_gram,
    gr_ldl_exp,
    gr_ldl_rho,
    gr_ldl_floor,
    gr_ldl_tenant,
    gr_ldl_jid,
    gr_ldl_group,
    gr_ldl_lastg,
    gr_ldl_kind,
    gr_ldl_layers,
    gr_ldl_mask,
    gr_ldl_bank,
    gr_ldl_base,
    gr_ldl_hslot,
    gr_ldl_ngroups,
    gr_ldl_zf_power,
    gr_ldl_auto_thr,
    gr_ldl_admm_budget,
    gr_ldl_drop,
    ldl_gr_hb_free,
    ldl_gr_hb_free_slot,
    flt_gr_hb_re,
    flt_gr_hb_raddr,
    gr_flt_hb_rdata,
    flt_gr_hb_free,
    flt_gr_hb_free_slot,
    gr_csr_cnt_est_drop,
    gr_csr_ev_valid,
    gr_csr_ev_tenant,
    gr_csr_ev_src,
    gr_csr_ev_code,
    gr_csr_ev_tag,
    gr_csr_ev_info,
    gr_csr_rank_valid,
    gr_csr_rank
);

  // Each module reads only some of the shared sizes and codes.
  // verilator lint_off UNUSEDPARAM
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // ESTIMATE STREAM
  input wire [LVEC_W-1:0] est_s_tdata;
  input wire est_s_tvalid;
  output wire est_s_tready;
  input wire est_s_tlast;
  input wire [TID_W-1:0] est_s_tid;
  input wire [EST_TUSER_W-1:0] est_s_tuser;

  // ACTIVE EST JOBS
  input wire [TEN-1:0] sch_gr_est_act;
  input wire [TEN*SLOT_W-1:0] sch_gr_est_slot;
  input wire [TEN*GROUP_W-1:0] sch_gr_est_ngroups;
  input wire [TEN*GROUP_W-1:0] sch_gr_est_budget;
  input wire [TEN*LAY_W-1:0] sch_gr_est_layers;
  input wire [TEN*TAG_MASK_W-1:0] sch_gr_est_mask;
  input wire [TEN*TAG_KIND_W-1:0] sch_gr_est_kind;
  input wire [TEN-1:0] sch_gr_est_bank;
  input wire [TEN*CMEM_AW-1:0] sch_gr_est_base;
  input wire [TEN*TAG_JID_W-1:0] sch_gr_est_jid;

  // TENANT CONFIGURATION
  input wire [TEN*TCFG_W-1:0] csr_cfg_rho;
  input wire [TEN*TCFG_W-1:0] csr_cfg_floor;
  input wire [TEN*ZF_CFG_W-1:0] csr_cfg_zf_sigma2;
  input wire [TEN*ZF_CFG_W-1:0] csr_cfg_zf_power;
  input wire [TEN*TCFG_W-1:0] csr_cfg_auto_thr;
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] csr_ten_in_rst;

  // HAND-OFF TO LDL
  output wire gr_ldl_valid;
  input wire ldl_gr_ready;
  output wire [GR_TRI_W-1:0] gr_ldl_gram;
  output wire [GR_EXP_W-1:0] gr_ldl_exp;
  output wire [GR_ENT_W-1:0] gr_ldl_rho;
  output wire [GR_ENT_W-1:0] gr_ldl_floor;
  output reg [TEN_W-1:0] gr_ldl_tenant;
  output reg [TAG_JID_W-1:0] gr_ldl_jid;
  output reg [GROUP_W-1:0] gr_ldl_group;
  output reg gr_ldl_lastg;
  output reg [TAG_KIND_W-1:0] gr_ldl_kind;
  output reg [LAY_W-1:0] gr_ldl_layers;
  output reg [TAG_MASK_W-1:0] gr_ldl_mask;
  output reg gr_ldl_bank;
  output reg [CMEM_AW-1:0] gr_ldl_base;
  output reg [TAG_HSLOT_W-1:0] gr_ldl_hslot;
  output reg [GROUP_W-1:0] gr_ldl_ngroups;
  output reg [ZF_CFG_W-1:0] gr_ldl_zf_power;
  output reg [TCFG_W-1:0] gr_ldl_auto_thr;
  output reg [GROUP_W-1:0] gr_ldl_admm_budget;
  output wire gr_ldl_drop;
  input wire ldl_gr_hb_free;
  input wire [TAG_HSLOT_W-1:0] ldl_gr_hb_free_slot;

  // H BUFFER READ AND RELEASE
  input wire flt_gr_hb_re;
  input wire [HBUF_AW-1:0] flt_gr_hb_raddr;
  output wire [LVEC_W-1:0] gr_flt_hb_rdata;
  input wire flt_gr_hb_free;
  input wire [TAG_HSLOT_W-1:0] flt_gr_hb_free_slot;

  // COUNTERS, EVENTS, RANKING
  output reg [TEN-1:0] gr_csr_cnt_est_drop;
  output wire gr_csr_ev_valid;
  output wire [TEN_W-1:0] gr_csr_ev_tenant;
  output wire [LOG_SRC_W-1:0] gr_csr_ev_src;
  output wire [LOG_CODE_W-1:0] gr_csr_ev_code;
  output wire [LOG_TAG_W-1:0] gr_csr_ev_tag;
  output wire [LOG_INFO_W-1:0] gr_csr_ev_info;
  output wire [TEN-1:0] gr_csr_rank_valid;
  output wire [TEN*LAY*LAY_IDX_W-1:0] gr_csr_rank;

  localparam PROD_W = 2 * SMP_W + 1;  // one exact complex product part
  localparam ACC_W = PROD_W + ANT_IDX_W;  // exact Gram entry
  localparam NTRI = LAY * (LAY + 1) / 2;
  localparam SLOTS = HBUF_GROUPS;
  localparam [31:0] LAST_ROW32 = ANT - 1;
  localparam [ANT_IDX_W-1:0] LAST_ROW = LAST_ROW32[ANT_IDX_W-1:0];
  localparam [31:0] TEN32 = TEN;
  localparam [TID_W:0] TEN_COUNT = TEN32[TID_W:0];

  // Dropped estimates are counted, not logged, so the event port stays idle.
  assign gr_csr_ev_valid  = 1'b0;
  assign gr_csr_ev_tenant = {TEN_W{1'b0}};
  assign gr_csr_ev_src    = EL_DROP;
  assign gr_csr_ev_code   = 4'd0;
  assign gr_csr_ev_tag    = 8'd0;
  assign gr_csr_ev_info   = 16'd0;

  // INTAKE STATE
  reg                    open;
  reg  [      TEN_W-1:0] open_ten;
  reg  [  ANT_IDX_W-1:0] open_rows;
  reg  [            1:0] open_hslot;
  reg  [    GROUP_W-1:0] open_group;
  reg  [     SLOT_W-1:0] open_slot;
  reg  [            3:0] open_jid;
  reg  [            1:0] open_kind;
  reg  [      LAY_W-1:0] open_layers;
  reg  [            3:0] open_mask;
  reg                    open_bank;
  reg  [    CMEM_AW-1:0] open_base;
  reg                    open_lastg;
  reg  [    GROUP_W-1:0] open_ngroups;
  reg  [     TCFG_W-1:0] open_rho;
  reg  [     TCFG_W-1:0] open_floor;
  reg  [   ZF_CFG_W-1:0] open_power;
  reg  [     TCFG_W-1:0] open_thr;
  reg  [    GROUP_W-1:0] open_budget;
  reg  [        TEN-1:0] skip;
  reg  [TEN*GROUP_W-1:0] next_group;
  reg  [        TEN-1:0] act_q;
  reg  [      TEN*4-1:0] jid_q;
  reg  [      SLOTS-1:0] hb_busy;
  reg                    handoff_busy;
  reg                    handoff_drop;  // soft reset while waiting for mtr_ldl

  // A completed group of a tenant in soft reset is still handed over, marked,
  // and mtr_ldl discards it and frees its slot. The mark is a register, so it
  // rises a cycle after the reset. mtr_ldl checks the reset itself at the take.
  wire handoff_hit = csr_ten_rst[gr_ldl_tenant] || csr_ten_in_rst[gr_ldl_tenant];
  assign gr_ldl_drop = handoff_drop;

  // JOB STARTS
  wire [        TEN-1:0] job_start;

  genvar ten_g;
  generate
    for (ten_g = 0; ten_g < TEN; ten_g = ten_g + 1) begin : g_job
      assign job_start[ten_g] = sch_gr_est_act[ten_g]
          && (!act_q[ten_g] || sch_gr_est_jid[ten_g*4+:4] != jid_q[ten_g*4+:4]);
    end
  endgenerate

  // JOB SETTINGS
  // Every setting of the build is sampled once at the job start, so a commit
  // during the build never reaches a group of the running job. The ADMM budget
  // is not among them. It comes with the job from the scheduler, which took it
  // at the push, because the side area of the bank was sized with that value.
  reg [TEN*TCFG_W-1:0] job_rho;
  reg [TEN*TCFG_W-1:0] job_floor;
  reg [TEN*ZF_CFG_W-1:0] job_sigma2;
  reg [TEN*ZF_CFG_W-1:0] job_power;
  reg [TEN*TCFG_W-1:0] job_thr;

  always @(posedge clk) begin : job_settings
    integer t;
    for (t = 0; t < TEN; t = t + 1) begin
      if (job_start[t]) begin
        job_rho[t*TCFG_W+:TCFG_W]        <= csr_cfg_rho[t*TCFG_W+:TCFG_W];
        job_floor[t*TCFG_W+:TCFG_W]      <= csr_cfg_floor[t*TCFG_W+:TCFG_W];
        job_sigma2[t*ZF_CFG_W+:ZF_CFG_W] <= csr_cfg_zf_sigma2[t*ZF_CFG_W+:ZF_CFG_W];
        job_power[t*ZF_CFG_W+:ZF_CFG_W]  <= csr_cfg_zf_power[t*ZF_CFG_W+:ZF_CFG_W];
        job_thr[t*TCFG_W+:TCFG_W]        <= csr_cfg_auto_thr[t*TCFG_W+:TCFG_W];
      end
    end
  end

  // BEAT DECODE
  wire beat = est_s_tvalid && est_s_tready;
  wire [TEN_W-1:0] ten = est_s_tid[TEN_W-1:0];
  wire ten_ok = ({1'b0, est_s_tid} < TEN_COUNT);
  wire [GROUP_W-1:0] beat_group = est_s_tuser[TE_GROUP_LSB+:GROUP_W];
  wire [SLOT_W-1:0] beat_slot = est_s_tuser[TE_SLOT_LSB+:SLOT_W];
  wire [GROUP_W-1:0] expect_group = job_start[ten] ? {GROUP_W{1'b0}} : next_group[ten*GROUP_W+:GROUP_W];
  wire               beat_match = sch_gr_est_act[ten]
      && beat_slot == sch_gr_est_slot[ten*8+:8]
      && beat_group == expect_group
      && beat_group < sch_gr_est_ngroups[ten*8+:8];
  wire beat_live = beat && ten_ok && !csr_ten_in_rst[ten];

  wire cancel = open && csr_ten_rst[open_ten];
  wire open_eff = open && !cancel;
  wire same = open_eff && open_ten == ten;
  wire               cont = same && beat_group == open_group && beat_slot == open_slot
      && sch_gr_est_act[ten] && sch_gr_est_jid[ten*4+:4] == open_jid && !job_start[ten];
  wire at_last = (open_rows == LAST_ROW);

  // ACTIONS
  reg act_add;  // row of the open group
  reg act_done;  // last row, group complete
  reg act_open;  // row 0 of a new group
  reg act_drop_open;  // open group dropped and counted
  reg [TEN-1:0] drop_cnt;
  reg [TEN-1:0] skip_set;
  reg [TEN-1:0] skip_clr;

  always @(*) begin
    act_add       = 1'b0;
    act_done      = 1'b0;
    act_open      = 1'b0;
    act_drop_open = 1'b0;
    drop_cnt      = {TEN{1'b0}};
    skip_set      = {TEN{1'b0}};
    skip_clr      = csr_ten_rst;
    if (beat_live) begin
      if (same) begin
        if (cont && !at_last && !est_s_tlast) begin
          act_add = 1'b1;
        end else if (cont && at_last && est_s_tlast) begin
          act_done = 1'b1;
        end else begin
          act_drop_open = 1'b1;
          drop_cnt[ten] = 1'b1;
          skip_set[ten] = !est_s_tlast;
        end
      end else begin
        if (open_eff) begin
          act_drop_open      = 1'b1;
          drop_cnt[open_ten] = 1'b1;
          skip_set[open_ten] = 1'b1;
        end
        if (skip[ten]) begin
          skip_clr[ten] = est_s_tlast;
        end else if (beat_match && !est_s_tlast) begin
          act_open = 1'b1;
        end else begin
          drop_cnt[ten] = 1'b1;
          skip_set[ten] = !est_s_tlast;
        end
      end
    end
  end

  // SLOT CHOICE
  wire [SLOTS-1:0] freeing = (act_drop_open || cancel) ? (4'b0001 << open_hslot) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] free_now = ~hb_busy | freeing;
  reg  [      1:0] pick;

  always @(*) begin : lowest_free
    integer slot;
    pick = 2'd0;
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (free_now[slot]) begin
        pick = slot[1:0];
      end
    end
  end

  assign est_s_tready = (open || (hb_busy != {SLOTS{1'b1}})) && !(open && at_last && handoff_busy);

  // ROW MASKING
  wire [ANT_IDX_W-1:0] row_index = act_open ? {ANT_IDX_W{1'b0}} : open_rows;
  wire [          3:0] row_mask = act_open ? sch_gr_est_mask[ten*4+:4] : open_mask;
  wire [    LAY_W-1:0] row_layers = act_open ? sch_gr_est_layers[ten*LAY_W+:LAY_W] : open_layers;
  wire                 row_on = row_mask[row_index[ANT_IDX_W-1-:2]];
  reg  [   LVEC_W-1:0] row_masked;

  always @(*) begin : mask_row
    integer layer;
    for (layer = 0; layer < LAY; layer = layer + 1) begin
      if (row_on && layer < row_layers) begin
        row_masked[layer*CPX_W+:CPX_W] = est_s_tdata[layer*CPX_W+:CPX_W];
      end else begin
        row_masked[layer*CPX_W+:CPX_W] = {CPX_W{1'b0}};
      end
    end
  end

  // SETTINGS OF THE OPENING GROUP
  // Row 0 can arrive in the job's first cycle, before the job registers load.
  wire                row0_fresh = job_start[ten];
  wire [  TCFG_W-1:0] row0_rho = row0_fresh ? csr_cfg_rho[ten*TCFG_W+:TCFG_W] : job_rho[ten*TCFG_W+:TCFG_W];
  wire [  TCFG_W-1:0] row0_floor = row0_fresh ? csr_cfg_floor[ten*TCFG_W+:TCFG_W] : job_floor[ten*TCFG_W+:TCFG_W];
  wire [ZF_CFG_W-1:0] row0_sigma2 = row0_fresh ? csr_cfg_zf_sigma2[ten*ZF_CFG_W+:ZF_CFG_W]
      : job_sigma2[ten*ZF_CFG_W+:ZF_CFG_W];
  wire [ZF_CFG_W-1:0] row0_power = row0_fresh ? csr_cfg_zf_power[ten*ZF_CFG_W+:ZF_CFG_W]
      : job_power[ten*ZF_CFG_W+:ZF_CFG_W];
  wire [  TCFG_W-1:0] row0_thr = row0_fresh ? csr_cfg_auto_thr[ten*TCFG_W+:TCFG_W] : job_thr[ten*TCFG_W+:TCFG_W];

  // INTAKE REGISTERS
  always @(posedge clk or negedge rst_n) begin : intake_state
    integer t;
    if (!rst_n) begin
      open                <= 1'b0;
      open_ten            <= {TEN_W{1'b0}};
      open_rows           <= {ANT_IDX_W{1'b0}};
      open_hslot          <= 2'd0;
      skip                <= {TEN{1'b0}};
      next_group          <= {(TEN * GROUP_W) {1'b0}};
      act_q               <= {TEN{1'b0}};
      jid_q               <= {(TEN * 4) {1'b0}};
      hb_busy             <= {SLOTS{1'b0}};
      handoff_busy        <= 1'b0;
      handoff_drop        <= 1'b0;
      gr_csr_cnt_est_drop <= {TEN{1'b0}};
    end else begin
      act_q               <= sch_gr_est_act;
      jid_q               <= sch_gr_est_jid;
      skip                <= (skip & ~skip_clr) | skip_set;
      gr_csr_cnt_est_drop <= drop_cnt;

      for (t = 0; t < TEN; t = t + 1) begin
        if (job_start[t]) begin
          next_group[t*GROUP_W+:GROUP_W] <= {GROUP_W{1'b0}};
        end
      end
      if (act_done) begin
        next_group[ten*GROUP_W+:GROUP_W] <= open_group + 1'b1;
      end

      if (act_open) begin
        open       <= 1'b1;
        open_ten   <= ten;
        open_rows  <= {{(ANT_IDX_W - 1) {1'b0}}, 1'b1};
        open_hslot <= pick;
      end else if (act_add) begin
        open_rows <= open_rows + 1'b1;
      end else if (act_done || act_drop_open || cancel) begin
        open <= 1'b0;
      end

      hb_busy <= (hb_busy & ~freeing
          & ~((flt_gr_hb_free ? 4'b0001 : 4'b0000) << flt_gr_hb_free_slot)
          & ~((ldl_gr_hb_free ? 4'b0001 : 4'b0000) << ldl_gr_hb_free_slot))
          | (act_open ? (4'b0001 << pick) : 4'b0000);

      if (act_done) begin
        handoff_busy <= 1'b1;
      end else if (gr_ldl_valid && ldl_gr_ready) begin
        handoff_busy <= 1'b0;
      end

      if (act_done) begin
        handoff_drop <= 1'b0;
      end else if (handoff_busy && handoff_hit) begin
        handoff_drop <= 1'b1;
      end
    end
  end

  // GROUP TAG AT ROW 0
  always @(posedge clk) begin
    if (act_open) begin
      open_group  <= beat_group;
      open_slot   <= beat_slot;
      open_jid    <= sch_gr_est_jid[ten*4+:4];
      open_kind   <= sch_gr_est_kind[ten*2+:2];
      open_layers <= sch_gr_est_layers[ten*LAY_W+:LAY_W];
      open_mask   <= sch_gr_est_mask[ten*4+:4];
      open_bank   <= sch_gr_est_bank[ten];
      open_base   <= sch_gr_est_base[ten*CMEM_AW+:CMEM_AW];
      open_lastg  <= (beat_group == sch_gr_est_ngroups[ten*8+:8] - 8'd1);
      open_ngroups <= sch_gr_est_ngroups[ten*GROUP_W+:GROUP_W];
      open_rho    <= row0_rho;
      open_floor  <= row0_floor;
      open_power  <= row0_power;
      open_thr    <= row0_thr;
      open_budget <= sch_gr_est_budget[ten*GROUP_W+:GROUP_W];
    end
  end

  // HAND-OFF TAG AT COMPLETION
  reg [TCFG_W-1:0] done_rho;
  reg [TCFG_W-1:0] done_floor;

  always @(posedge clk) begin
    if (act_done) begin
      gr_ldl_tenant <= open_ten;
      gr_ldl_jid    <= open_jid;
      gr_ldl_group  <= open_group;
      gr_ldl_lastg  <= open_lastg;
      gr_ldl_kind   <= open_kind;
      gr_ldl_layers <= open_layers;
      gr_ldl_mask   <= open_mask;
      gr_ldl_bank   <= open_bank;
      gr_ldl_base   <= open_base;
      gr_ldl_hslot  <= open_hslot;
      gr_ldl_ngroups <= open_ngroups;
      gr_ldl_zf_power <= open_power;
      gr_ldl_auto_thr <= open_thr;
      gr_ldl_admm_budget <= open_budget;
      done_rho      <= open_rho;
      done_floor    <= open_floor;
    end
  end

  // ROW PIPELINE
  reg               row_v_s1;
  reg               row_first_s1;
  reg               row_last_s1;
  reg [HBUF_AW-1:0] row_addr_s1;
  reg [ LVEC_W-1:0] row_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_v_s1     <= 1'b0;
      row_first_s1 <= 1'b0;
      row_last_s1  <= 1'b0;
    end else begin
      row_v_s1     <= act_open || act_add || act_done;
      row_first_s1 <= act_open;
      row_last_s1  <= act_done;
    end
  end

  always @(posedge clk) begin
    row_addr_s1 <= {(act_open ? pick : open_hslot), row_index};
    row_data_s1 <= row_masked;
  end

  // H BUFFER
  mtr_sram_1r1w #(
      .DEPTH(HBUF_DEPTH),
      .WIDTH(LVEC_W)
  ) u_hbuf (
      .clk(clk),
      .we(row_v_s1),
      .waddr(row_addr_s1),
      .wdata(row_data_s1),
      .re(flt_gr_hb_re),
      .raddr(flt_gr_hb_raddr),
      .rdata(gr_flt_hb_rdata)
  );

  // PRODUCTS
  wire signed [PROD_W-1:0] prod_re_s3[0:NTRI-1];
  wire signed [PROD_W-1:0] prod_im_s3[0:NTRI-1];

  genvar row_g;
  genvar col_g;
  generate
    for (row_g = 0; row_g < LAY; row_g = row_g + 1) begin : g_row
      for (col_g = row_g; col_g < LAY; col_g = col_g + 1) begin : g_col
        localparam integer TIDX = row_g * LAY - (row_g * (row_g - 1)) / 2 + col_g - row_g;
        mtr_cmul #(
            .AW(SMP_W),
            .BW(SMP_W)
        ) u_cmul (
            .clk(clk),
            .en(1'b1),
            .conj_b(1'b1),
            .a_re(row_data_s1[col_g*CPX_W+:SMP_W]),
            .a_im(row_data_s1[col_g*CPX_W+SMP_W+:SMP_W]),
            .b_re(row_data_s1[row_g*CPX_W+:SMP_W]),
            .b_im(row_data_s1[row_g*CPX_W+SMP_W+:SMP_W]),
            .p_re(prod_re_s3[TIDX]),
            .p_im(prod_im_s3[TIDX])
        );
      end
    end
  endgenerate

  reg row_v_s2;
  reg row_first_s2;
  reg row_last_s2;
  reg row_v_s3;
  reg row_first_s3;
  reg row_last_s3;
  reg row_last_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_v_s2     <= 1'b0;
      row_first_s2 <= 1'b0;
      row_last_s2  <= 1'b0;
      row_v_s3     <= 1'b0;
      row_first_s3 <= 1'b0;
      row_last_s3  <= 1'b0;
      row_last_s4  <= 1'b0;
    end else begin
      row_v_s2     <= row_v_s1;
      row_first_s2 <= row_first_s1;
      row_last_s2  <= row_last_s1;
      row_v_s3     <= row_v_s2;
      row_first_s3 <= row_first_s2;
      row_last_s3  <= row_last_s2;
      row_last_s4  <= row_last_s3;
    end
  end

  // ACCUMULATORS
  reg signed [ACC_W-1:0] acc_re[0:NTRI-1];
  reg signed [ACC_W-1:0] acc_im[0:NTRI-1];
  reg [NTRI*2*ACC_W-1:0] acc_next;

  always @(*) begin : accumulate
    integer entry;
    for (entry = 0; entry < NTRI; entry = entry + 1) begin
      if (row_first_s3) begin
        acc_next[entry*2*ACC_W+:ACC_W] = {
          {ANT_IDX_W{prod_re_s3[entry][PROD_W-1]}}, prod_re_s3[entry]
        };
        acc_next[entry*2*ACC_W+ACC_W+:ACC_W] = {
          {ANT_IDX_W{prod_im_s3[entry][PROD_W-1]}}, prod_im_s3[entry]
        };
      end else begin
        acc_next[entry*2*ACC_W+:ACC_W] = acc_re[entry] + {{ANT_IDX_W{prod_re_s3[entry][PROD_W-1]}}, prod_re_s3[entry]};
        acc_next[entry*2*ACC_W+ACC_W+:ACC_W] = acc_im[entry]
            + {{ANT_IDX_W{prod_im_s3[entry][PROD_W-1]}}, prod_im_s3[entry]};
      end
    end
  end

  always @(posedge clk) begin : accumulators
    integer entry;
    if (row_v_s3) begin
      for (entry = 0; entry < NTRI; entry = entry + 1) begin
        acc_re[entry] <= acc_next[entry*2*ACC_W+:ACC_W];
        acc_im[entry] <= acc_next[entry*2*ACC_W+ACC_W+:ACC_W];
      end
    end
  end

  // ZF REGULARIZATION
  wire [ZF_CFG_W-1:0] zf_alpha;

  mtr_gram_zf #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_zf (
      .clk(clk),
      .rst_n(rst_n),
      .zf_start(act_open),
      .zf_layers(row_layers),
      .zf_sigma2(row0_sigma2),
      .zf_power(row0_power),
      .zf_alpha(zf_alpha)
  );

  // alpha is ready nine cycles after row 0, and the norm stage reads it five
  // cycles after the last row, so even an eight-row group sees its own alpha.
  wire [TCFG_W-1:0] group_rho = (gr_ldl_kind == KIND_ZF) ? zf_alpha : done_rho;

  // NORMALIZATION AND HAND-OFF
  wire [LAY*(ACC_W-1)-1:0] diag_raw;

  mtr_gram_norm #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .snap_load(row_v_s3 && row_last_s3),
      .snap_gram(acc_next),
      .snap_rho(group_rho),
      .snap_floor(done_floor),
      .gr_ldl_valid(gr_ldl_valid),
      .ldl_gr_ready(ldl_gr_ready),
      .gr_ldl_gram(gr_ldl_gram),
      .gr_ldl_exp(gr_ldl_exp),
      .gr_ldl_rho(gr_ldl_rho),
      .gr_ldl_floor(gr_ldl_floor),
      .diag_raw(diag_raw)
  );

  // NORMS AND RANKING
  mtr_gram_rank #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_rank (
      .clk(clk),
      .rst_n(rst_n),
      .job_start(job_start),
      .group_add(row_last_s4),
      .group_tenant(gr_ldl_tenant),
      .group_last(gr_ldl_lastg),
      .group_diag(diag_raw),
      .gr_csr_rank_valid(gr_csr_rank_valid),
      .gr_csr_rank(gr_csr_rank)
  );

endmodule
