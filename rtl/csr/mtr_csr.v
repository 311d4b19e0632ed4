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
    output wire [               TEN*10-1:0] csr_host_ling_base,
    output wire [               TEN*10-1:0] csr_host_ling_size,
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
    input  wire [TEN*LAY*((LAY > 1) ? $clog2(LAY) : 1)-1:0] gr_csr_rank
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSRC = 5;
  localparam CMB_W = CMEM_AW + 1;
  localparam AIB_W = 12;
  localparam LIB_W = 10;
  localparam EGB_W = 13;
  localparam RST_CYCLES = 5'd16;
  localparam [31:0] ID_VALUE = 32'h4D54_5201;
  localparam NCNT = 14;  // admit, done, refused, drop, est_drop, pivot, cmem, abort 1..7

  // APB states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PUSH = 2'd1;
  localparam [1:0] ST_CHECK = 2'd2;
  localparam [1:0] ST_FINISH = 2'd3;

  // tenant configuration word offsets
  localparam [9:0] W_NPRB = 10'h000;
  localparam [9:0] W_BUNDLE = 10'h001;
  localparam [9:0] W_KINDS = 10'h002;
  localparam [9:0] W_RHO = 10'h003;
  localparam [9:0] W_FLOOR = 10'h004;
  localparam [9:0] W_LLR = 10'h005;
  localparam [9:0] W_ULDL = 10'h006;
  localparam [9:0] W_DLLEAD = 10'h007;
  localparam [9:0] W_BUDGET = 10'h008;
  localparam [9:0] W_THR = 10'h009;
  localparam [9:0] W_COMMIT = 10'h00F;
  localparam [9:0] W_DESC0 = 10'h010;
  localparam [9:0] W_DESC1 = 10'h011;
  localparam [9:0] W_DESC2 = 10'h012;
  localparam [9:0] W_CQHEAD = 10'h014;
  localparam [9:0] W_CQCOUNT = 10'h015;
  localparam [9:0] W_STATUS = 10'h016;
  localparam [9:0] W_ERRLOG = 10'h018;
  localparam [9:0] W_ERRCNT = 10'h019;
  localparam [9:0] W_CNT0 = 10'h020;
  localparam [9:0] W_IRQST = 10'h030;
  localparam [9:0] W_IRQEN = 10'h031;
  localparam [9:0] W_RANK0 = 10'h040;
  localparam [9:0] W_RANK1 = 10'h041;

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

  // TENANT REGISTERS, shadow and committed
  reg  [     TEN*9-1:0] sh_nprb;
  reg  [     TEN*2-1:0] sh_bundle;
  reg  [     TEN*4-1:0] sh_kinds;
  reg  [    TEN*32-1:0] sh_rho;
  reg  [    TEN*32-1:0] sh_floor;
  reg  [    TEN*16-1:0] sh_llr;
  reg  [    TEN*16-1:0] sh_uldl;
  reg  [    TEN*16-1:0] sh_dllead;
  reg  [     TEN*8-1:0] sh_budget;
  reg  [    TEN*32-1:0] sh_thr;
  reg  [     TEN*9-1:0] cm_nprb;
  reg  [     TEN*2-1:0] cm_bundle;
  reg  [     TEN*4-1:0] cm_kinds;
  reg  [    TEN*32-1:0] cm_rho;
  reg  [    TEN*32-1:0] cm_floor;
  reg  [    TEN*16-1:0] cm_llr;
  reg  [    TEN*16-1:0] cm_uldl;
  reg  [    TEN*16-1:0] cm_dllead;
  reg  [     TEN*8-1:0] cm_budget;
  reg  [    TEN*32-1:0] cm_thr;
  reg  [       TEN-1:0] ten_commit;
  reg  [    TEN*32-1:0] ten_desc0;
  reg  [    TEN*32-1:0] ten_desc1;
  reg  [    TEN*32-1:0] ten_desc2;
  reg  [     TEN*3-1:0] ten_irq_status;
  reg  [     TEN*3-1:0] ten_irq_enable;
  reg  [TEN*LAY*LAY_IDX_W-1:0] ten_rank;
  reg  [TEN*NCNT*32-1:0] ten_count;
  reg  [     TEN*5-1:0] ten_cq_count_q;
  reg  [       TEN-1:0] ten_cq_pop_q;

  // ERROR LOGS
  wire [     TEN*32-1:0] log_head;
  wire [      TEN*5-1:0] log_count;
  wire [        TEN-1:0] log_lost;
  wire [        TEN-1:0] log_logged;
  reg  [        TEN-1:0] log_pop;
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
  integer                t;
  integer                u;
  genvar                 g;

  // DECODE
  assign csr_access     = psel && penable && (csr_state == ST_IDLE) && !pready;
  assign csr_page       = paddr[15:12];
  assign csr_word       = paddr[11:2];
  assign csr_host       = (csr_page == 4'd0);
  assign csr_tenant_hit = (csr_page != 4'd0) && ({1'b0, csr_page} <= TEN[4:0]);
  assign csr_tenant     = csr_page_q[TEN_W-1:0] - 1'b1;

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
  assign csr_cfg_nprb        = cm_nprb;
  assign csr_cfg_bundle      = cm_bundle;
  assign csr_cfg_kinds       = cm_kinds;
  assign csr_cfg_rho         = cm_rho;
  assign csr_cfg_floor       = cm_floor;
  assign csr_cfg_llr_scale   = cm_llr;
  assign csr_cfg_ul_deadline = cm_uldl;
  assign csr_cfg_dl_lead     = cm_dllead;
  assign csr_cfg_admm_budget = cm_budget;
  assign csr_cfg_auto_thr    = cm_thr;

  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_rst
      assign csr_ten_in_rst[g] = (host_rst_timer[g*5+:5] != 5'd0);
      assign irq_tenant[g]     = |(ten_irq_status[g*3+:3] & ten_irq_enable[g*3+:3]);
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
    for (g = 0; g < TEN; g = g + 1) begin : g_log
      mtr_csr_log #(
          .NSRC(NSRC)
      ) u_log (
          .clk     (clk),
          .rst_n   (rst_n),
          .ev_valid(log_valid[g*NSRC+:NSRC]),
          .ev_entry(log_entry),
          .pop     (log_pop[g]),
          .head    (log_head[g*32+:32]),
          .count   (log_count[g*5+:5]),
          .lost    (log_lost[g]),
          .logged  (log_logged[g])
      );
    end
  endgenerate

  // HOST LOG
  assign host_ev_valid = {host_cfg_event, io_csr_host_lockstep};
  assign host_ev_entry = {
    {15'd0, csr_wdata_q[7:0], EL_CONFIG, 4'd0}, {15'd0, 8'd0, EL_LOCKSTEP, 4'd0}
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
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (csr_tenant == t[TEN_W-1:0]) begin
          case (csr_word_q)
            W_NPRB:    csr_rdata[8:0] = sh_nprb[t*9+:9];
            W_BUNDLE:  csr_rdata[1:0] = sh_bundle[t*2+:2];
            W_KINDS:   csr_rdata[3:0] = sh_kinds[t*4+:4];
            W_RHO:     csr_rdata = sh_rho[t*32+:32];
            W_FLOOR:   csr_rdata = sh_floor[t*32+:32];
            W_LLR:     csr_rdata[15:0] = sh_llr[t*16+:16];
            W_ULDL:    csr_rdata[15:0] = sh_uldl[t*16+:16];
            W_DLLEAD:  csr_rdata[15:0] = sh_dllead[t*16+:16];
            W_BUDGET:  csr_rdata[7:0] = sh_budget[t*8+:8];
            W_THR:     csr_rdata = sh_thr[t*32+:32];
            W_COMMIT:  csr_rdata[0] = ten_commit[t];
            W_DESC0:   csr_rdata = ten_desc0[t*32+:32];
            W_DESC1:   csr_rdata = ten_desc1[t*32+:32];
            W_DESC2:   csr_rdata = ten_desc2[t*32+:32];
            W_CQHEAD:  csr_rdata = sch_csr_cq_head[t*32+:32];
            W_CQCOUNT: csr_rdata[4:0] = sch_csr_cq_count[t*5+:5];
            W_STATUS:  csr_rdata = sch_csr_status[t*32+:32];
            W_ERRLOG:  csr_rdata = log_head[t*32+:32];
            W_ERRCNT:  csr_rdata = {log_lost[t], 26'd0, log_count[t*5+:5]};
            W_IRQST:   csr_rdata[2:0] = ten_irq_status[t*3+:3];
            W_IRQEN:   csr_rdata[2:0] = ten_irq_enable[t*3+:3];
            W_RANK0:   csr_rdata = rank_word(ten_rank[t*LAY*LAY_IDX_W+:LAY*LAY_IDX_W], 0);
            W_RANK1:   csr_rdata = rank_word(ten_rank[t*LAY*LAY_IDX_W+:LAY*LAY_IDX_W], 8);
            default: begin
              if ((csr_word_q >= W_CNT0) && (csr_word_q < W_CNT0 + 10'd7)) begin
                csr_rdata = ten_count[(t*NCNT+{22'd0, csr_word_q}-{22'd0, W_CNT0})*32+:32];
              end else if ((csr_word_q >= W_CNT0 + 10'd9) && (csr_word_q < W_CNT0 + 10'd16)) begin
                csr_rdata = ten_count[(t*NCNT+{22'd0, csr_word_q}-{22'd0, W_CNT0}-2)*32+:32];
              end
            end
          endcase
        end
      end
    end
  end

  // Ranking fields are four bits wide on the page whatever LAY is.
  function [31:0] rank_word;
    input [LAY*LAY_IDX_W-1:0] rank;
    input integer first;
    integer r;
    begin
      rank_word = 32'd0;
      for (r = 0; r < 8; r = r + 1) begin
        if (first + r < LAY) begin
          rank_word[r*4+:4] = {{(4 - LAY_IDX_W) {1'b0}}, rank[(first+r)*LAY_IDX_W+:LAY_IDX_W]};
        end
      end
    end
  endfunction

  // APB SEQUENCING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_state           <= ST_IDLE;
      csr_wr_q            <= 1'b0;
      csr_page_q          <= 4'd0;
      csr_word_q          <= 10'd0;
      csr_wdata_q         <= 32'd0;
      pready              <= 1'b0;
      pslverr             <= 1'b0;
      prdata              <= 32'd0;
      csr_sch_push_valid  <= 1'b0;
      csr_sch_push_tenant <= {TEN_W{1'b0}};
      csr_sch_push_desc   <= 96'd0;
    end else begin
      pready             <= 1'b0;
      pslverr            <= 1'b0;
      csr_sch_push_valid <= 1'b0;
      case (csr_state)
        ST_IDLE: begin
          if (csr_access) begin
            csr_wr_q    <= pwrite;
            csr_page_q  <= csr_page;
            csr_word_q  <= csr_word;
            csr_wdata_q <= pwdata;
            if (!(csr_host || csr_tenant_hit)) begin
              prdata <= 32'd0;
              pready <= 1'b1;
            end else begin
              csr_state <= ST_FINISH;
            end
          end
        end
        ST_FINISH: begin
          if (!csr_wr_q) begin
            prdata    <= csr_rdata;
            pready    <= 1'b1;
            csr_state <= ST_IDLE;
          end else if ((csr_page_q != 4'd0) && (csr_word_q == W_DESC2)) begin
            csr_sch_push_valid  <= 1'b1;
            csr_sch_push_tenant <= csr_tenant;
            csr_sch_push_desc   <= {
              csr_wdata_q, ten_desc1[csr_tenant*32+:32], ten_desc0[csr_tenant*32+:32]
            };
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

  wire csr_do_write = (csr_state == ST_FINISH) && csr_wr_q;
  wire csr_do_read = (csr_state == ST_FINISH) && !csr_wr_q;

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

  // TENANT REGISTER WRITES, COMMIT AND COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        sh_nprb[t*9+:9]     <= 9'd273;
        sh_bundle[t*2+:2]   <= BUN_4;
        sh_kinds[t*4+:4]    <= 4'b0001;
        sh_llr[t*16+:16]    <= 16'h0100;
        sh_uldl[t*16+:16]   <= 16'd11400;
        cm_nprb[t*9+:9]     <= 9'd273;
        cm_bundle[t*2+:2]   <= BUN_4;
        cm_kinds[t*4+:4]    <= 4'b0001;
        cm_llr[t*16+:16]    <= 16'h0100;
        cm_uldl[t*16+:16]   <= 16'd11400;
      end
      sh_rho         <= {TEN * 32{1'b0}};
      sh_floor       <= {TEN * 32{1'b0}};
      sh_dllead      <= {TEN * 16{1'b0}};
      sh_budget      <= {TEN * 8{1'b0}};
      sh_thr         <= {TEN * 32{1'b0}};
      cm_rho         <= {TEN * 32{1'b0}};
      cm_floor       <= {TEN * 32{1'b0}};
      cm_dllead      <= {TEN * 16{1'b0}};
      cm_budget      <= {TEN * 8{1'b0}};
      cm_thr         <= {TEN * 32{1'b0}};
      ten_commit     <= {TEN{1'b0}};
      ten_desc0      <= {TEN * 32{1'b0}};
      ten_desc1      <= {TEN * 32{1'b0}};
      ten_desc2      <= {TEN * 32{1'b0}};
      ten_irq_status <= {TEN * 3{1'b0}};
      ten_irq_enable <= {TEN * 3{1'b0}};
      ten_rank       <= {TEN * LAY * LAY_IDX_W{1'b0}};
      ten_count      <= {TEN * NCNT * 32{1'b0}};
      ten_cq_count_q <= {TEN * 5{1'b0}};
      ten_cq_pop_q   <= {TEN{1'b0}};
      csr_sch_cq_pop <= {TEN{1'b0}};
      log_pop        <= {TEN{1'b0}};
    end else begin
      csr_sch_cq_pop <= {TEN{1'b0}};
      log_pop        <= {TEN{1'b0}};
      ten_cq_count_q <= sch_csr_cq_count;
      ten_cq_pop_q   <= csr_sch_cq_pop;

      for (t = 0; t < TEN; t = t + 1) begin
        // commit at the slot strobe; a write in the same cycle lands in the shadow
        if (slot_stb && ten_commit[t]) begin
          cm_nprb[t*9+:9]     <= sh_nprb[t*9+:9];
          cm_bundle[t*2+:2]   <= sh_bundle[t*2+:2];
          cm_kinds[t*4+:4]    <= sh_kinds[t*4+:4];
          cm_rho[t*32+:32]    <= sh_rho[t*32+:32];
          cm_floor[t*32+:32]  <= sh_floor[t*32+:32];
          cm_llr[t*16+:16]    <= sh_llr[t*16+:16];
          cm_uldl[t*16+:16]   <= sh_uldl[t*16+:16];
          cm_dllead[t*16+:16] <= sh_dllead[t*16+:16];
          cm_budget[t*8+:8]   <= sh_budget[t*8+:8];
          cm_thr[t*32+:32]    <= sh_thr[t*32+:32];
          ten_commit[t]       <= 1'b0;
        end

        if (gr_csr_rank_valid[t]) begin
          ten_rank[t*LAY*LAY_IDX_W+:LAY*LAY_IDX_W] <= gr_csr_rank[t*LAY*LAY_IDX_W+:LAY*LAY_IDX_W];
        end

        // counters
        if (sch_csr_cnt_admit[t]) ten_count[(t*NCNT+0)*32+:32] <= ten_count[(t*NCNT+0)*32+:32] + 32'd1;
        if (sch_csr_cnt_done[t]) ten_count[(t*NCNT+1)*32+:32] <= ten_count[(t*NCNT+1)*32+:32] + 32'd1;
        if (log_valid[t*NSRC+0] && (ev_src[3:0] == EL_PUSH)) begin
          ten_count[(t*NCNT+2)*32+:32] <= ten_count[(t*NCNT+2)*32+:32] + 32'd1;
        end
        if (io_csr_cnt_drop[t] || io_csr_cnt_lay_drop[t]) begin
          ten_count[(t*NCNT+3)*32+:32] <= ten_count[(t*NCNT+3)*32+:32] +
              {31'd0, io_csr_cnt_drop[t]} + {31'd0, io_csr_cnt_lay_drop[t]};
        end
        if (gr_csr_cnt_est_drop[t]) ten_count[(t*NCNT+4)*32+:32] <= ten_count[(t*NCNT+4)*32+:32] + 32'd1;
        if (ldl_csr_cnt_floor[t]) ten_count[(t*NCNT+5)*32+:32] <= ten_count[(t*NCNT+5)*32+:32] + 32'd1;
        if (cm_csr_cnt_rdfault[t] || cm_csr_cnt_wrfault[t]) begin
          ten_count[(t*NCNT+6)*32+:32] <= ten_count[(t*NCNT+6)*32+:32] +
              {31'd0, cm_csr_cnt_rdfault[t]} + {31'd0, cm_csr_cnt_wrfault[t]};
        end
        for (u = 1; u < 8; u = u + 1) begin
          if (log_valid[t*NSRC+0] && (ev_src[3:0] == EL_JOB) && (ev_code[3:0] == u[3:0])) begin
            ten_count[(t*NCNT+6+u)*32+:32] <= ten_count[(t*NCNT+6+u)*32+:32] + 32'd1;
          end
        end
      end

      // accesses
      if (csr_do_read && (csr_page_q != 4'd0)) begin
        if (csr_word_q == W_CQHEAD) begin
          csr_sch_cq_pop[csr_tenant] <= sch_csr_cq_head[csr_tenant*32+31];
        end
        if (csr_word_q == W_ERRLOG) begin
          log_pop[csr_tenant] <= 1'b1;
        end
      end
      if (csr_do_write && (csr_page_q != 4'd0)) begin
        case (csr_word_q)
          W_NPRB:   sh_nprb[csr_tenant*9+:9] <= csr_wdata_q[8:0];
          W_BUNDLE: sh_bundle[csr_tenant*2+:2] <= csr_wdata_q[1:0];
          W_KINDS:  sh_kinds[csr_tenant*4+:4] <= csr_wdata_q[3:0];
          W_RHO:    sh_rho[csr_tenant*32+:32] <= csr_wdata_q;
          W_FLOOR:  sh_floor[csr_tenant*32+:32] <= csr_wdata_q;
          W_LLR:    sh_llr[csr_tenant*16+:16] <= csr_wdata_q[15:0];
          W_ULDL:   sh_uldl[csr_tenant*16+:16] <= csr_wdata_q[15:0];
          W_DLLEAD: sh_dllead[csr_tenant*16+:16] <= csr_wdata_q[15:0];
          W_BUDGET: sh_budget[csr_tenant*8+:8] <= csr_wdata_q[7:0];
          W_THR:    sh_thr[csr_tenant*32+:32] <= csr_wdata_q;
          W_COMMIT: begin
            if (csr_wdata_q[0]) begin
              ten_commit[csr_tenant] <= 1'b1;
            end
          end
          W_DESC0:  ten_desc0[csr_tenant*32+:32] <= csr_wdata_q;
          W_DESC1:  ten_desc1[csr_tenant*32+:32] <= csr_wdata_q;
          W_DESC2:  ten_desc2[csr_tenant*32+:32] <= csr_wdata_q;
          W_IRQST:  ten_irq_status[csr_tenant*3+:3] <= ten_irq_status[csr_tenant*3+:3] & ~csr_wdata_q[2:0];
          W_IRQEN:  ten_irq_enable[csr_tenant*3+:3] <= csr_wdata_q[2:0];
          default:  ;
        endcase
      end

      // interrupt sources, a new event wins over a clear in the same cycle
      for (t = 0; t < TEN; t = t + 1) begin
        if (ten_cq_count_q[t*5+:5] - {4'd0, ten_cq_pop_q[t]} < sch_csr_cq_count[t*5+:5]) begin
          ten_irq_status[t*3+0] <= 1'b1;
        end
        if (log_logged[t]) begin
          ten_irq_status[t*3+1] <= 1'b1;
        end
        if (ldl_csr_cnt_floor[t]) begin
          ten_irq_status[t*3+2] <= 1'b1;
        end
      end
    end
  end

endmodule
