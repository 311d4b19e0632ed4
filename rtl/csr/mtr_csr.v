// APB register block with the host page and one page per tenant.

module mtr_csr #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             slot_stb,

    // APB
    input  wire                             psel,
    input  wire                             penable,
    input  wire                             pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     15:0] paddr,  // byte address, word aligned
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                     31:0] pwdata,
    output reg  [                     31:0] prdata,
    output reg                              pready,
    output reg                              pslverr,
    output wire [                  TEN-1:0] irq_tenant,
    output wire                             irq_host,

    // HOST CONFIGURATION
    output reg  [                  TEN-1:0] csr_ten_en,
    output wire [                  TEN-1:0] csr_ten_rst,
    output wire [                  TEN-1:0] csr_ten_in_rst,
    output wire [               TEN*16-1:0] csr_host_rsv,
    output wire [                TEN*8-1:0] csr_host_fbud,
    output wire [TEN*($clog2(8*ANT*LAY)+1)-1:0] csr_host_cmem_base,
    output wire [TEN*($clog2(8*ANT*LAY)+1)-1:0] csr_host_cmem_limit,
    output wire [               TEN*12-1:0] csr_host_aing_base,
    output wire [               TEN*12-1:0] csr_host_aing_size,
    output wire [               TEN*12-1:0] csr_host_ling_base,
    output wire [               TEN*12-1:0] csr_host_ling_size,
    output wire [               TEN*13-1:0] csr_host_egr_base,
    output wire [               TEN*13-1:0] csr_host_egr_size,
    output wire [                     15:0] csr_host_sym_cycles,

    // TENANT CONFIGURATION, committed
    output wire [                TEN*9-1:0] csr_cfg_nprb,
    output wire [                TEN*2-1:0] csr_cfg_bundle,
    output wire [                TEN*4-1:0] csr_cfg_kinds,
    output wire [               TEN*32-1:0] csr_cfg_rho,
    output wire [               TEN*32-1:0] csr_cfg_floor,
    output wire [               TEN*16-1:0] csr_cfg_llr_scale,
    output wire [               TEN*16-1:0] csr_cfg_ul_deadline,
    output wire [               TEN*16-1:0] csr_cfg_dl_lead,
    output wire [                TEN*8-1:0] csr_cfg_admm_budget,
    output wire [               TEN*32-1:0] csr_cfg_auto_thr,
    output wire [               TEN*32-1:0] csr_cfg_zf_sigma2,
    output wire [               TEN*32-1:0] csr_cfg_zf_power,
    output wire [           TEN*ANT*32-1:0] csr_cfg_dl_gain,

    // DESCRIPTOR PUSH AND COMPLETION QUEUE
    output reg                              csr_sch_push_valid,
    output reg  [  ((TEN > 1) ? $clog2(TEN) : 1)-1:0] csr_sch_push_tenant,
    output reg  [                     95:0] csr_sch_push_desc,
    input  wire                             sch_csr_push_done,
    input  wire [                      3:0] sch_csr_push_err,
    output reg  [                  TEN-1:0] csr_sch_cq_pop,
    input  wire [               TEN*32-1:0] sch_csr_cq_head,
    input  wire [                TEN*5-1:0] sch_csr_cq_count,
    input  wire [               TEN*32-1:0] sch_csr_status,

    // EVENTS, in logging order sch, io, gr, ldl, cm
    input  wire [                      4:0] ev_valid,
    input  wire [  5*((TEN > 1) ? $clog2(TEN) : 1)-1:0] ev_tenant,
    input  wire [                    5*4-1:0] ev_src,
    input  wire [                    5*4-1:0] ev_code,
    input  wire [                    5*8-1:0] ev_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   5*16-1:0] ev_info,  // the log keeps bits [14:0]
    /* verilator lint_on UNUSEDSIGNAL */

    // COUNTER PULSES
    input  wire [                  TEN-1:0] sch_csr_cnt_admit,
    input  wire [                  TEN-1:0] sch_csr_cnt_done,
    input  wire [                  TEN-1:0] io_csr_cnt_drop,
    input  wire [                  TEN-1:0] io_csr_cnt_lay_drop,
    input  wire [                  TEN-1:0] gr_csr_cnt_est_drop,
    input  wire [                  TEN-1:0] ldl_csr_cnt_floor,
    input  wire [                  TEN-1:0] cm_csr_cnt_rdfault,
    input  wire [                  TEN-1:0] cm_csr_cnt_wrfault,
    input  wire                             io_csr_host_lockstep,

    // USER RANKING
    input  wire [                  TEN-1:0] gr_csr_rank_valid,
    input  wire [TEN*LAY*((LAY > 1) ? $clog2(LAY) : 1)-1:0] gr_csr_rank,
    // ADMM AND AUTO COUNTS
    input  wire [                  TEN-1:0] adm_csr_cnt_iter,
    input  wire                             flt_csr_auto_valid,
    input  wire [  ((TEN > 1) ? $clog2(TEN) : 1)-1:0] flt_csr_auto_tenant,
    input  wire                             flt_csr_auto_bank,
    input  wire                             flt_csr_auto_admm,
    // DL CLIP COUNTERS AND POWER REPORTS
    output reg                              csr_dlo_rd_valid,
    output reg  [  ((TEN > 1) ? $clog2(TEN) : 1)-1:0] csr_dlo_rd_tenant,
    output reg                              csr_dlo_rd_sel,
    output reg  [              $clog2(ANT)-1:0] csr_dlo_rd_ant,
    input  wire [                     31:0] dlo_csr_rd_data,
    input  wire [                  TEN-1:0] dlo_csr_report,
    input  wire [                      3:0] dlo_csr_report_jid,
    input  wire [                  TEN-1:0] dlo_csr_clip
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSRC = 5;
  localparam CMB_W = CMEM_AW + 1;
  localparam AIB_W = 12;
  localparam LIB_W = LING_AW + 1;  // written out as 12 in the port list
  localparam EGB_W = 13;
  localparam RST_CYCLES = 5'd16;
  localparam [31:0] ID_VALUE = 32'h4D54_5201;

  // APB states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PUSH = 2'd1;
  localparam [1:0] ST_CHECK = 2'd2;
  localparam [1:0] ST_FINISH = 2'd3;

  // tenant page words handled here
  localparam [9:0] W_DESC2 = 10'h012;
  localparam [9:0] W_CLIP0 = 10'h180;  // DL_CLIP_a at W_CLIP0 + a
  localparam [9:0] W_POWER0 = 10'h200;  // DL_POWER_a at W_POWER0 + a
  localparam [9:0] ANT_WORDS = ANT[9:0];

  // host word offsets
  localparam [9:0] H_ID = 10'h000;
  localparam [9:0] H_PARAMS = 10'h001;
  localparam [9:0] H_TEN_EN = 10'h002;
  localparam [9:0] H_TEN_RST = 10'h003;
  localparam [9:0] H_SYM = 10'h004;
  localparam [9:0] H_IRQST = 10'h005;
  localparam [9:0] H_IRQEN = 10'h006;
  localparam [9:0] H_LOCK = 10'h007;
  localparam [9:0] H_ERRLOG = 10'h008;
  localparam [9:0] H_ERRCNT = 10'h009;
  localparam [9:0] H_BACKLOG = 10'h00A;
  localparam [9:0] H_TBLOCK = 10'h010;  // first word of tenant 0's host block

  // APB STATE
  reg  [          1:0] csr_state;
  reg                  csr_wr_q;
  reg  [          3:0] csr_page_q;
  reg  [          9:0] csr_word_q;
  reg  [         31:0] csr_wdata_q;
  wire                 csr_access;
  reg                  csr_hit_q;
  reg                  csr_dl_wait;  // second wait state of a DL counter read
  wire                 csr_dl_hold;
  wire [          3:0] csr_page;
  wire [          9:0] csr_word;
  wire                 csr_host;
  wire                 csr_tenant_hit;
  wire [        TEN_W-1:0] csr_tenant;

  // HOST REGISTERS
  reg  [         15:0] host_sym_cycles;
  reg  [         15:0] host_backlog;
  reg  [          1:0] host_irq_status;
  reg  [          1:0] host_irq_enable;
  reg  [         31:0] host_lockstep;
  reg  [ TEN*CMB_W-1:0] host_cmem_base;
  reg  [ TEN*CMB_W-1:0] host_cmem_limit;
  reg  [ TEN*AIB_W-1:0] host_aing_base;
  reg  [ TEN*AIB_W-1:0] host_aing_size;
  reg  [ TEN*LIB_W-1:0] host_ling_base;
  reg  [ TEN*LIB_W-1:0] host_ling_size;
  reg  [ TEN*EGB_W-1:0] host_egr_base;
  reg  [ TEN*EGB_W-1:0] host_egr_size;
  reg  [    TEN*16-1:0] host_rsv;
  reg  [     TEN*8-1:0] host_fbud;
  reg  [     TEN*8-1:0] host_rate;
  reg  [     TEN*5-1:0] host_rst_timer;
  reg  [       TEN-1:0] host_rst_pulse;
  reg  [    TEN*24-1:0] host_need;  // ingress vectors the size check asks for
  reg                   host_cfg_event;
  reg  [           7:0] host_cfg_tag;  // tenant of a refused host write, or the refused enable mask

  // TENANT PAGES
  wire [     TEN*32-1:0] page_rdata;
  wire [     TEN*64-1:0] page_desc;
  wire [        TEN-1:0] page_wr;
  wire [        TEN-1:0] page_rd;
  wire [           31:0] host_log_head;
  wire [            4:0] host_log_count;
  wire                   host_log_lost;
  reg                    host_log_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   host_log_logged;  // host interrupt bits have their own sources
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   TEN*NSRC-1:0] log_valid;
  wire [    NSRC*31-1:0] log_entry;
  wire [            1:0] host_ev_valid;
  wire [         2*31-1:0] host_ev_entry;

  reg  [           31:0] csr_rdata;
  wire                   csr_do_write;
  wire                   csr_do_read;
  integer                t;
  integer                u;
  genvar                 g;

  // DECODE
  assign csr_do_write = (csr_state == ST_FINISH) && csr_wr_q && csr_hit_q;
  assign csr_do_read = (csr_state == ST_FINISH) && !csr_wr_q && csr_hit_q && !csr_dl_hold;
  // The access is decoded in the setup phase, so pready can follow in the second access cycle.
  assign csr_access     = psel && !penable && (csr_state == ST_IDLE);
  assign csr_page       = paddr[15:12];
  assign csr_word       = paddr[11:2];
  assign csr_host       = (csr_page == 4'd0);
  assign csr_tenant_hit = (csr_page != 4'd0) && ({1'b0, csr_page} <= TEN[4:0]);
  assign csr_tenant     = csr_page_q[TEN_W-1:0] - 1'b1;

  // DL COUNTER READS
  // The read request is registered at the end of the setup phase to keep the APB inputs off the
  // mtr_dlout read port. Its answer comes one cycle later, so the access takes a second wait state.
  wire csr_clip_word = (csr_word >= W_CLIP0) && (csr_word < W_CLIP0 + ANT_WORDS);
  wire csr_power_word = (csr_word >= W_POWER0) && (csr_word < W_POWER0 + ANT_WORDS);
  wire csr_dl_word_q = (csr_page_q != 4'd0) &&
      (((csr_word_q >= W_CLIP0) && (csr_word_q < W_CLIP0 + ANT_WORDS)) ||
       ((csr_word_q >= W_POWER0) && (csr_word_q < W_POWER0 + ANT_WORDS)));

  assign csr_dl_hold = (csr_state == ST_FINISH) && !csr_wr_q && csr_dl_word_q && !csr_dl_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_dlo_rd_valid  <= 1'b0;
      csr_dlo_rd_tenant <= {TEN_W{1'b0}};
      csr_dlo_rd_sel    <= 1'b0;
      csr_dlo_rd_ant    <= {ANT_IDX_W{1'b0}};
    end else begin
      csr_dlo_rd_valid <= csr_access && !pwrite && csr_tenant_hit &&
          (csr_clip_word || csr_power_word);
      if (csr_access) begin
        csr_dlo_rd_tenant <= csr_page[TEN_W-1:0] - 1'b1;
        csr_dlo_rd_sel    <= csr_power_word;
        csr_dlo_rd_ant    <= csr_word[ANT_IDX_W-1:0];  // both bases are aligned to 128 words
      end
    end
  end

  // OUTPUT BUSES
  assign csr_ten_rst         = host_rst_pulse;
  assign csr_host_rsv        = host_rsv;
  assign csr_host_fbud       = host_fbud;
  assign csr_host_cmem_base  = host_cmem_base;
  assign csr_host_cmem_limit = host_cmem_limit;
  assign csr_host_aing_base  = host_aing_base;
  assign csr_host_aing_size  = host_aing_size;
  assign csr_host_ling_base  = host_ling_base;
  assign csr_host_ling_size  = host_ling_size;
  assign csr_host_egr_base   = host_egr_base;
  assign csr_host_egr_size   = host_egr_size;
  assign csr_host_sym_cycles = host_sym_cycles;

  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_rst
      assign csr_ten_in_rst[g] = (host_rst_timer[g*5+:5] != 5'd0);
    end
  endgenerate
  assign irq_host = |(host_irq_status & host_irq_enable);

  // ROUTE EVENTS TO TENANT LOGS
  generate
    for (g = 0; g < NSRC; g = g + 1) begin : g_entry
      assign log_entry[g*31+:31] = {
        ev_info[g*16+:15], ev_tag[g*8+:8], ev_src[g*4+:4], ev_code[g*4+:4]
      };
    end
  endgenerate

  always @(*) begin
    log_valid = {TEN * NSRC{1'b0}};
    for (t = 0; t < TEN; t = t + 1) begin
      for (u = 0; u < NSRC; u = u + 1) begin
        log_valid[t*NSRC+u] = ev_valid[u] && (ev_tenant[u*TEN_W+:TEN_W] == t[TEN_W-1:0]);
      end
    end
  end

  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_page
      assign page_wr[g] = csr_do_write && (csr_page_q != 4'd0) && (csr_tenant == g[TEN_W-1:0]);
      assign page_rd[g] = csr_do_read && (csr_page_q != 4'd0) && (csr_tenant == g[TEN_W-1:0]);

      mtr_csr_page #(
          .ANT (ANT),
          .LAY (LAY),
          .NSRC(NSRC)
      ) u_page (
          .clk            (clk),
          .rst_n          (rst_n),
          .slot_stb       (slot_stb),
          .page_wr        (page_wr[g]),
          .page_rd        (page_rd[g]),
          .page_word      (csr_word_q),
          .page_wdata     (csr_wdata_q),
          .page_rdata     (page_rdata[g*32+:32]),
          .cfg_nprb       (csr_cfg_nprb[g*9+:9]),
          .cfg_bundle     (csr_cfg_bundle[g*2+:2]),
          .cfg_kinds      (csr_cfg_kinds[g*4+:4]),
          .cfg_rho        (csr_cfg_rho[g*32+:32]),
          .cfg_floor      (csr_cfg_floor[g*32+:32]),
          .cfg_llr_scale  (csr_cfg_llr_scale[g*16+:16]),
          .cfg_ul_deadline(csr_cfg_ul_deadline[g*16+:16]),
          .cfg_dl_lead    (csr_cfg_dl_lead[g*16+:16]),
          .cfg_admm_budget(csr_cfg_admm_budget[g*8+:8]),
          .cfg_auto_thr   (csr_cfg_auto_thr[g*32+:32]),
          .cfg_zf_sigma2  (csr_cfg_zf_sigma2[g*32+:32]),
          .cfg_zf_power   (csr_cfg_zf_power[g*32+:32]),
          .cfg_dl_gain    (csr_cfg_dl_gain[g*ANT*32+:ANT*32]),
          .desc_staged    (page_desc[g*64+:64]),
          .cq_pop         (csr_sch_cq_pop[g]),
          .cq_head        (sch_csr_cq_head[g*32+:32]),
          .cq_count       (sch_csr_cq_count[g*5+:5]),
          .status         (sch_csr_status[g*32+:32]),
          .ev_valid       (log_valid[g*NSRC+:NSRC]),
          .ev_entry       (log_entry),
          .cnt_admit      (sch_csr_cnt_admit[g]),
          .cnt_done       (sch_csr_cnt_done[g]),
          .cnt_drop       (io_csr_cnt_drop[g]),
          .cnt_lay_drop   (io_csr_cnt_lay_drop[g]),
          .cnt_est_drop   (gr_csr_cnt_est_drop[g]),
          .cnt_floor      (ldl_csr_cnt_floor[g]),
          .cnt_rdfault    (cm_csr_cnt_rdfault[g]),
          .cnt_wrfault    (cm_csr_cnt_wrfault[g]),
          .rank_valid     (gr_csr_rank_valid[g]),
          .rank           (gr_csr_rank[g*LAY*LAY_IDX_W+:LAY*LAY_IDX_W]),
          .cnt_admm_iter  (adm_csr_cnt_iter[g]),
          .auto_valid     (flt_csr_auto_valid && (flt_csr_auto_tenant == g[TEN_W-1:0])),
          .auto_bank      (flt_csr_auto_bank),
          .auto_admm      (flt_csr_auto_admm),
          .dl_report      (dlo_csr_report[g]),
          .dl_report_jid  (dlo_csr_report_jid),
          .dl_clip        (dlo_csr_clip[g]),
          .irq            (irq_tenant[g])
      );
    end
  endgenerate

  // HOST LOG
  assign host_ev_valid = {host_cfg_event, io_csr_host_lockstep};
  assign host_ev_entry = {
    {15'd0, host_cfg_tag, EL_CONFIG, 4'd0}, {15'd0, 8'd0, EL_LOCKSTEP, 4'd0}
  };

  mtr_csr_log #(
      .NSRC(2)
  ) u_host_log (
      .clk     (clk),
      .rst_n   (rst_n),
      .ev_valid(host_ev_valid),
      .ev_entry(host_ev_entry),
      .pop     (host_log_pop),
      .head    (host_log_head),
      .count   (host_log_count),
      .lost    (host_log_lost),
      .logged  (host_log_logged)
  );

  // INGRESS SIZE THE CHECK ASKS FOR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_need <= {TEN * 24{1'b0}};
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        host_need[t*24+:24] <= 24'd96 + ((host_rate[t*8+:8] * host_backlog + 24'd255) >> 8);
      end
    end
  end

  // ENABLE CHECK, registered over one cycle
  reg        chk_ok;
  reg [17:0] chk_rsv_sum;
  reg [TEN-1:0] chk_new;
  reg [TEN-1:0] chk_on;
  always @(*) begin
    chk_on      = csr_wdata_q[TEN-1:0];
    chk_new     = csr_wdata_q[TEN-1:0] & ~csr_ten_en;
    chk_ok      = 1'b1;
    chk_rsv_sum = 18'd0;
    for (t = 0; t < TEN; t = t + 1) begin
      if (chk_on[t]) begin
        chk_rsv_sum = chk_rsv_sum + {2'b00, host_rsv[t*16+:16]};
      end
      if (chk_new[t]) begin
        if (!(host_cmem_base[t*CMB_W+:CMB_W] < host_cmem_limit[t*CMB_W+:CMB_W]) ||
            (host_cmem_limit[t*CMB_W+:CMB_W] > CMEM_DEPTH[CMB_W-1:0])) begin
          chk_ok = 1'b0;
        end
        if (({1'b0, host_aing_base[t*AIB_W+:AIB_W]} + {1'b0, host_aing_size[t*AIB_W+:AIB_W]}) >
            AING_DEPTH[AIB_W:0]) begin
          chk_ok = 1'b0;
        end
        if (({1'b0, host_ling_base[t*LIB_W+:LIB_W]} + {1'b0, host_ling_size[t*LIB_W+:LIB_W]}) >
            LING_DEPTH[LIB_W:0]) begin
          chk_ok = 1'b0;
        end
        if (({1'b0, host_egr_base[t*EGB_W+:EGB_W]} + {1'b0, host_egr_size[t*EGB_W+:EGB_W]}) >
            EGR_DEPTH[EGB_W:0]) begin
          chk_ok = 1'b0;
        end
        if ({12'd0, host_aing_size[t*AIB_W+:AIB_W]} < host_need[t*24+:24]) begin
          chk_ok = 1'b0;
        end
        if ({{(24 - LIB_W) {1'b0}}, host_ling_size[t*LIB_W+:LIB_W]} < host_need[t*24+:24]) begin
          chk_ok = 1'b0;
        end
        if (host_egr_size[t*EGB_W+:EGB_W] < 13'd2) begin
          chk_ok = 1'b0;
        end
        for (u = 0; u < TEN; u = u + 1) begin
          if ((u != t) && chk_on[u]) begin
            if ((host_cmem_base[t*CMB_W+:CMB_W] < host_cmem_limit[u*CMB_W+:CMB_W]) &&
                (host_cmem_base[u*CMB_W+:CMB_W] < host_cmem_limit[t*CMB_W+:CMB_W])) begin
              chk_ok = 1'b0;
            end
            if ((host_aing_size[t*AIB_W+:AIB_W] != 0) && (host_aing_size[u*AIB_W+:AIB_W] != 0) &&
                ({1'b0, host_aing_base[t*AIB_W+:AIB_W]} <
                 {1'b0, host_aing_base[u*AIB_W+:AIB_W]} + {1'b0, host_aing_size[u*AIB_W+:AIB_W]}) &&
                ({1'b0, host_aing_base[u*AIB_W+:AIB_W]} <
                 {1'b0, host_aing_base[t*AIB_W+:AIB_W]} + {1'b0, host_aing_size[t*AIB_W+:AIB_W]})) begin
              chk_ok = 1'b0;
            end
            if ((host_ling_size[t*LIB_W+:LIB_W] != 0) && (host_ling_size[u*LIB_W+:LIB_W] != 0) &&
                ({1'b0, host_ling_base[t*LIB_W+:LIB_W]} <
                 {1'b0, host_ling_base[u*LIB_W+:LIB_W]} + {1'b0, host_ling_size[u*LIB_W+:LIB_W]}) &&
                ({1'b0, host_ling_base[u*LIB_W+:LIB_W]} <
                 {1'b0, host_ling_base[t*LIB_W+:LIB_W]} + {1'b0, host_ling_size[t*LIB_W+:LIB_W]})) begin
              chk_ok = 1'b0;
            end
            if ((host_egr_size[t*EGB_W+:EGB_W] != 0) && (host_egr_size[u*EGB_W+:EGB_W] != 0) &&
                ({1'b0, host_egr_base[t*EGB_W+:EGB_W]} <
                 {1'b0, host_egr_base[u*EGB_W+:EGB_W]} + {1'b0, host_egr_size[u*EGB_W+:EGB_W]}) &&
                ({1'b0, host_egr_base[u*EGB_W+:EGB_W]} <
                 {1'b0, host_egr_base[t*EGB_W+:EGB_W]} + {1'b0, host_egr_size[t*EGB_W+:EGB_W]})) begin
              chk_ok = 1'b0;
            end
          end
        end
      end
    end
    if (chk_rsv_sum > {2'b00, host_sym_cycles}) begin
      chk_ok = 1'b0;
    end
  end

  // READ MUX
  always @(*) begin
    csr_rdata = 32'd0;
    if (csr_page_q == 4'd0) begin
      case (csr_word_q)
        H_ID:      csr_rdata = ID_VALUE;
        H_PARAMS:  csr_rdata = {8'd0, TEN[7:0], LAY[7:0], ANT[7:0]};
        H_TEN_EN:  csr_rdata[TEN-1:0] = csr_ten_en;
        H_TEN_RST: csr_rdata[TEN-1:0] = csr_ten_in_rst;
        H_SYM:     csr_rdata[15:0] = host_sym_cycles;
        H_IRQST:   csr_rdata[1:0] = host_irq_status;
        H_IRQEN:   csr_rdata[1:0] = host_irq_enable;
        H_LOCK:    csr_rdata = host_lockstep;
        H_ERRLOG:  csr_rdata = host_log_head;
        H_ERRCNT:  csr_rdata = {host_log_lost, 26'd0, host_log_count};
        H_BACKLOG: csr_rdata[15:0] = host_backlog;
        default: begin
          for (t = 0; t < TEN; t = t + 1) begin
            if (csr_word_q[9:4] == (H_TBLOCK[9:4] + t[5:0])) begin
              case (csr_word_q[3:0])
                4'h0: csr_rdata[CMB_W-1:0] = host_cmem_base[t*CMB_W+:CMB_W];
                4'h1: csr_rdata[CMB_W-1:0] = host_cmem_limit[t*CMB_W+:CMB_W];
                4'h2: csr_rdata[AIB_W-1:0] = host_aing_base[t*AIB_W+:AIB_W];
                4'h3: csr_rdata[AIB_W-1:0] = host_aing_size[t*AIB_W+:AIB_W];
                4'h4: csr_rdata[LIB_W-1:0] = host_ling_base[t*LIB_W+:LIB_W];
                4'h5: csr_rdata[LIB_W-1:0] = host_ling_size[t*LIB_W+:LIB_W];
                4'h6: csr_rdata[EGB_W-1:0] = host_egr_base[t*EGB_W+:EGB_W];
                4'h7: csr_rdata[EGB_W-1:0] = host_egr_size[t*EGB_W+:EGB_W];
                4'h8: csr_rdata[15:0] = host_rsv[t*16+:16];
                4'h9: csr_rdata[7:0] = host_fbud[t*8+:8];
                4'hA: csr_rdata[7:0] = host_rate[t*8+:8];
                default: csr_rdata = 32'd0;
              endcase
            end
          end
        end
      endcase
    end else if (csr_dl_word_q) begin
      csr_rdata = dlo_csr_rd_data;
    end else begin
      csr_rdata = page_rdata[csr_tenant*32+:32];
    end
  end

  // APB SEQUENCING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_state           <= ST_IDLE;
      csr_wr_q            <= 1'b0;
      csr_page_q          <= 4'd0;
      csr_word_q          <= 10'd0;
      csr_wdata_q         <= 32'd0;
      csr_hit_q           <= 1'b0;
      pready              <= 1'b0;
      pslverr             <= 1'b0;
      prdata              <= 32'd0;
      csr_dl_wait         <= 1'b0;
      csr_sch_push_valid  <= 1'b0;
      csr_sch_push_tenant <= {TEN_W{1'b0}};
      csr_sch_push_desc   <= 96'd0;
    end else begin
      pready             <= 1'b0;
      pslverr            <= 1'b0;
      csr_sch_push_valid <= 1'b0;
      csr_dl_wait        <= 1'b0;
      case (csr_state)
        ST_IDLE: begin
          if (csr_access) begin
            csr_wr_q    <= pwrite;
            csr_page_q  <= csr_page;
            csr_word_q  <= csr_word;
            csr_wdata_q <= pwdata;
            csr_hit_q   <= csr_host || csr_tenant_hit;
            csr_state   <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (!csr_hit_q) begin
            prdata    <= 32'd0;
            pready    <= 1'b1;
            csr_state <= ST_IDLE;
          end else if (csr_dl_hold) begin
            csr_dl_wait <= 1'b1;
          end else if (!csr_wr_q) begin
            prdata    <= csr_rdata;
            pready    <= 1'b1;
            csr_state <= ST_IDLE;
          end else if ((csr_page_q != 4'd0) && (csr_word_q == W_DESC2)) begin
            csr_sch_push_valid  <= 1'b1;
            csr_sch_push_tenant <= csr_tenant;
            csr_sch_push_desc   <= {csr_wdata_q, page_desc[csr_tenant*64+:64]};
            csr_state <= ST_PUSH;
          end else if ((csr_page_q == 4'd0) && (csr_word_q == H_TEN_EN) &&
                       ((csr_wdata_q[TEN-1:0] & ~csr_ten_en) != {TEN{1'b0}})) begin
            csr_state <= ST_CHECK;
          end else begin
            pready    <= 1'b1;
            pslverr   <= host_locked_write(csr_page_q, csr_word_q);
            csr_state <= ST_IDLE;
          end
        end
        ST_PUSH: begin
          if (sch_csr_push_done) begin
            pready    <= 1'b1;
            pslverr   <= (sch_csr_push_err != VE_NONE);
            csr_state <= ST_IDLE;
          end
        end
        ST_CHECK: begin
          pready       <= 1'b1;
          pslverr      <= !chk_ok;
          csr_state    <= ST_IDLE;
        end
        default: csr_state <= ST_IDLE;
      endcase
    end
  end

  // A host block write of an enabled tenant is refused.
  function host_locked_write;
    input [3:0] page;
    input [9:0] word;
    integer k;
    begin
      host_locked_write = 1'b0;
      if (page == 4'd0) begin
        for (k = 0; k < TEN; k = k + 1) begin
          if ((word[9:4] == (H_TBLOCK[9:4] + k[5:0])) && (word[3:0] <= 4'hA) && csr_ten_en[k]) begin
            host_locked_write = 1'b1;
          end
        end
      end
    end
  endfunction


  // HOST REGISTER WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ten_en      <= {TEN{1'b0}};
      host_sym_cycles <= 16'd11400;
      host_backlog    <= 16'd2048;
      host_irq_status <= 2'b00;
      host_irq_enable <= 2'b00;
      host_lockstep   <= 32'd0;
      host_cmem_base  <= {TEN * CMB_W{1'b0}};
      host_cmem_limit <= {TEN * CMB_W{1'b0}};
      host_aing_base  <= {TEN * AIB_W{1'b0}};
      host_aing_size  <= {TEN * AIB_W{1'b0}};
      host_ling_base  <= {TEN * LIB_W{1'b0}};
      host_ling_size  <= {TEN * LIB_W{1'b0}};
      host_egr_base   <= {TEN * EGB_W{1'b0}};
      host_egr_size   <= {TEN * EGB_W{1'b0}};
      host_rsv        <= {TEN * 16{1'b0}};
      host_fbud       <= {TEN * 8{1'b0}};
      host_rate       <= {TEN * 8{1'b0}};
      host_rst_timer  <= {TEN * 5{1'b0}};
      host_rst_pulse  <= {TEN{1'b0}};
      host_cfg_event  <= 1'b0;
      host_cfg_tag    <= 8'd0;
      host_log_pop    <= 1'b0;
    end else begin
      host_rst_pulse <= {TEN{1'b0}};
      host_cfg_event <= 1'b0;
      host_log_pop   <= 1'b0;

      for (t = 0; t < TEN; t = t + 1) begin
        if (host_rst_timer[t*5+:5] != 5'd0) begin
          host_rst_timer[t*5+:5] <= host_rst_timer[t*5+:5] - 5'd1;
        end
      end

      // enable check result
      if (csr_state == ST_CHECK) begin
        if (chk_ok) begin
          csr_ten_en <= csr_wdata_q[TEN-1:0];
        end else begin
          host_irq_status[1] <= 1'b1;
          host_cfg_event     <= 1'b1;
          host_cfg_tag       <= {{(8 - TEN) {1'b0}}, csr_wdata_q[TEN-1:0]};
        end
      end

      if (csr_do_read && (csr_page_q == 4'd0) && (csr_word_q == H_ERRLOG)) begin
        host_log_pop <= 1'b1;
      end

      if (csr_do_write && (csr_page_q == 4'd0)) begin
        case (csr_word_q)
          H_TEN_EN: begin
            // clearing bits only; setting goes through the check
            if ((csr_wdata_q[TEN-1:0] & ~csr_ten_en) == {TEN{1'b0}}) begin
              csr_ten_en <= csr_wdata_q[TEN-1:0];
            end
          end
          H_TEN_RST: begin
            for (t = 0; t < TEN; t = t + 1) begin
              if (csr_wdata_q[t] && (host_rst_timer[t*5+:5] == 5'd0)) begin
                host_rst_timer[t*5+:5] <= RST_CYCLES;
                host_rst_pulse[t]      <= 1'b1;
              end
            end
          end
          H_SYM:     host_sym_cycles <= csr_wdata_q[15:0];
          H_IRQST:   host_irq_status <= host_irq_status & ~csr_wdata_q[1:0];
          H_IRQEN:   host_irq_enable <= csr_wdata_q[1:0];
          H_BACKLOG: host_backlog <= csr_wdata_q[15:0];
          default: begin
            if (host_locked_write(csr_page_q, csr_word_q)) begin
              host_irq_status[1] <= 1'b1;
              host_cfg_event     <= 1'b1;
              host_cfg_tag       <= {2'b00, csr_word_q[9:4] - H_TBLOCK[9:4]};
            end else begin
              for (t = 0; t < TEN; t = t + 1) begin
                if (csr_word_q[9:4] == (H_TBLOCK[9:4] + t[5:0])) begin
                  case (csr_word_q[3:0])
                    4'h0: host_cmem_base[t*CMB_W+:CMB_W] <= csr_wdata_q[CMB_W-1:0];
                    4'h1: host_cmem_limit[t*CMB_W+:CMB_W] <= csr_wdata_q[CMB_W-1:0];
                    4'h2: host_aing_base[t*AIB_W+:AIB_W] <= csr_wdata_q[AIB_W-1:0];
                    4'h3: host_aing_size[t*AIB_W+:AIB_W] <= csr_wdata_q[AIB_W-1:0];
                    4'h4: host_ling_base[t*LIB_W+:LIB_W] <= csr_wdata_q[LIB_W-1:0];
                    4'h5: host_ling_size[t*LIB_W+:LIB_W] <= csr_wdata_q[LIB_W-1:0];
                    4'h6: host_egr_base[t*EGB_W+:EGB_W] <= csr_wdata_q[EGB_W-1:0];
                    4'h7: host_egr_size[t*EGB_W+:EGB_W] <= csr_wdata_q[EGB_W-1:0];
                    4'h8: host_rsv[t*16+:16] <= csr_wdata_q[15:0];
                    4'h9: host_fbud[t*8+:8] <= csr_wdata_q[7:0];
                    4'hA: host_rate[t*8+:8] <= csr_wdata_q[7:0];
                    default: ;
                  endcase
                end
              end
            end
          end
        endcase
      end

      // a new lockstep event wins over a clear in the same cycle
      if (io_csr_host_lockstep) begin
        host_lockstep      <= host_lockstep + 32'd1;
        host_irq_status[0] <= 1'b1;
      end
    end
  end

endmodule
