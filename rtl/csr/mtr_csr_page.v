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
  localparam GAIN_W = 32;
  localparam [GAIN_W-1:0] GAIN_ONE = 32'h0000_4000;
  localparam IRQ_W = 5;
  localparam [9:0] ANT_WORDS = ANT[9:0];
  localparam ANT_IDX_W = $clog2(ANT);

  // word offsets inside the page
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
  localparam [9:0] W_ZFSIG = 10'h00A;
  localparam [9:0] W_ZFPOW = 10'h00B;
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
  localparam [9:0] W_ITER = 10'h027;
  localparam [9:0] W_ABORT0 = 10'h028;  // CNT_ABORT_s at W_ABORT0 + s
  localparam [9:0] W_IRQST = 10'h030;
  localparam [9:0] W_IRQEN = 10'h031;
  localparam [9:0] W_AUTO0 = 10'h038;  // {MMSE, ADMM} of bank 0, then of bank 1
  localparam [9:0] W_RANK0 = 10'h040;
  localparam [9:0] W_RANK1 = 10'h041;
  localparam [9:0] W_DLREP = 10'h044;
  localparam [9:0] W_GAIN0 = 10'h100;  // DL_GAIN_a at W_GAIN0 + a

  input wire clk;
  input wire rst_n;
  input wire slot_stb;

  // ACCESS, one cycle strobes
  input wire page_wr;
  input wire page_rd;
  input wire [9:0] page_word;
  input wire [31:0] page_wdata;
  output reg [31:0] page_rdata;

  // COMMITTED CONFIGURATION
  output reg [8:0] cfg_nprb;
  output reg [1:0] cfg_bundle;
  output reg [3:0] cfg_kinds;
  output reg [31:0] cfg_rho;
  output reg [31:0] cfg_floor;
  output reg [15:0] cfg_llr_scale;
  output reg [15:0] cfg_ul_deadline;
  output reg [15:0] cfg_dl_lead;
  output reg [7:0] cfg_admm_budget;
  output reg [31:0] cfg_auto_thr;
  output reg [31:0] cfg_zf_sigma2;
  output reg [31:0] cfg_zf_power;
  output reg [ANT*GAIN_W-1:0] cfg_dl_gain;
  output wire [63:0] desc_staged;  // {DESC1, DESC0}

  // SCHEDULER
  output reg cq_pop;
  input wire [31:0] cq_head;
  input wire [4:0] cq_count;
  input wire [31:0] status;

  // EVENTS AND COUNTER PULSES
  input wire [NSRC-1:0] ev_valid;
  input wire [NSRC*31-1:0] ev_entry;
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
  input wire [3:0] dl_report_jid;
  input wire dl_clip;
  output wire irq;

  // SHADOW COPIES
  reg [8:0] sh_nprb;
  reg [1:0] sh_bundle;
  reg [3:0] sh_kinds;
  reg [31:0] sh_rho;
  reg [31:0] sh_floor;
  reg [15:0] sh_llr_scale;
  reg [15:0] sh_ul_deadline;
  reg [15:0] sh_dl_lead;
  reg [7:0] sh_admm_budget;
  reg [31:0] sh_auto_thr;
  reg [31:0] sh_zf_sigma2;
  reg [31:0] sh_zf_power;
  reg [ANT*GAIN_W-1:0] sh_dl_gain;
  reg commit_req;

  reg [31:0] desc0;
  reg [31:0] desc1;
  reg [31:0] desc2;
  reg [IRQ_W-1:0] irq_status;
  reg [IRQ_W-1:0] irq_enable;
  reg [LAY*LAY_IDX_W-1:0] rank_q;
  reg [NCNT*32-1:0] count;
  reg [31:0] count_iter;
  reg [4*32-1:0] count_auto;  // index 2 bank + admm
  reg [3:0] dl_report_jid_q;
  reg [15:0] dl_report_seq;
  reg [4:0] cq_count_q;
  reg cq_pop_q;
  reg log_pop;

  wire [31:0] log_head;
  wire [4:0] log_count;
  wire log_lost;
  wire log_logged;
  wire [3:0] sch_src;
  wire [3:0] sch_code;
  wire gain_word = (page_word >= W_GAIN0) && (page_word < W_GAIN0 + ANT_WORDS);
  wire [ANT_IDX_W-1:0] gain_index = page_word[ANT_IDX_W-1:0];  // W_GAIN0 is aligned to 256 words
  integer s;

  assign desc_staged = {desc1, desc0};
  assign irq = |(irq_status & irq_enable);
  assign sch_code = ev_entry[SCH_SRC*31+:4];
  assign sch_src = ev_entry[SCH_SRC*31+4+:4];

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
    page_rdata = 32'd0;
    case (page_word)
      W_NPRB:    page_rdata[8:0] = sh_nprb;
      W_BUNDLE:  page_rdata[1:0] = sh_bundle;
      W_KINDS:   page_rdata[3:0] = sh_kinds;
      W_RHO:     page_rdata = sh_rho;
      W_FLOOR:   page_rdata = sh_floor;
      W_LLR:     page_rdata[15:0] = sh_llr_scale;
      W_ULDL:    page_rdata[15:0] = sh_ul_deadline;
      W_DLLEAD:  page_rdata[15:0] = sh_dl_lead;
      W_BUDGET:  page_rdata[7:0] = sh_admm_budget;
      W_THR:     page_rdata = sh_auto_thr;
      W_ZFSIG:   page_rdata = sh_zf_sigma2;
      W_ZFPOW:   page_rdata = sh_zf_power;
      W_ITER:    page_rdata = count_iter;
      W_DLREP:   page_rdata = {dl_report_seq, 12'd0, dl_report_jid_q};
      W_COMMIT:  page_rdata[0] = commit_req;
      W_DESC0:   page_rdata = desc0;
      W_DESC1:   page_rdata = desc1;
      W_DESC2:   page_rdata = desc2;
      W_CQHEAD:  page_rdata = cq_head;
      W_CQCOUNT: page_rdata[4:0] = cq_count;
      W_STATUS:  page_rdata = status;
      W_ERRLOG:  page_rdata = log_head;
      W_ERRCNT:  page_rdata = {log_lost, 26'd0, log_count};
      W_IRQST:   page_rdata[IRQ_W-1:0] = irq_status;
      W_IRQEN:   page_rdata[IRQ_W-1:0] = irq_enable;
      W_RANK0:   page_rdata = rank_word(rank_q, 0);
      W_RANK1:   page_rdata = rank_word(rank_q, 8);
      default: begin
        if ((page_word >= W_CNT0) && (page_word < W_CNT0 + 10'd7)) begin
          page_rdata = count[(page_word-W_CNT0)*32+:32];
        end else if ((page_word > W_ABORT0) && (page_word < W_ABORT0 + 10'd8)) begin
          page_rdata = count[(page_word-W_ABORT0+10'd6)*32+:32];
        end else if ((page_word >= W_AUTO0) && (page_word < W_AUTO0 + 10'd4)) begin
          page_rdata = count_auto[(page_word-W_AUTO0)*32+:32];
        end else if (gain_word) begin
          page_rdata = sh_dl_gain[gain_index*GAIN_W+:GAIN_W];
        end
      end
    endcase
  end

  // Ranking fields are four bits wide on the page whatever LAY is.
  function [31:0] rank_word;
    input [LAY*LAY_IDX_W-1:0] ranks;
    input integer first;
    integer r;
    begin
      rank_word = 32'd0;
      for (r = 0; r < 8; r = r + 1) begin
        if (first + r < LAY) begin
          rank_word[r*4+:4] = {{(4 - LAY_IDX_W) {1'b0}}, ranks[(first+r)*LAY_IDX_W+:LAY_IDX_W]};
        end
      end
    end
  endfunction

  // CONFIGURATION, DESCRIPTOR STAGING AND INTERRUPTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_nprb         <= 9'd273;
      sh_bundle       <= BUN_4;
      sh_kinds        <= 4'b0001;
      sh_rho          <= 32'd0;
      sh_floor        <= 32'd0;
      sh_llr_scale    <= 16'h0100;
      sh_ul_deadline  <= 16'd11400;
      sh_dl_lead      <= 16'd0;
      sh_admm_budget  <= 8'd0;
      sh_auto_thr     <= 32'd0;
      sh_zf_sigma2    <= 32'd0;
      sh_zf_power     <= 32'd0;
      sh_dl_gain      <= {ANT{GAIN_ONE}};
      cfg_nprb        <= 9'd273;
      cfg_bundle      <= BUN_4;
      cfg_kinds       <= 4'b0001;
      cfg_rho         <= 32'd0;
      cfg_floor       <= 32'd0;
      cfg_llr_scale   <= 16'h0100;
      cfg_ul_deadline <= 16'd11400;
      cfg_dl_lead     <= 16'd0;
      cfg_admm_budget <= 8'd0;
      cfg_auto_thr    <= 32'd0;
      cfg_zf_sigma2   <= 32'd0;
      cfg_zf_power    <= 32'd0;
      cfg_dl_gain     <= {ANT{GAIN_ONE}};
      commit_req      <= 1'b0;
      desc0           <= 32'd0;
      desc1           <= 32'd0;
      desc2           <= 32'd0;
      irq_status      <= {IRQ_W{1'b0}};
      irq_enable      <= {IRQ_W{1'b0}};
      dl_report_jid_q <= 4'd0;
      dl_report_seq   <= 16'd0;
      rank_q          <= {LAY * LAY_IDX_W{1'b0}};
      cq_count_q      <= 5'd0;
      cq_pop_q        <= 1'b0;
      cq_pop          <= 1'b0;
      log_pop         <= 1'b0;
    end else begin
      cq_count_q <= cq_count;
      cq_pop_q   <= cq_pop;
      cq_pop     <= page_rd && (page_word == W_CQHEAD) && cq_head[CQ_VALID_BIT];
      log_pop    <= page_rd && (page_word == W_ERRLOG);

      // commit at the slot strobe, a write in the same cycle lands in the shadow
      if (slot_stb && commit_req) begin
        cfg_nprb        <= sh_nprb;
        cfg_bundle      <= sh_bundle;
        cfg_kinds       <= sh_kinds;
        cfg_rho         <= sh_rho;
        cfg_floor       <= sh_floor;
        cfg_llr_scale   <= sh_llr_scale;
        cfg_ul_deadline <= sh_ul_deadline;
        cfg_dl_lead     <= sh_dl_lead;
        cfg_admm_budget <= sh_admm_budget;
        cfg_auto_thr    <= sh_auto_thr;
        cfg_zf_sigma2   <= sh_zf_sigma2;
        cfg_zf_power    <= sh_zf_power;
        cfg_dl_gain     <= sh_dl_gain;
        commit_req      <= 1'b0;
      end

      if (rank_valid) begin
        rank_q <= rank;
      end
      if (dl_report) begin
        dl_report_jid_q <= dl_report_jid;
        dl_report_seq   <= dl_report_seq + 16'd1;
      end

      if (page_wr) begin
        case (page_word)
          W_NPRB:   sh_nprb <= page_wdata[8:0];
          W_BUNDLE: sh_bundle <= page_wdata[1:0];
          W_KINDS:  sh_kinds <= page_wdata[3:0];
          W_RHO:    sh_rho <= page_wdata;
          W_FLOOR:  sh_floor <= page_wdata;
          W_LLR:    sh_llr_scale <= page_wdata[15:0];
          W_ULDL:   sh_ul_deadline <= page_wdata[15:0];
          W_DLLEAD: sh_dl_lead <= page_wdata[15:0];
          W_BUDGET: sh_admm_budget <= page_wdata[7:0];
          W_THR:    sh_auto_thr <= page_wdata;
          W_ZFSIG:  sh_zf_sigma2 <= page_wdata;
          W_ZFPOW:  sh_zf_power <= page_wdata;
          W_COMMIT: begin
            if (page_wdata[0]) begin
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
      if (cq_count_q - {4'd0, cq_pop_q} < cq_count) begin
        irq_status[0] <= 1'b1;
      end
      if (log_logged) begin
        irq_status[1] <= 1'b1;
      end
      if (cnt_floor) begin
        irq_status[2] <= 1'b1;
      end
      if (dl_report) begin
        irq_status[3] <= 1'b1;
      end
      if (dl_clip) begin
        irq_status[4] <= 1'b1;
      end
    end
  end

  // COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count      <= {NCNT * 32{1'b0}};
      count_iter <= 32'd0;
      count_auto <= {4 * 32{1'b0}};
    end else begin
      count_iter <= count_iter + {31'd0, cnt_admm_iter};
      if (auto_valid) begin
        count_auto[{auto_bank, auto_admm}*32+:32] <= count_auto[{auto_bank, auto_admm}*32+:32] +
            32'd1;
      end
      count[0*32+:32] <= count[0*32+:32] + {31'd0, cnt_admit};
      count[1*32+:32] <= count[1*32+:32] + {31'd0, cnt_done};
      count[2*32+:32] <= count[2*32+:32] + {31'd0, ev_valid[SCH_SRC] && (sch_src == EL_PUSH)};
      count[3*32+:32] <= count[3*32+:32] + {31'd0, cnt_drop} + {31'd0, cnt_lay_drop};
      count[4*32+:32] <= count[4*32+:32] + {31'd0, cnt_est_drop};
      count[5*32+:32] <= count[5*32+:32] + {31'd0, cnt_floor};
      count[6*32+:32] <= count[6*32+:32] + {31'd0, cnt_rdfault} + {31'd0, cnt_wrfault};
      for (s = 1; s < 8; s = s + 1) begin
        if (ev_valid[SCH_SRC] && (sch_src == EL_JOB) && (sch_code == s[3:0])) begin
          count[(6+s)*32+:32] <= count[(6+s)*32+:32] + 32'd1;
        end
      end
    end
  end

endmodule
