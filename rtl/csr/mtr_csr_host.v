// Host register page: tenant enables, soft resets, partitions, the host checks and the host log.

module mtr_csr_host #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    host_wr,
    host_rd,
    host_word,
    host_wdata,
    host_rdata,
    host_locked,
    host_chk_need,
    host_chk_done,
    host_chk_ok,
    io_csr_host_lockstep,
    irq_host,
    csr_ten_en,
    csr_ten_rst,
    csr_ten_in_rst,
    host_rst_last,
    csr_host_rsv,
    csr_host_fbud,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_host_aing_base,
    csr_host_aing_size,
    csr_host_ling_base,
    csr_host_ling_size,
    csr_host_egr_base,
    csr_host_egr_size,
    csr_host_rate,
    csr_host_sym_cycles,
    sch_csr_live,
    io_csr_egr_busy
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIELD WIDTHS
  localparam DATA_W = 32;  // APB data
  localparam WORD_W = PAGE_W - 2;  // word offset in a page
  localparam BLOCK_SHIFT = 4;  // 16 words per tenant host block
  localparam BLOCK_W = WORD_W - BLOCK_SHIFT;  // host block number
  localparam PARAM_W = 8;  // size fields of HOST_PARAMS
  localparam CMB_W = CMEM_AW + 1;
  localparam AIB_W = AING_AW + 1;
  localparam LIB_W = LING_AW + 1;  // written out as 12 in the mtr_csr port list
  localparam EGB_W = EGR_AW + 1;
  localparam RSV_W = CYC_W;
  localparam FBUD_W = GROUP_W;
  localparam SYM_CYC_W = CYC_W;  // SYM_CYCLES
  localparam RATE_W = 8;  // peak rate in 1/256 vectors per cycle
  localparam IRQ_W = 2;
  localparam IRQ_LOCKSTEP = 0;  // HOST_IRQ_STATUS bits
  localparam IRQ_CONFIG = 1;
  localparam STATUS_BUSY_LSB = 8;  // TEN_STATUS egress busy field
  localparam HOST_SRC = 2;  // host log sources
  localparam LOG_ENTRY_W = LOG_INFO_W - 1 + LOG_TAG_W + LOG_SRC_W + LOG_CODE_W;
  localparam LOG_DEPTH = 16;
  localparam LOG_COUNT_W = $clog2(LOG_DEPTH + 1);

  // RESET VALUES AND LIMITS
  localparam [DATA_W-1:0] ID_VALUE = 'h4D54_5201;
  localparam [SYM_CYC_W-1:0] SYM_CYCLES_RESET = 11400;
  localparam RST_CYCLES_INT = 16;  // soft reset length
  localparam RST_CNT_W = $clog2(RST_CYCLES_INT + 1);
  localparam [RST_CNT_W-1:0] RST_CYCLES = RST_CYCLES_INT;
  localparam [RST_CNT_W-1:0] RST_ONE = 1;
  localparam [DATA_W-1:0] LOCKSTEP_ONE = 1;

  // host word offsets
  localparam [WORD_W-1:0] H_ID = 'h000;
  localparam [WORD_W-1:0] H_PARAMS = 'h001;
  localparam [WORD_W-1:0] H_TEN_EN = 'h002;
  localparam [WORD_W-1:0] H_TEN_RST = 'h003;
  localparam [WORD_W-1:0] H_SYM = 'h004;
  localparam [WORD_W-1:0] H_IRQST = 'h005;
  localparam [WORD_W-1:0] H_IRQEN = 'h006;
  localparam [WORD_W-1:0] H_LOCK = 'h007;
  localparam [WORD_W-1:0] H_ERRLOG = 'h008;
  localparam [WORD_W-1:0] H_ERRCNT = 'h009;
  localparam [WORD_W-1:0] H_STATUS = 'h00B;
  localparam [WORD_W-1:0] H_TBLOCK = 'h010;  // first word of tenant 0's host block
  localparam [BLOCK_W-1:0] TBLOCK_FIRST = H_TBLOCK[WORD_W-1:BLOCK_SHIFT];

  // words of a tenant host block
  localparam [BLOCK_SHIFT-1:0] T_CMEM_BASE = 'h0;
  localparam [BLOCK_SHIFT-1:0] T_CMEM_LIMIT = 'h1;
  localparam [BLOCK_SHIFT-1:0] T_AING_BASE = 'h2;
  localparam [BLOCK_SHIFT-1:0] T_AING_SIZE = 'h3;
  localparam [BLOCK_SHIFT-1:0] T_LING_BASE = 'h4;
  localparam [BLOCK_SHIFT-1:0] T_LING_SIZE = 'h5;
  localparam [BLOCK_SHIFT-1:0] T_EGR_BASE = 'h6;
  localparam [BLOCK_SHIFT-1:0] T_EGR_SIZE = 'h7;
  localparam [BLOCK_SHIFT-1:0] T_RSV = 'h8;
  localparam [BLOCK_SHIFT-1:0] T_FBUD = 'h9;
  localparam [BLOCK_SHIFT-1:0] T_RATE = 'hA;

  input wire clk;
  input wire rst_n;

  // ACCESS FROM THE APB SEQUENCER
  input wire host_wr;
  input wire host_rd;
  input wire [WORD_W-1:0] host_word;
  input wire [DATA_W-1:0] host_wdata;
  output reg [DATA_W-1:0] host_rdata;
  output reg host_locked;  // a locked word of a tenant host block
  output wire host_chk_need;  // the write waits for the check
  output wire host_chk_done;
  output wire host_chk_ok;
  input wire io_csr_host_lockstep;
  output wire irq_host;

  // HOST CONFIGURATION
  output reg [TEN-1:0] csr_ten_en;
  output wire [TEN-1:0] csr_ten_rst;
  output wire [TEN-1:0] csr_ten_in_rst;
  output wire [TEN-1:0] host_rst_last;  // the soft reset ends after this cycle
  output wire [TEN*RSV_W-1:0] csr_host_rsv;
  output wire [TEN*FBUD_W-1:0] csr_host_fbud;
  output wire [TEN*CMB_W-1:0] csr_host_cmem_base;
  output wire [TEN*CMB_W-1:0] csr_host_cmem_limit;
  output wire [TEN*AIB_W-1:0] csr_host_aing_base;
  output wire [TEN*AIB_W-1:0] csr_host_aing_size;
  output wire [TEN*LIB_W-1:0] csr_host_ling_base;
  output wire [TEN*LIB_W-1:0] csr_host_ling_size;
  output wire [TEN*EGB_W-1:0] csr_host_egr_base;
  output wire [TEN*EGB_W-1:0] csr_host_egr_size;
  output wire [TEN*RATE_W-1:0] csr_host_rate;
  output wire [SYM_CYC_W-1:0] csr_host_sym_cycles;
  input wire [TEN-1:0] sch_csr_live;  // admitted jobs not completed
  input wire [TEN-1:0] io_csr_egr_busy;  // the egress holds something of the tenant

  // HOST REGISTERS
  reg [SYM_CYC_W-1:0] host_sym_cycles;
  reg [IRQ_W-1:0] host_irq_status;
  reg [IRQ_W-1:0] host_irq_enable;
  reg [DATA_W-1:0] host_lockstep;
  reg [TEN*CMB_W-1:0] host_cmem_base;
  reg [TEN*CMB_W-1:0] host_cmem_limit;
  reg [TEN*AIB_W-1:0] host_aing_base;
  reg [TEN*AIB_W-1:0] host_aing_size;
  reg [TEN*LIB_W-1:0] host_ling_base;
  reg [TEN*LIB_W-1:0] host_ling_size;
  reg [TEN*EGB_W-1:0] host_egr_base;
  reg [TEN*EGB_W-1:0] host_egr_size;
  reg [TEN*RSV_W-1:0] host_rsv;
  reg [TEN*FBUD_W-1:0] host_fbud;
  reg [TEN*RATE_W-1:0] host_rate;
  reg [TEN*RST_CNT_W-1:0] host_rst_timer;
  reg [TEN-1:0] host_rst_pulse;
  reg host_cfg_event;
  reg [LOG_TAG_W-1:0] host_cfg_tag;  // refused tenant block, enable mask, or all ones for SYM_CYCLES

  // COUNTED TENANTS
  // The egress state enters through a register, so it reaches the lock, the checks and the read
  // data from a flop and adds no path between ports of this block. TEN_STATUS is a registered copy
  // for the same reason, because live reaches the counted set at once.
  reg [TEN-1:0] host_egr_busy;
  wire [TEN-1:0] host_counted = csr_ten_en | sch_csr_live;
  reg [TEN-1:0] host_status_counted;
  reg [TEN-1:0] host_status_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_egr_busy       <= {TEN{1'b0}};
      host_status_counted <= {TEN{1'b0}};
      host_status_busy    <= {TEN{1'b0}};
    end else begin
      host_egr_busy       <= io_csr_egr_busy;
      host_status_counted <= host_counted;
      host_status_busy    <= host_egr_busy;
    end
  end

  // HOST LOG
  wire [DATA_W-1:0] host_log_head;
  wire [LOG_COUNT_W-1:0] host_log_count;
  wire host_log_lost;
  reg host_log_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire host_log_logged;  // host interrupt bits have their own sources
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HOST_SRC-1:0] host_ev_valid;
  wire [HOST_SRC*LOG_ENTRY_W-1:0] host_ev_entry;

  integer t;
  genvar g;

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
  assign csr_host_rate       = host_rate;
  assign csr_host_sym_cycles = host_sym_cycles;

  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_rst
      assign csr_ten_in_rst[g] = (host_rst_timer[g*RST_CNT_W+:RST_CNT_W] != {RST_CNT_W{1'b0}});
      assign host_rst_last[g] = (host_rst_timer[g*RST_CNT_W+:RST_CNT_W] == RST_ONE);
    end
  endgenerate
  assign irq_host = |(host_irq_status & host_irq_enable);

  // LOCKED HOST BLOCK
  // The egress words of a busy tenant stay locked after it leaves the counted set, because its
  // kept beats still leave through that partition at that weight.
  wire host_egr_word = (host_word[BLOCK_SHIFT-1:0] == T_EGR_BASE) ||
      (host_word[BLOCK_SHIFT-1:0] == T_EGR_SIZE) || (host_word[BLOCK_SHIFT-1:0] == T_RATE);

  always @(*) begin
    host_locked = 1'b0;
    for (t = 0; t < TEN; t = t + 1) begin
      if ((host_word[WORD_W-1:BLOCK_SHIFT] == (TBLOCK_FIRST + t[BLOCK_W-1:0])) &&
          (host_word[BLOCK_SHIFT-1:0] <= T_RATE) &&
          (host_counted[t] || (host_egr_busy[t] && host_egr_word))) begin
        host_locked = 1'b1;
      end
    end
  end

  // HOST LOG
  assign host_ev_valid = {host_cfg_event, io_csr_host_lockstep};
  assign host_ev_entry = {
    {{(LOG_INFO_W - 1) {1'b0}}, host_cfg_tag, EL_CONFIG, {LOG_CODE_W{1'b0}}},
    {{(LOG_INFO_W - 1) {1'b0}}, {LOG_TAG_W{1'b0}}, EL_LOCKSTEP, {LOG_CODE_W{1'b0}}}
  };

  mtr_csr_log #(
      .NSRC(HOST_SRC)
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

  // HOST CHECK
  // A write of SYM_CYCLES, or of TEN_EN that sets a bit, is applied only when the check of the
  // written value passes. Clearing enables only relaxes every rule, so such a write goes at once.
  wire host_sym_word = (host_word == H_SYM);
  assign host_chk_need = host_sym_word ||
      ((host_word == H_TEN_EN) && ((host_wdata[TEN-1:0] & ~csr_ten_en) != {TEN{1'b0}}));

  mtr_csr_check #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_start    (host_wr && host_chk_need),
      .check_en       (host_sym_word ? csr_ten_en : host_wdata[TEN-1:0]),
      .check_sym      (host_sym_word ? host_wdata[SYM_CYC_W-1:0] : host_sym_cycles),
      .check_live     (sch_csr_live),
      .check_busy     (host_egr_busy),
      .host_rsv       (host_rsv),
      .host_rate      (host_rate),
      .host_cmem_base (host_cmem_base),
      .host_cmem_limit(host_cmem_limit),
      .host_aing_base (host_aing_base),
      .host_aing_size (host_aing_size),
      .host_ling_base (host_ling_base),
      .host_ling_size (host_ling_size),
      .host_egr_base  (host_egr_base),
      .host_egr_size  (host_egr_size),
      .check_done     (host_chk_done),
      .check_ok       (host_chk_ok)
  );

  // READ MUX
  always @(*) begin
    host_rdata = {DATA_W{1'b0}};
    case (host_word)
      H_ID: host_rdata = ID_VALUE;
      H_PARAMS:
      host_rdata = {
        {(DATA_W - 3 * PARAM_W) {1'b0}}, TEN[PARAM_W-1:0], LAY[PARAM_W-1:0], ANT[PARAM_W-1:0]
      };
      H_TEN_EN: host_rdata[TEN-1:0] = csr_ten_en;
      H_TEN_RST: host_rdata[TEN-1:0] = csr_ten_in_rst;
      H_SYM: host_rdata[SYM_CYC_W-1:0] = host_sym_cycles;
      H_IRQST: host_rdata[IRQ_W-1:0] = host_irq_status;
      H_IRQEN: host_rdata[IRQ_W-1:0] = host_irq_enable;
      H_LOCK: host_rdata = host_lockstep;
      H_ERRLOG: host_rdata = host_log_head;
      H_ERRCNT: host_rdata = {host_log_lost, {(DATA_W - 1 - LOG_COUNT_W) {1'b0}}, host_log_count};
      H_STATUS: begin
        host_rdata[TEN-1:0] = host_status_counted;
        host_rdata[STATUS_BUSY_LSB+:TEN] = host_status_busy;
      end
      default: begin
        for (t = 0; t < TEN; t = t + 1) begin
          if (host_word[WORD_W-1:BLOCK_SHIFT] == (TBLOCK_FIRST + t[BLOCK_W-1:0])) begin
            case (host_word[BLOCK_SHIFT-1:0])
              T_CMEM_BASE:  host_rdata[CMB_W-1:0] = host_cmem_base[t*CMB_W+:CMB_W];
              T_CMEM_LIMIT: host_rdata[CMB_W-1:0] = host_cmem_limit[t*CMB_W+:CMB_W];
              T_AING_BASE:  host_rdata[AIB_W-1:0] = host_aing_base[t*AIB_W+:AIB_W];
              T_AING_SIZE:  host_rdata[AIB_W-1:0] = host_aing_size[t*AIB_W+:AIB_W];
              T_LING_BASE:  host_rdata[LIB_W-1:0] = host_ling_base[t*LIB_W+:LIB_W];
              T_LING_SIZE:  host_rdata[LIB_W-1:0] = host_ling_size[t*LIB_W+:LIB_W];
              T_EGR_BASE:   host_rdata[EGB_W-1:0] = host_egr_base[t*EGB_W+:EGB_W];
              T_EGR_SIZE:   host_rdata[EGB_W-1:0] = host_egr_size[t*EGB_W+:EGB_W];
              T_RSV:        host_rdata[RSV_W-1:0] = host_rsv[t*RSV_W+:RSV_W];
              T_FBUD:       host_rdata[FBUD_W-1:0] = host_fbud[t*FBUD_W+:FBUD_W];
              T_RATE:       host_rdata[RATE_W-1:0] = host_rate[t*RATE_W+:RATE_W];
              default:      host_rdata = {DATA_W{1'b0}};
            endcase
          end
        end
      end
    endcase
  end

  // HOST REGISTER WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ten_en      <= {TEN{1'b0}};
      host_sym_cycles <= SYM_CYCLES_RESET;
      host_irq_status <= {IRQ_W{1'b0}};
      host_irq_enable <= {IRQ_W{1'b0}};
      host_lockstep   <= {DATA_W{1'b0}};
      host_cmem_base  <= {TEN * CMB_W{1'b0}};
      host_cmem_limit <= {TEN * CMB_W{1'b0}};
      host_aing_base  <= {TEN * AIB_W{1'b0}};
      host_aing_size  <= {TEN * AIB_W{1'b0}};
      host_ling_base  <= {TEN * LIB_W{1'b0}};
      host_ling_size  <= {TEN * LIB_W{1'b0}};
      host_egr_base   <= {TEN * EGB_W{1'b0}};
      host_egr_size   <= {TEN * EGB_W{1'b0}};
      host_rsv        <= {TEN * RSV_W{1'b0}};
      host_fbud       <= {TEN * FBUD_W{1'b0}};
      host_rate       <= {TEN * RATE_W{1'b0}};
      host_rst_timer  <= {TEN * RST_CNT_W{1'b0}};
      host_rst_pulse  <= {TEN{1'b0}};
      host_cfg_event  <= 1'b0;
      host_cfg_tag    <= {LOG_TAG_W{1'b0}};
      host_log_pop    <= 1'b0;
    end else begin
      host_rst_pulse <= {TEN{1'b0}};
      host_cfg_event <= 1'b0;
      host_log_pop   <= 1'b0;

      for (t = 0; t < TEN; t = t + 1) begin
        if (host_rst_timer[t*RST_CNT_W+:RST_CNT_W] != {RST_CNT_W{1'b0}}) begin
          host_rst_timer[t*RST_CNT_W+:RST_CNT_W] <= host_rst_timer[t*RST_CNT_W+:RST_CNT_W] - RST_ONE;
        end
      end

      // check verdict
      if (host_chk_done) begin
        if (!host_chk_ok) begin
          host_irq_status[IRQ_CONFIG] <= 1'b1;
          host_cfg_event <= 1'b1;
          host_cfg_tag                <= host_sym_word ? {LOG_TAG_W{1'b1}} :
              {{(LOG_TAG_W - TEN) {1'b0}}, host_wdata[TEN-1:0]};
        end else if (host_sym_word) begin
          host_sym_cycles <= host_wdata[SYM_CYC_W-1:0];
        end else begin
          csr_ten_en <= host_wdata[TEN-1:0];
        end
      end

      if (host_rd && (host_word == H_ERRLOG)) begin
        host_log_pop <= 1'b1;
      end

      if (host_wr) begin
        case (host_word)
          H_TEN_EN: begin
            if (!host_chk_need) begin
              csr_ten_en <= host_wdata[TEN-1:0];
            end
          end
          H_TEN_RST: begin
            for (t = 0; t < TEN; t = t + 1) begin
              if (host_wdata[t] && (host_rst_timer[t*RST_CNT_W+:RST_CNT_W] == {RST_CNT_W{1'b0}})) begin
                host_rst_timer[t*RST_CNT_W+:RST_CNT_W] <= RST_CYCLES;
                host_rst_pulse[t]                      <= 1'b1;
              end
            end
          end
          H_SYM:   ;  // applied with the check verdict
          H_IRQST: host_irq_status <= host_irq_status & ~host_wdata[IRQ_W-1:0];
          H_IRQEN: host_irq_enable <= host_wdata[IRQ_W-1:0];
          default: begin
            if (host_locked) begin
              host_irq_status[IRQ_CONFIG] <= 1'b1;
              host_cfg_event <= 1'b1;
              host_cfg_tag <= {
                {(LOG_TAG_W - BLOCK_W) {1'b0}}, host_word[WORD_W-1:BLOCK_SHIFT] - TBLOCK_FIRST
              };
            end else begin
              for (t = 0; t < TEN; t = t + 1) begin
                if (host_word[WORD_W-1:BLOCK_SHIFT] == (TBLOCK_FIRST + t[BLOCK_W-1:0])) begin
                  case (host_word[BLOCK_SHIFT-1:0])
                    T_CMEM_BASE:  host_cmem_base[t*CMB_W+:CMB_W] <= host_wdata[CMB_W-1:0];
                    T_CMEM_LIMIT: host_cmem_limit[t*CMB_W+:CMB_W] <= host_wdata[CMB_W-1:0];
                    T_AING_BASE:  host_aing_base[t*AIB_W+:AIB_W] <= host_wdata[AIB_W-1:0];
                    T_AING_SIZE:  host_aing_size[t*AIB_W+:AIB_W] <= host_wdata[AIB_W-1:0];
                    T_LING_BASE:  host_ling_base[t*LIB_W+:LIB_W] <= host_wdata[LIB_W-1:0];
                    T_LING_SIZE:  host_ling_size[t*LIB_W+:LIB_W] <= host_wdata[LIB_W-1:0];
                    T_EGR_BASE:   host_egr_base[t*EGB_W+:EGB_W] <= host_wdata[EGB_W-1:0];
                    T_EGR_SIZE:   host_egr_size[t*EGB_W+:EGB_W] <= host_wdata[EGB_W-1:0];
                    T_RSV:        host_rsv[t*RSV_W+:RSV_W] <= host_wdata[RSV_W-1:0];
                    T_FBUD:       host_fbud[t*FBUD_W+:FBUD_W] <= host_wdata[FBUD_W-1:0];
                    T_RATE:       host_rate[t*RATE_W+:RATE_W] <= host_wdata[RATE_W-1:0];
                    default:      ;
                  endcase
                end
              end
            end
          end
        endcase
      end

      // a new lockstep event wins over a clear in the same cycle
      if (io_csr_host_lockstep) begin
        host_lockstep                 <= host_lockstep + LOCKSTEP_ONE;
        host_irq_status[IRQ_LOCKSTEP] <= 1'b1;
      end
    end
  end

endmodule
