// One tenant's register page: shadow and committed configuration, counters, log and interrupts.

module mtr_csr_page #(
    parameter ANT  = 64,
    parameter LAY  = 16,
    parameter NSRC = 5
) (
    clk,
    rst_n,
    slot_stb,
    page_wr,
    page_rd,
    page_word,
    page_wdata,
    page_rdata,
    cfg_nprb,
    cfg_bundle,
    cfg_kinds,
    cfg_rho,
    cfg_floor,
    cfg_llr_scale,
    cfg_ul_deadline,
    cfg_dl_lead,
    cfg_admm_budget,
    cfg_auto_thr,
    cfg_zf_sigma2,
    cfg_zf_power,
    cfg_dl_gain,
    cfg_dl_gain_shadow,
    cfg_dl_gain_pending,
    dl_gain_take,
    desc_staged,
    cq_pop,
    cq_head,
    cq_count,
    status,
    ev_valid,
    ev_entry,
    cnt_admit,
    cnt_done,
    cnt_drop,
    cnt_lay_drop,
    cnt_est_drop,
    cnt_floor,
    cnt_rdfault,
    cnt_wrfault,
    rank_valid,
    rank,
    cnt_admm_iter,
    auto_valid,
    auto_bank,
    auto_admm,
    dl_report,
    dl_report_jid,
    dl_clip,
    irq
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LAY_IDX_W = (LAY > 1) ? $clog2(LAY) : 1;
  localparam NCNT = 14;  // admit, done, refused, drop, est_drop, pivot, cmem, abort 1..7
  localparam SCH_SRC = 0;  // the scheduler is event source 0
  localparam IRQ_W = 5;
  localparam ANT_IDX_W = $clog2(ANT);

  // FIELD WIDTHS
  localparam DATA_W = 32;
  localparam WORD_W = PAGE_W - 2;  // word index inside the 4 KB page
  localparam ENTRY_W = DATA_W - 1;  // error log entry without its valid bit
  localparam GAIN_W = DATA_W;
  localparam NPRB_W = D1_NPRB_W;
  localparam BUNDLE_W = 2;
  localparam KINDS_W = 1 << D2_KIND_W;  // one bit per kind code
  localparam HALF_W = 16;  // LLR scale, UL deadline and DL lead
  localparam BUDGET_W = 8;
  localparam JID_W = 4;
  localparam SEQ_W = 16;
  localparam CQ_CNT_W = 5;
  localparam LOG_CNT_W = 5;
  localparam SRC_W = 4;
  localparam CODE_W = 4;
  localparam RANK_FIELD_W = 4;  // ranking field on the page, whatever LAY is
  localparam RANKS_PER_WORD = DATA_W / RANK_FIELD_W;
  localparam AUTO_CNT = 4;  // {bank, admm}
  localparam ABORT_CODES = 8;  // status codes, 1 to 7 counted
  localparam ABORT_BASE = 6;  // CNT_ABORT_1 is counter 7
  localparam PLAIN_CNT = 7;  // counters from W_CNT0 on
  localparam DLREP_PAD_W = DATA_W - SEQ_W - JID_W;
  localparam ERRCNT_PAD_W = DATA_W - 1 - LOG_CNT_W;

  // BIT AND COUNTER POSITIONS
  localparam COMMIT_BIT = 0;
  localparam IRQ_CPL = 0;  // completion posted
  localparam IRQ_ERR = 1;  // error logged
  localparam IRQ_PIVOT = 2;  // pivot floor hit
  localparam IRQ_REPORT = 3;  // DL power report latched
  localparam IRQ_CLIP = 4;  // DL sample clipped
  localparam CNT_ADMIT = 0;
  localparam CNT_DONE = 1;
  localparam CNT_REFUSED = 2;
  localparam CNT_DROP = 3;
  localparam CNT_EST_DROP = 4;
  localparam CNT_PIVOT = 5;
  localparam CNT_CMEM = 6;

  // RESET VALUES
  localparam [NPRB_W-1:0] NPRB_RESET = 273;  // the widest carrier
  localparam [KINDS_W-1:0] KINDS_RESET = 1 << KIND_MMSE;
  localparam [HALF_W-1:0] LLR_SCALE_RESET = 'h0100;  // 1.0 in Q8.8
  localparam [HALF_W-1:0] UL_DEADLINE_RESET = 11400;
  localparam [GAIN_W-1:0] GAIN_ONE = 'h0000_4000;  // 1.0 in Q2.14 on I, 0 on Q
  localparam [DATA_W-1:0] ONE = 1;
  localparam [WORD_W-1:0] ANT_WORDS = ANT[WORD_W-1:0];

  // word offsets inside the page
  localparam [WORD_W-1:0] W_NPRB = 'h000;
  localparam [WORD_W-1:0] W_BUNDLE = 'h001;
  localparam [WORD_W-1:0] W_KINDS = 'h002;
  localparam [WORD_W-1:0] W_RHO = 'h003;
  localparam [WORD_W-1:0] W_FLOOR = 'h004;
  localparam [WORD_W-1:0] W_LLR = 'h005;
  localparam [WORD_W-1:0] W_ULDL = 'h006;
  localparam [WORD_W-1:0] W_DLLEAD = 'h007;
  localparam [WORD_W-1:0] W_BUDGET = 'h008;
  localparam [WORD_W-1:0] W_THR = 'h009;
  localparam [WORD_W-1:0] W_ZFSIG = 'h00A;
  localparam [WORD_W-1:0] W_ZFPOW = 'h00B;
  localparam [WORD_W-1:0] W_COMMIT = 'h00F;
  localparam [WORD_W-1:0] W_DESC0 = 'h010;
  localparam [WORD_W-1:0] W_DESC1 = 'h011;
  localparam [WORD_W-1:0] W_DESC2 = 'h012;
  localparam [WORD_W-1:0] W_CQHEAD = 'h014;
  localparam [WORD_W-1:0] W_CQCOUNT = 'h015;
  localparam [WORD_W-1:0] W_STATUS = 'h016;
  localparam [WORD_W-1:0] W_ERRLOG = 'h018;
  localparam [WORD_W-1:0] W_ERRCNT = 'h019;
  localparam [WORD_W-1:0] W_CNT0 = 'h020;
  localparam [WORD_W-1:0] W_ITER = 'h027;
  localparam [WORD_W-1:0] W_ABORT0 = 'h028;  // CNT_ABORT_s at W_ABORT0 + s
  localparam [WORD_W-1:0] W_IRQST = 'h030;
  localparam [WORD_W-1:0] W_IRQEN = 'h031;
  localparam [WORD_W-1:0] W_AUTO0 = 'h038;  // {MMSE, ADMM} of bank 0, then of bank 1
  localparam [WORD_W-1:0] W_RANK0 = 'h040;
  localparam [WORD_W-1:0] W_RANK1 = 'h041;
  localparam [WORD_W-1:0] W_DLREP = 'h044;
  localparam [WORD_W-1:0] W_GAIN0 = 'h100;  // DL_GAIN_a at W_GAIN0 + a

  input wire clk;
  input wire rst_n;
  input wire slot_stb;

  // ACCESS, one cycle strobes
  input wire page_wr;
  input wire page_rd;
  input wire [WORD_W-1:0] page_word;
  input wire [DATA_W-1:0] page_wdata;
  output reg [DATA_W-1:0] page_rdata;

  // COMMITTED CONFIGURATION
  output reg [NPRB_W-1:0] cfg_nprb;
  output reg [BUNDLE_W-1:0] cfg_bundle;
  output reg [KINDS_W-1:0] cfg_kinds;
  output reg [DATA_W-1:0] cfg_rho;
  output reg [DATA_W-1:0] cfg_floor;
  output reg [HALF_W-1:0] cfg_llr_scale;
  output reg [HALF_W-1:0] cfg_ul_deadline;
  output reg [HALF_W-1:0] cfg_dl_lead;
  output reg [BUDGET_W-1:0] cfg_admm_budget;
  output reg [DATA_W-1:0] cfg_auto_thr;
  output reg [DATA_W-1:0] cfg_zf_sigma2;
  output reg [DATA_W-1:0] cfg_zf_power;
  output reg [ANT*GAIN_W-1:0] cfg_dl_gain;
  output wire [2*DATA_W-1:0] desc_staged;  // {DESC1, DESC0}

  // DL GAIN COPY, taken by mtr_dlout at the first vector of a DL job
  output wire [ANT*GAIN_W-1:0] cfg_dl_gain_shadow;
  output reg cfg_dl_gain_pending;
  input wire dl_gain_take;

  // SCHEDULER
  output reg cq_pop;
  input wire [DATA_W-1:0] cq_head;
  input wire [CQ_CNT_W-1:0] cq_count;
  input wire [DATA_W-1:0] status;

  // EVENTS AND COUNTER PULSES
  input wire [NSRC-1:0] ev_valid;
  input wire [NSRC*ENTRY_W-1:0] ev_entry;
  input wire cnt_admit;
  input wire cnt_done;
  input wire cnt_drop;
  input wire cnt_lay_drop;
  input wire cnt_est_drop;
  input wire cnt_floor;
  input wire cnt_rdfault;
  input wire cnt_wrfault;
  input wire rank_valid;
  input wire [LAY*LAY_IDX_W-1:0] rank;
  input wire cnt_admm_iter;
  input wire auto_valid;
  input wire auto_bank;
  input wire auto_admm;
  input wire dl_report;
  input wire [JID_W-1:0] dl_report_jid;
  input wire dl_clip;
  output wire irq;

  // SHADOW COPIES
  reg [NPRB_W-1:0] sh_nprb;
  reg [BUNDLE_W-1:0] sh_bundle;
  reg [KINDS_W-1:0] sh_kinds;
  reg [DATA_W-1:0] sh_rho;
  reg [DATA_W-1:0] sh_floor;
  reg [HALF_W-1:0] sh_llr_scale;
  reg [HALF_W-1:0] sh_ul_deadline;
  reg [HALF_W-1:0] sh_dl_lead;
  reg [BUDGET_W-1:0] sh_admm_budget;
  reg [DATA_W-1:0] sh_auto_thr;
  reg [DATA_W-1:0] sh_zf_sigma2;
  reg [DATA_W-1:0] sh_zf_power;
  reg [ANT*GAIN_W-1:0] sh_dl_gain;
  reg commit_req;

  // The take arrives one cycle after the vector that read the shadow gains, so the gain word
  // written in that cycle is kept here and put back into the copy.
  reg gain_wr_q;
  reg [ANT_IDX_W-1:0] gain_wr_index_q;
  reg [GAIN_W-1:0] gain_wr_old_q;

  reg [DATA_W-1:0] desc0;
  reg [DATA_W-1:0] desc1;
  reg [DATA_W-1:0] desc2;
  reg [IRQ_W-1:0] irq_status;
  reg [IRQ_W-1:0] irq_enable;
  reg [LAY*LAY_IDX_W-1:0] rank_q;
  reg [NCNT*DATA_W-1:0] count;
  reg [DATA_W-1:0] count_iter;
  reg [AUTO_CNT*DATA_W-1:0] count_auto;  // index 2 bank + admm
  reg [JID_W-1:0] dl_report_jid_q;
  reg [SEQ_W-1:0] dl_report_seq;
  reg [CQ_CNT_W-1:0] cq_count_q;
  reg cq_pop_q;
  reg log_pop;

  wire [DATA_W-1:0] log_head;
  wire [LOG_CNT_W-1:0] log_count;
  wire log_lost;
  wire log_logged;
  wire [SRC_W-1:0] sch_src;
  wire [CODE_W-1:0] sch_code;
  wire gain_word = (page_word >= W_GAIN0) && (page_word < W_GAIN0 + ANT_WORDS);
  wire [ANT_IDX_W-1:0] gain_index = page_word[ANT_IDX_W-1:0];  // W_GAIN0 is aligned to 256 words
  wire gain_write = page_wr && gain_word;
  reg [ANT*GAIN_W-1:0] gain_copy;
  integer s;

  assign desc_staged = {desc1, desc0};
  assign cfg_dl_gain_shadow = sh_dl_gain;
  assign irq = |(irq_status & irq_enable);
  assign sch_code = ev_entry[SCH_SRC*ENTRY_W+:CODE_W];
  assign sch_src = ev_entry[SCH_SRC*ENTRY_W+CODE_W+:SRC_W];

  // ERROR LOG
  mtr_csr_log #(
      .NSRC(NSRC)
  ) u_log (
      .clk     (clk),
      .rst_n   (rst_n),
      .ev_valid(ev_valid),
      .ev_entry(ev_entry),
      .pop     (log_pop),
      .head    (log_head),
      .count   (log_count),
      .lost    (log_lost),
      .logged  (log_logged)
  );

  // READ
  always @(*) begin
    page_rdata = {DATA_W{1'b0}};
    case (page_word)
      W_NPRB:    page_rdata[NPRB_W-1:0] = sh_nprb;
      W_BUNDLE:  page_rdata[BUNDLE_W-1:0] = sh_bundle;
      W_KINDS:   page_rdata[KINDS_W-1:0] = sh_kinds;
      W_RHO:     page_rdata = sh_rho;
      W_FLOOR:   page_rdata = sh_floor;
      W_LLR:     page_rdata[HALF_W-1:0] = sh_llr_scale;
      W_ULDL:    page_rdata[HALF_W-1:0] = sh_ul_deadline;
      W_DLLEAD:  page_rdata[HALF_W-1:0] = sh_dl_lead;
      W_BUDGET:  page_rdata[BUDGET_W-1:0] = sh_admm_budget;
      W_THR:     page_rdata = sh_auto_thr;
      W_ZFSIG:   page_rdata = sh_zf_sigma2;
      W_ZFPOW:   page_rdata = sh_zf_power;
      W_ITER:    page_rdata = count_iter;
      W_DLREP:   page_rdata = {dl_report_seq, {DLREP_PAD_W{1'b0}}, dl_report_jid_q};
      W_COMMIT:  page_rdata[COMMIT_BIT] = commit_req;
      W_DESC0:   page_rdata = desc0;
      W_DESC1:   page_rdata = desc1;
      W_DESC2:   page_rdata = desc2;
      W_CQHEAD:  page_rdata = cq_head;
      W_CQCOUNT: page_rdata[CQ_CNT_W-1:0] = cq_count;
      W_STATUS:  page_rdata = status;
      W_ERRLOG:  page_rdata = log_head;
      W_ERRCNT:  page_rdata = {log_lost, {ERRCNT_PAD_W{1'b0}}, log_count};
      W_IRQST:   page_rdata[IRQ_W-1:0] = irq_status;
      W_IRQEN:   page_rdata[IRQ_W-1:0] = irq_enable;
      W_RANK0:   page_rdata = rank_word(rank_q, 0);
      W_RANK1:   page_rdata = rank_word(rank_q, RANKS_PER_WORD);
      default: begin
        if ((page_word >= W_CNT0) && (page_word < W_CNT0 + PLAIN_CNT)) begin
          page_rdata = count[(page_word-W_CNT0)*DATA_W+:DATA_W];
        end else if ((page_word > W_ABORT0) && (page_word < W_ABORT0 + ABORT_CODES)) begin
          page_rdata = count[(page_word-W_ABORT0+ABORT_BASE)*DATA_W+:DATA_W];
        end else if ((page_word >= W_AUTO0) && (page_word < W_AUTO0 + AUTO_CNT)) begin
          page_rdata = count_auto[(page_word-W_AUTO0)*DATA_W+:DATA_W];
        end else if (gain_word) begin
          page_rdata = sh_dl_gain[gain_index*GAIN_W+:GAIN_W];
        end
      end
    endcase
  end

  function [DATA_W-1:0] rank_word;
    input [LAY*LAY_IDX_W-1:0] ranks;
    input integer first;
    integer r;
    begin
      rank_word = {DATA_W{1'b0}};
      for (r = 0; r < RANKS_PER_WORD; r = r + 1) begin
        if (first + r < LAY) begin
          rank_word[r*RANK_FIELD_W+:RANK_FIELD_W] = {
            {(RANK_FIELD_W - LAY_IDX_W) {1'b0}}, ranks[(first+r)*LAY_IDX_W+:LAY_IDX_W]
          };
        end
      end
    end
  endfunction

  // DL GAIN COPY SOURCE
  // The shadow gains as mtr_dlout read them in the cycle before the take.
  always @(*) begin
    gain_copy = sh_dl_gain;
    if (gain_wr_q) begin
      gain_copy[gain_wr_index_q*GAIN_W+:GAIN_W] = gain_wr_old_q;
    end
  end

  // CONFIGURATION, DESCRIPTOR STAGING AND INTERRUPTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_nprb             <= NPRB_RESET;
      sh_bundle           <= BUN_4;
      sh_kinds            <= KINDS_RESET;
      sh_rho              <= {DATA_W{1'b0}};
      sh_floor            <= {DATA_W{1'b0}};
      sh_llr_scale        <= LLR_SCALE_RESET;
      sh_ul_deadline      <= UL_DEADLINE_RESET;
      sh_dl_lead          <= {HALF_W{1'b0}};
      sh_admm_budget      <= {BUDGET_W{1'b0}};
      sh_auto_thr         <= {DATA_W{1'b0}};
      sh_zf_sigma2        <= {DATA_W{1'b0}};
      sh_zf_power         <= {DATA_W{1'b0}};
      sh_dl_gain          <= {ANT{GAIN_ONE}};
      cfg_nprb            <= NPRB_RESET;
      cfg_bundle          <= BUN_4;
      cfg_kinds           <= KINDS_RESET;
      cfg_rho             <= {DATA_W{1'b0}};
      cfg_floor           <= {DATA_W{1'b0}};
      cfg_llr_scale       <= LLR_SCALE_RESET;
      cfg_ul_deadline     <= UL_DEADLINE_RESET;
      cfg_dl_lead         <= {HALF_W{1'b0}};
      cfg_admm_budget     <= {BUDGET_W{1'b0}};
      cfg_auto_thr        <= {DATA_W{1'b0}};
      cfg_zf_sigma2       <= {DATA_W{1'b0}};
      cfg_zf_power        <= {DATA_W{1'b0}};
      cfg_dl_gain         <= {ANT{GAIN_ONE}};
      cfg_dl_gain_pending <= 1'b0;
      gain_wr_q           <= 1'b0;
      gain_wr_index_q     <= {ANT_IDX_W{1'b0}};
      gain_wr_old_q       <= {GAIN_W{1'b0}};
      commit_req          <= 1'b0;
      desc0               <= {DATA_W{1'b0}};
      desc1               <= {DATA_W{1'b0}};
      desc2               <= {DATA_W{1'b0}};
      irq_status          <= {IRQ_W{1'b0}};
      irq_enable          <= {IRQ_W{1'b0}};
      dl_report_jid_q     <= {JID_W{1'b0}};
      dl_report_seq       <= {SEQ_W{1'b0}};
      rank_q              <= {LAY * LAY_IDX_W{1'b0}};
      cq_count_q          <= {CQ_CNT_W{1'b0}};
      cq_pop_q            <= 1'b0;
      cq_pop              <= 1'b0;
      log_pop             <= 1'b0;
    end else begin
      cq_count_q <= cq_count;
      cq_pop_q   <= cq_pop;
      cq_pop     <= page_rd && (page_word == W_CQHEAD) && cq_head[CQ_VALID_BIT];
      log_pop    <= page_rd && (page_word == W_ERRLOG);

      gain_wr_q  <= gain_write;
      if (gain_write) begin
        gain_wr_index_q <= gain_index;
        gain_wr_old_q   <= sh_dl_gain[gain_index*GAIN_W+:GAIN_W];
      end

      // DL gain copy, a commit in the same cycle marks the next one pending
      if (dl_gain_take) begin
        cfg_dl_gain         <= gain_copy;
        cfg_dl_gain_pending <= 1'b0;
      end

      // commit at the slot strobe, a write in the same cycle lands in the shadow
      if (slot_stb && commit_req) begin
        cfg_nprb            <= sh_nprb;
        cfg_bundle          <= sh_bundle;
        cfg_kinds           <= sh_kinds;
        cfg_rho             <= sh_rho;
        cfg_floor           <= sh_floor;
        cfg_llr_scale       <= sh_llr_scale;
        cfg_ul_deadline     <= sh_ul_deadline;
        cfg_dl_lead         <= sh_dl_lead;
        cfg_admm_budget     <= sh_admm_budget;
        cfg_auto_thr        <= sh_auto_thr;
        cfg_zf_sigma2       <= sh_zf_sigma2;
        cfg_zf_power        <= sh_zf_power;
        cfg_dl_gain_pending <= 1'b1;
        commit_req          <= 1'b0;
      end

      if (rank_valid) begin
        rank_q <= rank;
      end
      if (dl_report) begin
        dl_report_jid_q <= dl_report_jid;
        dl_report_seq   <= dl_report_seq + 1'b1;
      end

      if (page_wr) begin
        case (page_word)
          W_NPRB:   sh_nprb <= page_wdata[NPRB_W-1:0];
          W_BUNDLE: sh_bundle <= page_wdata[BUNDLE_W-1:0];
          W_KINDS:  sh_kinds <= page_wdata[KINDS_W-1:0];
          W_RHO:    sh_rho <= page_wdata;
          W_FLOOR:  sh_floor <= page_wdata;
          W_LLR:    sh_llr_scale <= page_wdata[HALF_W-1:0];
          W_ULDL:   sh_ul_deadline <= page_wdata[HALF_W-1:0];
          W_DLLEAD: sh_dl_lead <= page_wdata[HALF_W-1:0];
          W_BUDGET: sh_admm_budget <= page_wdata[BUDGET_W-1:0];
          W_THR:    sh_auto_thr <= page_wdata;
          W_ZFSIG:  sh_zf_sigma2 <= page_wdata;
          W_ZFPOW:  sh_zf_power <= page_wdata;
          W_COMMIT: begin
            if (page_wdata[COMMIT_BIT]) begin
              commit_req <= 1'b1;
            end
          end
          W_DESC0:  desc0 <= page_wdata;
          W_DESC1:  desc1 <= page_wdata;
          W_DESC2:  desc2 <= page_wdata;
          W_IRQST:  irq_status <= irq_status & ~page_wdata[IRQ_W-1:0];
          W_IRQEN:  irq_enable <= page_wdata[IRQ_W-1:0];
          default: begin
            if (gain_word) begin
              sh_dl_gain[gain_index*GAIN_W+:GAIN_W] <= page_wdata;
            end
          end
        endcase
      end

      // a new event wins over a clear in the same cycle
      if (cq_count_q - {{(CQ_CNT_W - 1) {1'b0}}, cq_pop_q} < cq_count) begin
        irq_status[IRQ_CPL] <= 1'b1;
      end
      if (log_logged) begin
        irq_status[IRQ_ERR] <= 1'b1;
      end
      if (cnt_floor) begin
        irq_status[IRQ_PIVOT] <= 1'b1;
      end
      if (dl_report) begin
        irq_status[IRQ_REPORT] <= 1'b1;
      end
      if (dl_clip) begin
        irq_status[IRQ_CLIP] <= 1'b1;
      end
    end
  end

  // COUNTER PULSES, two at most per counter
  reg [PLAIN_CNT-1:0] count_pulse;
  reg [PLAIN_CNT-1:0] count_pulse_extra;

  always @(*) begin
    count_pulse                 = {PLAIN_CNT{1'b0}};
    count_pulse_extra           = {PLAIN_CNT{1'b0}};
    count_pulse[CNT_ADMIT]      = cnt_admit;
    count_pulse[CNT_DONE]       = cnt_done;
    count_pulse[CNT_REFUSED]    = ev_valid[SCH_SRC] && (sch_src == EL_PUSH);
    count_pulse[CNT_DROP]       = cnt_drop;
    count_pulse_extra[CNT_DROP] = cnt_lay_drop;
    count_pulse[CNT_EST_DROP]   = cnt_est_drop;
    count_pulse[CNT_PIVOT]      = cnt_floor;
    count_pulse[CNT_CMEM]       = cnt_rdfault;
    count_pulse_extra[CNT_CMEM] = cnt_wrfault;
  end

  // COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count      <= {NCNT * DATA_W{1'b0}};
      count_iter <= {DATA_W{1'b0}};
      count_auto <= {AUTO_CNT * DATA_W{1'b0}};
    end else begin
      count_iter <= count_iter + pulse(cnt_admm_iter);
      if (auto_valid) begin
        count_auto[{auto_bank, auto_admm}*DATA_W+:DATA_W] <=
            count_auto[{auto_bank, auto_admm}*DATA_W+:DATA_W] + ONE;
      end
      for (s = 0; s < PLAIN_CNT; s = s + 1) begin
        count[s*DATA_W+:DATA_W] <= count[s*DATA_W+:DATA_W] + pulse(count_pulse[s]) +
            pulse(count_pulse_extra[s]);
      end
      for (s = 1; s < ABORT_CODES; s = s + 1) begin
        if (ev_valid[SCH_SRC] && (sch_src == EL_JOB) && (sch_code == s[CODE_W-1:0])) begin
          count[(ABORT_BASE+s)*DATA_W+:DATA_W] <= count[(ABORT_BASE+s)*DATA_W+:DATA_W] + ONE;
        end
      end
    end
  end

  function [DATA_W-1:0] pulse;
    input event_bit;
    begin
      pulse = {{(DATA_W - 1) {1'b0}}, event_bit};
    end
  endfunction

endmodule
