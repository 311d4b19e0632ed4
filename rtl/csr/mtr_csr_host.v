// Host register page: tenant enables, soft resets, partitions, the enable check and the host log.

module mtr_csr_host #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    host_wr,
    host_rd,
    host_check,
    host_word,
    host_wdata,
    host_rdata,
    host_locked,
    host_chk_ok,
    io_csr_host_lockstep,
    irq_host,
    csr_ten_en,
    csr_ten_rst,
    csr_ten_in_rst,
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
    csr_host_sym_cycles,
    csr_host_quantum
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CMB_W = CMEM_AW + 1;
  localparam AIB_W = 12;
  localparam LIB_W = LING_AW + 1;  // written out as 12 in the mtr_csr port list
  localparam EGB_W = 13;
  localparam RST_CYCLES = 5'd16;

  // TURN QUANTUM AND ROUND CONDITION
  localparam TURN_INT = (REC_WORDS + TREC_WORDS + 9 > BATCH_MAX) ? REC_WORDS + TREC_WORDS + 9 : BATCH_MAX;
  localparam ROUND_INT = 48 * 256;  // rate x tenants x TURN served by one batch per turn
  localparam [19:0] ROUND_1 = ROUND_INT[19:0];
  localparam [19:0] ROUND_2 = 2 * ROUND_1;
  localparam [19:0] ROUND_3 = 3 * ROUND_1;
  localparam [7:0] TURN_C = TURN_INT[7:0];
  localparam [9:0] FAST_RATES = 10'd200;  // declared rates the quanta and the round check cover

  localparam [31:0] ID_VALUE = 32'h4D54_5201;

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

  input wire clk;
  input wire rst_n;

  // ACCESS FROM THE APB SEQUENCER
  input wire host_wr;
  input wire host_rd;
  input wire host_check;  // the enable check completes in this cycle
  input wire [9:0] host_word;
  input wire [31:0] host_wdata;
  output reg [31:0] host_rdata;
  output reg host_locked;  // the word is in the host block of an enabled tenant
  output reg host_chk_ok;
  input wire io_csr_host_lockstep;
  output wire irq_host;

  // HOST CONFIGURATION
  output reg [TEN-1:0] csr_ten_en;
  output wire [TEN-1:0] csr_ten_rst;
  output wire [TEN-1:0] csr_ten_in_rst;
  output wire [TEN*16-1:0] csr_host_rsv;
  output wire [TEN*8-1:0] csr_host_fbud;
  output wire [TEN*CMB_W-1:0] csr_host_cmem_base;
  output wire [TEN*CMB_W-1:0] csr_host_cmem_limit;
  output wire [TEN*AIB_W-1:0] csr_host_aing_base;
  output wire [TEN*AIB_W-1:0] csr_host_aing_size;
  output wire [TEN*LIB_W-1:0] csr_host_ling_base;
  output wire [TEN*LIB_W-1:0] csr_host_ling_size;
  output wire [TEN*EGB_W-1:0] csr_host_egr_base;
  output wire [TEN*EGB_W-1:0] csr_host_egr_size;
  output wire [15:0] csr_host_sym_cycles;
  output reg [TEN*QUANTUM_W-1:0] csr_host_quantum;  // batches per round-robin turn

  // HOST REGISTERS
  reg [15:0] host_sym_cycles;
  reg [15:0] host_backlog;
  reg [1:0] host_irq_status;
  reg [1:0] host_irq_enable;
  reg [31:0] host_lockstep;
  reg [TEN*CMB_W-1:0] host_cmem_base;
  reg [TEN*CMB_W-1:0] host_cmem_limit;
  reg [TEN*AIB_W-1:0] host_aing_base;
  reg [TEN*AIB_W-1:0] host_aing_size;
  reg [TEN*LIB_W-1:0] host_ling_base;
  reg [TEN*LIB_W-1:0] host_ling_size;
  reg [TEN*EGB_W-1:0] host_egr_base;
  reg [TEN*EGB_W-1:0] host_egr_size;
  reg [TEN*16-1:0] host_rsv;
  reg [TEN*8-1:0] host_fbud;
  reg [TEN*8-1:0] host_rate;
  reg [TEN*5-1:0] host_rst_timer;
  reg [TEN-1:0] host_rst_pulse;
  reg [TEN*24-1:0] host_need;  // ingress vectors the size check asks for
  reg host_cfg_event;
  reg [7:0] host_cfg_tag;  // tenant of a refused host write, or the refused enable mask

  // HOST LOG
  wire [31:0] host_log_head;
  wire [4:0] host_log_count;
  wire host_log_lost;
  reg host_log_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire host_log_logged;  // host interrupt bits have their own sources
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] host_ev_valid;
  wire [2*31-1:0] host_ev_entry;

  integer t;
  integer u;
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
  assign csr_host_sym_cycles = host_sym_cycles;

  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_rst
      assign csr_ten_in_rst[g] = (host_rst_timer[g*5+:5] != 5'd0);
    end
  endgenerate
  assign irq_host = |(host_irq_status & host_irq_enable);

  // LOCKED HOST BLOCK
  // BACKLOG_CYCLES cannot go below the round window of the enabled tenants while their quanta apply.
  reg backlog_short;
  always @(*) begin
    host_locked = backlog_short && (host_word == H_BACKLOG);
    for (t = 0; t < TEN; t = t + 1) begin
      if ((host_word[9:4] == (H_TBLOCK[9:4] + t[5:0])) && (host_word[3:0] <= 4'hA) &&
          csr_ten_en[t]) begin
        host_locked = 1'b1;
      end
    end
  end

  // HOST LOG
  assign host_ev_valid = {host_cfg_event, io_csr_host_lockstep};
  assign host_ev_entry = {{15'd0, host_cfg_tag, EL_CONFIG, 4'd0}, {15'd0, 8'd0, EL_LOCKSTEP, 4'd0}};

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

  // WRITTEN ENABLE MASK
  reg [2:0] on_count;
  reg [9:0] on_rate;
  reg [5:0] on_quanta;  // batches of one round of the written mask
  wire [TEN*QUANTUM_W-1:0] on_quantum;

  // TURN QUANTA
  // A tenant gets as many batches per turn as a round needs to carry its peak rate, while the
  // declared rates stay within what the block serves. Otherwise every quantum is one.

  reg [2:0] live_count;
  reg [9:0] live_rate;
  always @(*) begin
    live_count = 3'd0;
    live_rate  = 10'd0;
    for (t = 0; t < TEN; t = t + 1) begin
      if (csr_ten_en[t]) begin
        live_count = live_count + 3'd1;
        live_rate  = live_rate + {2'b00, host_rate[t*8+:8]};
      end
    end
  end

  // Quanta of the enabled tenants and of the written enable mask.
  wire [TEN*QUANTUM_W-1:0] live_quantum;
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_quantum
      wire [19:0] live_round = {12'd0, host_rate[g*8+:8]} * {17'd0, live_count} * {12'd0, TURN_C};
      wire [19:0] on_round = {12'd0, host_rate[g*8+:8]} * {17'd0, on_count} * {12'd0, TURN_C};
      assign live_quantum[g*QUANTUM_W+:QUANTUM_W] = 3'd1 + {2'd0, live_round > ROUND_1} +
          {2'd0, live_round > ROUND_2} + {2'd0, live_round > ROUND_3};
      assign on_quantum[g*QUANTUM_W+:QUANTUM_W] = 3'd1 + {2'd0, on_round > ROUND_1} +
          {2'd0, on_round > ROUND_2} + {2'd0, on_round > ROUND_3};
    end
  endgenerate

  reg [5:0] live_quanta;
  always @(*) begin
    live_quanta = 6'd0;
    for (t = 0; t < TEN; t = t + 1) begin
      if (csr_ten_en[t]) begin
        live_quanta = live_quanta + {3'd0, csr_host_quantum[t*QUANTUM_W+:QUANTUM_W]};
      end
    end
  end

  always @(*) begin
    backlog_short = (csr_ten_en != {TEN{1'b0}}) && (live_rate <= FAST_RATES) &&
        ({4'd0, host_wdata[15:0]} < ({14'd0, live_quanta} + 20'd2) * {12'd0, TURN_C});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_host_quantum <= {TEN{3'd1}};
    end else begin
      csr_host_quantum <= (live_rate <= FAST_RATES) ? live_quantum : {TEN{3'd1}};
    end
  end

  // ROUND CHECK OF THE WRITTEN ENABLE MASK
  // The quanta of the written mask are registered in the cycle after the write is latched, so the
  // check cycle compares only products of registers.
  always @(*) begin
    on_count = 3'd0;
    on_rate  = 10'd0;
    for (t = 0; t < TEN; t = t + 1) begin
      if (host_wdata[t]) begin
        on_count = on_count + 3'd1;
        on_rate  = on_rate + {2'b00, host_rate[t*8+:8]};
      end
    end
  end

  // The quanta depend on the count above, so their sum sits in a block of its own.
  always @(*) begin
    on_quanta = 6'd0;
    for (t = 0; t < TEN; t = t + 1) begin
      if (host_wdata[t]) begin
        on_quanta = on_quanta + {3'd0, on_quantum[t*QUANTUM_W+:QUANTUM_W]};
      end
    end
  end

  reg [TEN*QUANTUM_W-1:0] sum_quantum;
  reg [5:0] sum_quanta;
  reg rates_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_quantum <= {TEN{3'd1}};
      sum_quanta  <= 6'd0;
      rates_ok    <= 1'b0;
    end else begin
      sum_quantum <= on_quantum;
      sum_quanta  <= on_quanta;
      rates_ok    <= (on_rate <= FAST_RATES);
    end
  end

  wire [19:0] round_cycles = {14'd0, sum_quanta} * {12'd0, TURN_C};
  wire [19:0] backlog_need = round_cycles + {11'd0, TURN_C, 1'b0};
  wire backlog_ok = ({4'd0, host_backlog} >= backlog_need);
  wire [TEN-1:0] round_ok;
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_round
      assign round_ok[g] = ({20'd0, host_rate[g*8+:8]} * {8'd0, round_cycles}) <=
          ({25'd0, sum_quantum[g*QUANTUM_W+:QUANTUM_W]} * {8'd0, ROUND_1});
    end
  endgenerate

  // ENABLE CHECK
  reg [17:0] chk_rsv_sum;
  reg [TEN-1:0] chk_new;
  reg [TEN-1:0] chk_on;

  always @(*) begin
    chk_on      = host_wdata[TEN-1:0];
    chk_new     = host_wdata[TEN-1:0] & ~csr_ten_en;
    host_chk_ok = 1'b1;
    chk_rsv_sum = 18'd0;
    for (t = 0; t < TEN; t = t + 1) begin
      if (chk_on[t]) begin
        chk_rsv_sum = chk_rsv_sum + {2'b00, host_rsv[t*16+:16]};
      end
      if (chk_new[t]) begin
        if (!(host_cmem_base[t*CMB_W+:CMB_W] < host_cmem_limit[t*CMB_W+:CMB_W]) ||
            (host_cmem_limit[t*CMB_W+:CMB_W] > CMEM_DEPTH[CMB_W-1:0])) begin
          host_chk_ok = 1'b0;
        end
        if (({1'b0, host_aing_base[t*AIB_W+:AIB_W]} + {1'b0, host_aing_size[t*AIB_W+:AIB_W]}) >
            AING_DEPTH[AIB_W:0]) begin
          host_chk_ok = 1'b0;
        end
        if (({1'b0, host_ling_base[t*LIB_W+:LIB_W]} + {1'b0, host_ling_size[t*LIB_W+:LIB_W]}) >
            LING_DEPTH[LIB_W:0]) begin
          host_chk_ok = 1'b0;
        end
        if (({1'b0, host_egr_base[t*EGB_W+:EGB_W]} + {1'b0, host_egr_size[t*EGB_W+:EGB_W]}) >
            EGR_DEPTH[EGB_W:0]) begin
          host_chk_ok = 1'b0;
        end
        if ({12'd0, host_aing_size[t*AIB_W+:AIB_W]} < host_need[t*24+:24]) begin
          host_chk_ok = 1'b0;
        end
        if ({{(24 - LIB_W) {1'b0}}, host_ling_size[t*LIB_W+:LIB_W]} < host_need[t*24+:24]) begin
          host_chk_ok = 1'b0;
        end
        if (host_egr_size[t*EGB_W+:EGB_W] < 13'd2) begin
          host_chk_ok = 1'b0;
        end
        for (u = 0; u < TEN; u = u + 1) begin
          if ((u != t) && chk_on[u]) begin
            if ((host_cmem_base[t*CMB_W+:CMB_W] < host_cmem_limit[u*CMB_W+:CMB_W]) &&
                (host_cmem_base[u*CMB_W+:CMB_W] < host_cmem_limit[t*CMB_W+:CMB_W])) begin
              host_chk_ok = 1'b0;
            end
            if ((host_aing_size[t*AIB_W+:AIB_W] != 0) && (host_aing_size[u*AIB_W+:AIB_W] != 0) &&
                ({1'b0, host_aing_base[t*AIB_W+:AIB_W]} <
                 {1'b0, host_aing_base[u*AIB_W+:AIB_W]} + {1'b0, host_aing_size[u*AIB_W+:AIB_W]}) &&
                ({1'b0, host_aing_base[u*AIB_W+:AIB_W]} <
                 {1'b0, host_aing_base[t*AIB_W+:AIB_W]} + {1'b0, host_aing_size[t*AIB_W+:AIB_W]})) begin
              host_chk_ok = 1'b0;
            end
            if ((host_ling_size[t*LIB_W+:LIB_W] != 0) && (host_ling_size[u*LIB_W+:LIB_W] != 0) &&
                ({1'b0, host_ling_base[t*LIB_W+:LIB_W]} <
                 {1'b0, host_ling_base[u*LIB_W+:LIB_W]} + {1'b0, host_ling_size[u*LIB_W+:LIB_W]}) &&
                ({1'b0, host_ling_base[u*LIB_W+:LIB_W]} <
                 {1'b0, host_ling_base[t*LIB_W+:LIB_W]} + {1'b0, host_ling_size[t*LIB_W+:LIB_W]})) begin
              host_chk_ok = 1'b0;
            end
            if ((host_egr_size[t*EGB_W+:EGB_W] != 0) && (host_egr_size[u*EGB_W+:EGB_W] != 0) &&
                ({1'b0, host_egr_base[t*EGB_W+:EGB_W]} <
                 {1'b0, host_egr_base[u*EGB_W+:EGB_W]} + {1'b0, host_egr_size[u*EGB_W+:EGB_W]}) &&
                ({1'b0, host_egr_base[u*EGB_W+:EGB_W]} <
                 {1'b0, host_egr_base[t*EGB_W+:EGB_W]} + {1'b0, host_egr_size[t*EGB_W+:EGB_W]})) begin
              host_chk_ok = 1'b0;
            end
          end
        end
      end
    end
    if (chk_rsv_sum > {2'b00, host_sym_cycles}) begin
      host_chk_ok = 1'b0;
    end
    if (rates_ok && (!backlog_ok || ((round_ok | ~chk_on) != {TEN{1'b1}}))) begin
      host_chk_ok = 1'b0;
    end
  end

  // READ MUX
  always @(*) begin
    host_rdata = 32'd0;
    case (host_word)
      H_ID:      host_rdata = ID_VALUE;
      H_PARAMS:  host_rdata = {8'd0, TEN[7:0], LAY[7:0], ANT[7:0]};
      H_TEN_EN:  host_rdata[TEN-1:0] = csr_ten_en;
      H_TEN_RST: host_rdata[TEN-1:0] = csr_ten_in_rst;
      H_SYM:     host_rdata[15:0] = host_sym_cycles;
      H_IRQST:   host_rdata[1:0] = host_irq_status;
      H_IRQEN:   host_rdata[1:0] = host_irq_enable;
      H_LOCK:    host_rdata = host_lockstep;
      H_ERRLOG:  host_rdata = host_log_head;
      H_ERRCNT:  host_rdata = {host_log_lost, 26'd0, host_log_count};
      H_BACKLOG: host_rdata[15:0] = host_backlog;
      default: begin
        for (t = 0; t < TEN; t = t + 1) begin
          if (host_word[9:4] == (H_TBLOCK[9:4] + t[5:0])) begin
            case (host_word[3:0])
              4'h0: host_rdata[CMB_W-1:0] = host_cmem_base[t*CMB_W+:CMB_W];
              4'h1: host_rdata[CMB_W-1:0] = host_cmem_limit[t*CMB_W+:CMB_W];
              4'h2: host_rdata[AIB_W-1:0] = host_aing_base[t*AIB_W+:AIB_W];
              4'h3: host_rdata[AIB_W-1:0] = host_aing_size[t*AIB_W+:AIB_W];
              4'h4: host_rdata[LIB_W-1:0] = host_ling_base[t*LIB_W+:LIB_W];
              4'h5: host_rdata[LIB_W-1:0] = host_ling_size[t*LIB_W+:LIB_W];
              4'h6: host_rdata[EGB_W-1:0] = host_egr_base[t*EGB_W+:EGB_W];
              4'h7: host_rdata[EGB_W-1:0] = host_egr_size[t*EGB_W+:EGB_W];
              4'h8: host_rdata[15:0] = host_rsv[t*16+:16];
              4'h9: host_rdata[7:0] = host_fbud[t*8+:8];
              4'hA: host_rdata[7:0] = host_rate[t*8+:8];
              default: host_rdata = 32'd0;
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
      if (host_check) begin
        if (host_chk_ok) begin
          csr_ten_en <= host_wdata[TEN-1:0];
        end else begin
          host_irq_status[1] <= 1'b1;
          host_cfg_event     <= 1'b1;
          host_cfg_tag       <= {{(8 - TEN) {1'b0}}, host_wdata[TEN-1:0]};
        end
      end

      if (host_rd && (host_word == H_ERRLOG)) begin
        host_log_pop <= 1'b1;
      end

      if (host_wr) begin
        case (host_word)
          H_TEN_EN: begin
            // clearing bits only; setting goes through the check
            if ((host_wdata[TEN-1:0] & ~csr_ten_en) == {TEN{1'b0}}) begin
              csr_ten_en <= host_wdata[TEN-1:0];
            end
          end
          H_TEN_RST: begin
            for (t = 0; t < TEN; t = t + 1) begin
              if (host_wdata[t] && (host_rst_timer[t*5+:5] == 5'd0)) begin
                host_rst_timer[t*5+:5] <= RST_CYCLES;
                host_rst_pulse[t]      <= 1'b1;
              end
            end
          end
          H_SYM:     host_sym_cycles <= host_wdata[15:0];
          H_IRQST:   host_irq_status <= host_irq_status & ~host_wdata[1:0];
          H_IRQEN:   host_irq_enable <= host_wdata[1:0];
          H_BACKLOG: begin
            if (host_locked) begin
              host_irq_status[1] <= 1'b1;
              host_cfg_event     <= 1'b1;
              host_cfg_tag       <= 8'hFF;
            end else begin
              host_backlog <= host_wdata[15:0];
            end
          end
          default: begin
            if (host_locked) begin
              host_irq_status[1] <= 1'b1;
              host_cfg_event     <= 1'b1;
              host_cfg_tag       <= {2'b00, host_word[9:4] - H_TBLOCK[9:4]};
            end else begin
              for (t = 0; t < TEN; t = t + 1) begin
                if (host_word[9:4] == (H_TBLOCK[9:4] + t[5:0])) begin
                  case (host_word[3:0])
                    4'h0: host_cmem_base[t*CMB_W+:CMB_W] <= host_wdata[CMB_W-1:0];
                    4'h1: host_cmem_limit[t*CMB_W+:CMB_W] <= host_wdata[CMB_W-1:0];
                    4'h2: host_aing_base[t*AIB_W+:AIB_W] <= host_wdata[AIB_W-1:0];
                    4'h3: host_aing_size[t*AIB_W+:AIB_W] <= host_wdata[AIB_W-1:0];
                    4'h4: host_ling_base[t*LIB_W+:LIB_W] <= host_wdata[LIB_W-1:0];
                    4'h5: host_ling_size[t*LIB_W+:LIB_W] <= host_wdata[LIB_W-1:0];
                    4'h6: host_egr_base[t*EGB_W+:EGB_W] <= host_wdata[EGB_W-1:0];
                    4'h7: host_egr_size[t*EGB_W+:EGB_W] <= host_wdata[EGB_W-1:0];
                    4'h8: host_rsv[t*16+:16] <= host_wdata[15:0];
                    4'h9: host_fbud[t*8+:8] <= host_wdata[7:0];
                    4'hA: host_rate[t*8+:8] <= host_wdata[7:0];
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
