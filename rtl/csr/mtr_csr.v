// APB register block with the host page and one page per tenant.

module mtr_csr #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    input wire clk,
    input wire rst_n,
    input wire slot_stb,

    // APB
    input  wire           psel,
    input  wire           penable,
    input  wire           pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   15:0] paddr,       // byte address, word aligned
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   31:0] pwdata,
    output reg  [   31:0] prdata,
    output reg            pready,
    output reg            pslverr,
    output wire [TEN-1:0] irq_tenant,
    output wire           irq_host,

    // HOST CONFIGURATION
    output wire [                      TEN-1:0] csr_ten_en,
    output wire [                      TEN-1:0] csr_ten_rst,
    output wire [                      TEN-1:0] csr_ten_in_rst,
    output wire [                      TEN-1:0] csr_ten_rst_next,     // the two above, a cycle ahead
    output wire [                      TEN-1:0] csr_ten_in_rst_next,
    output wire [                   TEN*16-1:0] csr_host_rsv,
    output wire [                    TEN*8-1:0] csr_host_fbud,
    output wire [TEN*($clog2(8*ANT*LAY)+1)-1:0] csr_host_cmem_base,
    output wire [TEN*($clog2(8*ANT*LAY)+1)-1:0] csr_host_cmem_limit,
    output wire [                   TEN*12-1:0] csr_host_aing_base,
    output wire [                   TEN*12-1:0] csr_host_aing_size,
    output wire [                   TEN*12-1:0] csr_host_ling_base,
    output wire [                   TEN*12-1:0] csr_host_ling_size,
    output wire [                   TEN*13-1:0] csr_host_egr_base,
    output wire [                   TEN*13-1:0] csr_host_egr_size,
    output wire [                    TEN*8-1:0] csr_host_rate,
    output wire [                         15:0] csr_host_sym_cycles,
    input  wire [                      TEN-1:0] sch_csr_live,         // admitted jobs not completed
    input  wire [                      TEN-1:0] io_csr_egr_busy,      // egress not yet empty

    // TENANT CONFIGURATION, committed
    output wire [     TEN*9-1:0] csr_cfg_nprb,
    output wire [     TEN*2-1:0] csr_cfg_bundle,
    output wire [     TEN*4-1:0] csr_cfg_kinds,
    output wire [    TEN*32-1:0] csr_cfg_rho,
    output wire [    TEN*32-1:0] csr_cfg_floor,
    output wire [    TEN*16-1:0] csr_cfg_llr_scale,
    output wire [    TEN*16-1:0] csr_cfg_ul_deadline,
    output wire [    TEN*16-1:0] csr_cfg_dl_lead,
    output wire [     TEN*8-1:0] csr_cfg_admm_budget,
    output wire [    TEN*32-1:0] csr_cfg_auto_thr,
    output wire [    TEN*32-1:0] csr_cfg_zf_sigma2,
    output wire [    TEN*32-1:0] csr_cfg_zf_power,
    output wire [TEN*ANT*32-1:0] csr_cfg_dl_gain,
    output wire [TEN*ANT*32-1:0] csr_cfg_dl_gain_shadow,   // shadow gains for the copy
    output wire [       TEN-1:0] csr_cfg_dl_gain_pending,  // a committed copy waits for a DL job
    input  wire [       TEN-1:0] dlo_csr_gain_take,

    // DESCRIPTOR PUSH AND COMPLETION QUEUE
    output reg                                      csr_sch_push_valid,
    output reg  [((TEN > 1) ? $clog2(TEN) : 1)-1:0] csr_sch_push_tenant,
    output reg  [                             95:0] csr_sch_push_desc,
    input  wire                                     sch_csr_push_done,
    input  wire [                              3:0] sch_csr_push_err,
    output wire [                          TEN-1:0] csr_sch_cq_pop,
    input  wire [                       TEN*32-1:0] sch_csr_cq_head,
    input  wire [                        TEN*5-1:0] sch_csr_cq_count,
    input  wire [                       TEN*32-1:0] sch_csr_status,

    // EVENTS, in logging order sch, io, gr, ldl, cm
    input wire [                                4:0] ev_valid,
    input wire [5*((TEN > 1) ? $clog2(TEN) : 1)-1:0] ev_tenant,
    input wire [                            5*4-1:0] ev_src,
    input wire [                            5*4-1:0] ev_code,
    input wire [                            5*8-1:0] ev_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                           5*16-1:0] ev_info,    // the log keeps bits [14:0]
    /* verilator lint_on UNUSEDSIGNAL */

    // COUNTER PULSES
    input wire [TEN-1:0] sch_csr_cnt_admit,
    input wire [TEN-1:0] sch_csr_cnt_done,
    input wire [TEN-1:0] io_csr_cnt_drop,
    input wire [TEN-1:0] io_csr_cnt_lay_drop,
    input wire [TEN-1:0] gr_csr_cnt_est_drop,
    input wire [TEN-1:0] ldl_csr_cnt_floor,
    input wire [TEN-1:0] cm_csr_cnt_rdfault,
    input wire [TEN-1:0] cm_csr_cnt_wrfault,
    input wire           io_csr_host_lockstep,

    // USER RANKING
    input  wire [                                  TEN-1:0] gr_csr_rank_valid,
    input  wire [TEN*LAY*((LAY > 1) ? $clog2(LAY) : 1)-1:0] gr_csr_rank,
    // ADMM AND AUTO COUNTS
    input  wire [                                  TEN-1:0] adm_csr_cnt_iter,
    input  wire                                             flt_csr_auto_valid,
    input  wire [        ((TEN > 1) ? $clog2(TEN) : 1)-1:0] flt_csr_auto_tenant,
    input  wire                                             flt_csr_auto_bank,
    input  wire                                             flt_csr_auto_admm,
    // DL CLIP COUNTERS AND POWER REPORTS
    output reg                                              csr_dlo_rd_valid,
    output reg  [        ((TEN > 1) ? $clog2(TEN) : 1)-1:0] csr_dlo_rd_tenant,
    output reg                                              csr_dlo_rd_sel,
    output reg  [                          $clog2(ANT)-1:0] csr_dlo_rd_ant,
    input  wire [                                     31:0] dlo_csr_rd_data,
    input  wire [                                  TEN-1:0] dlo_csr_report,
    input  wire [                                      3:0] dlo_csr_report_jid,
    input  wire [                                  TEN-1:0] dlo_csr_clip
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSRC = 5;

  // APB states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PUSH = 2'd1;
  localparam [1:0] ST_CHECK = 2'd2;
  localparam [1:0] ST_FINISH = 2'd3;

  // words handled here
  localparam [9:0] W_TEN_RST = 10'h003;  // host page
  localparam [9:0] W_DESC2 = 10'h012;
  localparam [9:0] W_CLIP0 = 10'h180;  // DL_CLIP_a at W_CLIP0 + a
  localparam [9:0] W_POWER0 = 10'h200;  // DL_POWER_a at W_POWER0 + a
  localparam [9:0] ANT_WORDS = ANT[9:0];

  // APB STATE
  reg     [         1:0] csr_state;
  reg                    csr_wr_q;
  reg     [         3:0] csr_page_q;
  reg     [         9:0] csr_word_q;
  reg     [        31:0] csr_wdata_q;
  wire                   csr_access;
  reg                    csr_hit_q;
  reg                    csr_dl_wait;  // second wait state of a DL counter read
  wire                   csr_dl_hold;
  wire    [         3:0] csr_page;
  wire    [         9:0] csr_word;
  wire                   csr_host;
  wire                   csr_tenant_hit;
  wire    [   TEN_W-1:0] csr_tenant;

  // HOST PAGE
  wire    [        31:0] host_rdata;
  wire                   host_locked;
  wire                   host_chk_need;
  wire                   host_chk_done;
  wire                   host_chk_ok;

  // TENANT PAGES
  wire    [  TEN*32-1:0] page_rdata;
  wire    [  TEN*64-1:0] page_desc;
  wire    [     TEN-1:0] page_wr;
  wire    [     TEN-1:0] page_rd;
  reg     [TEN*NSRC-1:0] log_valid;
  wire    [ NSRC*31-1:0] log_entry;

  reg     [        31:0] csr_rdata;
  wire                   csr_do_write;
  wire                   csr_do_read;
  integer                t;
  integer                u;
  genvar g;

  // DECODE
  assign csr_do_write   = (csr_state == ST_FINISH) && csr_wr_q && csr_hit_q;
  assign csr_do_read    = (csr_state == ST_FINISH) && !csr_wr_q && csr_hit_q && !csr_dl_hold;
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

  // SOFT RESET, NEXT CYCLE
  // The units whose outputs react in the first cycle of a soft reset keep their own copy of it,
  // loaded from these. They follow the TEN_RST write of the host page.
  wire [TEN-1:0] host_rst_last;
  wire host_rst_write = csr_do_write && (csr_page_q == 4'd0) && (csr_word_q == W_TEN_RST);

  assign csr_ten_rst_next = {TEN{host_rst_write}} & csr_wdata_q[TEN-1:0] & ~csr_ten_in_rst;
  assign csr_ten_in_rst_next = csr_ten_rst_next | (csr_ten_in_rst & ~host_rst_last);

  // HOST PAGE
  mtr_csr_host #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_host (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_wr             (csr_do_write && (csr_page_q == 4'd0)),
      .host_rd             (csr_do_read && (csr_page_q == 4'd0)),
      .host_word           (csr_word_q),
      .host_wdata          (csr_wdata_q),
      .host_rdata          (host_rdata),
      .host_locked         (host_locked),
      .host_chk_need       (host_chk_need),
      .host_chk_done       (host_chk_done),
      .host_chk_ok         (host_chk_ok),
      .io_csr_host_lockstep(io_csr_host_lockstep),
      .irq_host            (irq_host),
      .csr_ten_en          (csr_ten_en),
      .csr_ten_rst         (csr_ten_rst),
      .csr_ten_in_rst      (csr_ten_in_rst),
      .host_rst_last       (host_rst_last),
      .csr_host_rsv        (csr_host_rsv),
      .csr_host_fbud       (csr_host_fbud),
      .csr_host_cmem_base  (csr_host_cmem_base),
      .csr_host_cmem_limit (csr_host_cmem_limit),
      .csr_host_aing_base  (csr_host_aing_base),
      .csr_host_aing_size  (csr_host_aing_size),
      .csr_host_ling_base  (csr_host_ling_base),
      .csr_host_ling_size  (csr_host_ling_size),
      .csr_host_egr_base   (csr_host_egr_base),
      .csr_host_egr_size   (csr_host_egr_size),
      .csr_host_rate       (csr_host_rate),
      .csr_host_sym_cycles (csr_host_sym_cycles),
      .sch_csr_live        (sch_csr_live),
      .io_csr_egr_busy     (io_csr_egr_busy)
  );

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
          .clk                (clk),
          .rst_n              (rst_n),
          .slot_stb           (slot_stb),
          .page_wr            (page_wr[g]),
          .page_rd            (page_rd[g]),
          .page_word          (csr_word_q),
          .page_wdata         (csr_wdata_q),
          .page_rdata         (page_rdata[g*32+:32]),
          .cfg_nprb           (csr_cfg_nprb[g*9+:9]),
          .cfg_bundle         (csr_cfg_bundle[g*2+:2]),
          .cfg_kinds          (csr_cfg_kinds[g*4+:4]),
          .cfg_rho            (csr_cfg_rho[g*32+:32]),
          .cfg_floor          (csr_cfg_floor[g*32+:32]),
          .cfg_llr_scale      (csr_cfg_llr_scale[g*16+:16]),
          .cfg_ul_deadline    (csr_cfg_ul_deadline[g*16+:16]),
          .cfg_dl_lead        (csr_cfg_dl_lead[g*16+:16]),
          .cfg_admm_budget    (csr_cfg_admm_budget[g*8+:8]),
          .cfg_auto_thr       (csr_cfg_auto_thr[g*32+:32]),
          .cfg_zf_sigma2      (csr_cfg_zf_sigma2[g*32+:32]),
          .cfg_zf_power       (csr_cfg_zf_power[g*32+:32]),
          .cfg_dl_gain        (csr_cfg_dl_gain[g*ANT*32+:ANT*32]),
          .cfg_dl_gain_shadow (csr_cfg_dl_gain_shadow[g*ANT*32+:ANT*32]),
          .cfg_dl_gain_pending(csr_cfg_dl_gain_pending[g]),
          .dl_gain_take       (dlo_csr_gain_take[g]),
          .desc_staged        (page_desc[g*64+:64]),
          .cq_pop             (csr_sch_cq_pop[g]),
          .cq_head            (sch_csr_cq_head[g*32+:32]),
          .cq_count           (sch_csr_cq_count[g*5+:5]),
          .status             (sch_csr_status[g*32+:32]),
          .ev_valid           (log_valid[g*NSRC+:NSRC]),
          .ev_entry           (log_entry),
          .cnt_admit          (sch_csr_cnt_admit[g]),
          .cnt_done           (sch_csr_cnt_done[g]),
          .cnt_drop           (io_csr_cnt_drop[g]),
          .cnt_lay_drop       (io_csr_cnt_lay_drop[g]),
          .cnt_est_drop       (gr_csr_cnt_est_drop[g]),
          .cnt_floor          (ldl_csr_cnt_floor[g]),
          .cnt_rdfault        (cm_csr_cnt_rdfault[g]),
          .cnt_wrfault        (cm_csr_cnt_wrfault[g]),
          .rank_valid         (gr_csr_rank_valid[g]),
          .rank               (gr_csr_rank[g*LAY*LAY_IDX_W+:LAY*LAY_IDX_W]),
          .cnt_admm_iter      (adm_csr_cnt_iter[g]),
          .auto_valid         (flt_csr_auto_valid && (flt_csr_auto_tenant == g[TEN_W-1:0])),
          .auto_bank          (flt_csr_auto_bank),
          .auto_admm          (flt_csr_auto_admm),
          .dl_report          (dlo_csr_report[g]),
          .dl_report_jid      (dlo_csr_report_jid),
          .dl_clip            (dlo_csr_clip[g]),
          .irq                (irq_tenant[g])
      );
    end
  endgenerate

  // READ MUX
  always @(*) begin
    if (csr_page_q == 4'd0) begin
      csr_rdata = host_rdata;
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
            csr_sch_push_valid <= 1'b1;
            csr_sch_push_tenant <= csr_tenant;
            csr_sch_push_desc <= {csr_wdata_q, page_desc[csr_tenant*64+:64]};
            csr_state <= ST_PUSH;
          end else if ((csr_page_q == 4'd0) && host_chk_need) begin
            csr_state <= ST_CHECK;
          end else begin
            pready    <= 1'b1;
            pslverr   <= (csr_page_q == 4'd0) && host_locked;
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
          if (host_chk_done) begin
            pready    <= 1'b1;
            pslverr   <= !host_chk_ok;
            csr_state <= ST_IDLE;
          end
        end
        default: csr_state <= ST_IDLE;
      endcase
    end
  end

endmodule
