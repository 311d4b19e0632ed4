// Bound assertions of the APB slave, the descriptor push handshake and the host page rules.

module mtr_csr_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic csr_sch_push_valid,
    input logic sch_csr_push_done,
    input logic [1:0] csr_state,
    input logic csr_wr_q,
    input logic [3:0] csr_page_q,
    input logic [9:0] csr_word_q,
    input logic [31:0] csr_wdata_q,
    input logic csr_dlo_rd_valid,
    input logic [TEN-1:0] sch_csr_live,
    input logic [TEN-1:0] io_csr_egr_busy,
    input logic [TEN-1:0] host_counted,
    input logic host_locked,
    input logic [31:0] prdata,
    input logic [TEN-1:0] csr_ten_en,
    input logic [TEN-1:0] csr_ten_rst,
    input logic [TEN-1:0] csr_ten_in_rst,
    input logic [TEN-1:0] csr_ten_rst_next,
    input logic [TEN-1:0] csr_ten_in_rst_next,
    input logic [15:0] csr_host_sym_cycles,
    input logic [TEN*16-1:0] csr_host_rsv,
    input logic [TEN*8-1:0] csr_host_fbud,
    input logic [TEN*8-1:0] host_rate,
    input logic [TEN*($clog2(8*ANT*LAY)+1)-1:0] csr_host_cmem_base,
    input logic [TEN*($clog2(8*ANT*LAY)+1)-1:0] csr_host_cmem_limit,
    input logic [TEN*12-1:0] csr_host_aing_base,
    input logic [TEN*12-1:0] csr_host_aing_size,
    input logic [TEN*12-1:0] csr_host_ling_base,
    input logic [TEN*12-1:0] csr_host_ling_size,
    input logic [TEN*13-1:0] csr_host_egr_base,
    input logic [TEN*13-1:0] csr_host_egr_size
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] ST_PUSH = 2'd1;
  localparam logic [1:0] ST_FINISH = 2'd3;
  localparam int CMB_W = $clog2(8 * ANT * LAY) + 1;
  localparam logic [9:0] H_TEN_EN = 10'h002;
  localparam logic [9:0] H_SYM = 10'h004;
  localparam logic [9:0] H_STATUS = 10'h00B;
  localparam logic [9:0] H_BLOCK0 = 10'h010;  // first word of tenant 0's host block
  localparam logic [3:0] T_EGR_BASE = 4'h6;
  localparam logic [3:0] T_EGR_SIZE = 4'h7;
  localparam logic [3:0] T_LAST = 4'hA;  // RATE, the last word of a host block

  // APB RESPONSE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // SOFT RESET A CYCLE AHEAD
  a_rst_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> csr_ten_rst == $past(
      csr_ten_rst_next
  ));

  a_in_rst_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> csr_ten_in_rst == $past(
      csr_ten_in_rst_next
  ));

  // PUSH HANDSHAKE
  a_push_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sch_push_valid |=> !csr_sch_push_valid);

  a_push_waits :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sch_push_valid |=> (csr_state == ST_PUSH));

  a_done_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) sch_csr_push_done |-> (csr_state == ST_PUSH));

  // DL COUNTER READS, in the first access cycle
  a_dl_read_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dlo_rd_valid |-> psel && penable && (csr_state == ST_FINISH));

  // Two address ranges of the given first entries and sizes share an entry.
  function automatic bit shared(input int first_a, input int size_a, input int first_b,
                                input int size_b);
    int low;
    int high;
    low  = (first_a > first_b) ? first_a : first_b;
    high = (first_a + size_a < first_b + size_b) ? first_a + size_a : first_b + size_b;
    return low < high;
  endfunction

  // HOST PAGE RULES
  // Integer form of the checks: partitions, EGR_SIZE, the RSV sum, the turn share and the ring
  // window, over the tenants enabled by en and counted by en | live. A tenant whose egress is busy
  // enters the egress overlap alone.
  function automatic bit host_rules(input logic [TEN-1:0] en, input int sym,
                                    input logic [TEN-1:0] live, input logic [TEN-1:0] busy);
    int n;
    int sq;
    int rsv_sum;
    int q[TEN];
    int rate;
    int window;
    logic [TEN-1:0] counted;
    bit ok;
    counted = en | live;
    n = 0;
    sq = 0;
    rsv_sum = 0;
    for (int t = 0; t < TEN; t++) begin
      q[t] = int'(csr_host_rsv[t*16+:16]) >> QSHIFT;
      if (q[t] < 1) q[t] = 1;
      if (counted[t]) begin
        n++;
        sq += q[t];
        rsv_sum += int'(csr_host_rsv[t*16+:16]);
      end
    end
    ok = (rsv_sum <= sym);
    for (int t = 0; t < TEN; t++) begin
      if (en[t]) begin
        if (!(int'(csr_host_cmem_base[t*CMB_W+:CMB_W]) < int'(csr_host_cmem_limit[t*CMB_W+:CMB_W]) &&
              int'(csr_host_cmem_limit[t*CMB_W+:CMB_W]) <= CMEM_DEPTH))
          ok = 0;
        if (int'(csr_host_aing_base[t*12+:12]) + int'(csr_host_aing_size[t*12+:12]) > AING_DEPTH)
          ok = 0;
        if (int'(csr_host_ling_base[t*12+:12]) + int'(csr_host_ling_size[t*12+:12]) > LING_DEPTH)
          ok = 0;
        if (int'(csr_host_egr_base[t*13+:13]) + int'(csr_host_egr_size[t*13+:13]) > EGR_DEPTH)
          ok = 0;
        if (int'(csr_host_egr_size[t*13+:13]) < 2) ok = 0;
        for (int u = 0; u < TEN; u++) begin
          if (u != t && counted[u]) begin
            if (shared(
                    int'(csr_host_cmem_base[t*CMB_W+:CMB_W]),
                    int'(csr_host_cmem_limit[t*CMB_W+:CMB_W]) - int'(csr_host_cmem_base[t*CMB_W+:CMB_W]),
                    int'(csr_host_cmem_base[u*CMB_W+:CMB_W]),
                    int'(csr_host_cmem_limit[u*CMB_W+:CMB_W]) - int'(csr_host_cmem_base[u*CMB_W+:CMB_W])
                ))
              ok = 0;
            if (shared(
                    int'(csr_host_aing_base[t*12+:12]),
                    int'(csr_host_aing_size[t*12+:12]),
                    int'(csr_host_aing_base[u*12+:12]),
                    int'(csr_host_aing_size[u*12+:12])
                ))
              ok = 0;
            if (shared(
                    int'(csr_host_ling_base[t*12+:12]),
                    int'(csr_host_ling_size[t*12+:12]),
                    int'(csr_host_ling_base[u*12+:12]),
                    int'(csr_host_ling_size[u*12+:12])
                ))
              ok = 0;
          end
          if (u != t && (counted[u] || busy[u])) begin
            if (shared(
                    int'(csr_host_egr_base[t*13+:13]),
                    int'(csr_host_egr_size[t*13+:13]),
                    int'(csr_host_egr_base[u*13+:13]),
                    int'(csr_host_egr_size[u*13+:13])
                ))
              ok = 0;
          end
        end
        rate = int'(host_rate[t*8+:8]);
        if (rate * sq * ((2 * q[t] < BATCH_HOLD) ? 2 : 1) > 256 * q[t]) ok = 0;
        window = RING_HOLD + 2 * (n - 1) * TILE_MAX + 2 * (sq - q[t]) + (n - 1) * (COST_MAX - 1);
        if (256 * (int'(csr_host_aing_size[t*12+:12]) - RING_FIX) < rate * window) ok = 0;
        if (256 * (int'(csr_host_ling_size[t*12+:12]) - RING_FIX) < rate * window) ok = 0;
      end
    end
    return ok;
  endfunction

  // COUNTED TENANTS
  // The host page takes the egress state through a register, so the checker uses the busy bits
  // of the cycle before.
  logic [  TEN-1:0] busy_seen;
  logic [  TEN-1:0] counted_now;
  logic [2*TEN-1:0] status_now;  // {busy, counted} as TEN_STATUS loads them
  logic [2*TEN-1:0] status_held;
  assign counted_now = csr_ten_en | sch_csr_live;
  assign status_now  = {busy_seen, counted_now};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_seen   <= '0;
      status_held <= '0;
    end else begin
      busy_seen   <= io_csr_egr_busy;
      status_held <= status_now;
    end
  end

  a_counted_set :
  assert property (@(posedge clk) disable iff (!rst_n) host_counted == counted_now);

  // Host writes that wait for the checks, decided in the first access cycle.
  logic chk_start;
  logic [TEN-1:0] chk_en;
  int chk_sym;
  assign chk_start = (csr_state == ST_FINISH) && csr_wr_q && (csr_page_q == 4'd0) &&
      ((csr_word_q == H_SYM) || ((csr_word_q == H_TEN_EN) && ((csr_wdata_q[TEN-1:0] & ~csr_ten_en) != '0)));
  assign chk_en = (csr_word_q == H_SYM) ? csr_ten_en : csr_wdata_q[TEN-1:0];
  assign chk_sym = (csr_word_q == H_SYM) ? int'(csr_wdata_q[15:0]) : int'(csr_host_sym_cycles);

  // Configuration in force, for the refusal and the standing rule.
  localparam int CONFIG_W = TEN * (1 + 16 + 8 + 8 + 2 * CMB_W + 4 * 12 + 2 * 13) + 16;
  logic [CONFIG_W-1:0] config_now;
  assign config_now = {
    csr_ten_en,
    csr_host_sym_cycles,
    csr_host_rsv,
    csr_host_fbud,
    host_rate,
    csr_host_cmem_base,
    csr_host_cmem_limit,
    csr_host_aing_base,
    csr_host_aing_size,
    csr_host_ling_base,
    csr_host_ling_size,
    csr_host_egr_base,
    csr_host_egr_size
  };

  logic chk_pending;
  logic chk_expect;
  logic chk_is_sym;
  logic [TEN-1:0] chk_en_q;
  logic [15:0] chk_sym_q;
  logic [CONFIG_W-1:0] config_before;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pending   <= 1'b0;
      chk_expect    <= 1'b0;
      chk_is_sym    <= 1'b0;
      chk_en_q      <= '0;
      chk_sym_q     <= '0;
      config_before <= '0;
    end else begin
      if (csr_state == ST_FINISH) begin
        config_before <= config_now;
      end
      if (chk_start && !chk_pending) begin
        chk_pending <= 1'b1;
        chk_expect  <= host_rules(chk_en, chk_sym, sch_csr_live, busy_seen);
        chk_is_sym  <= (csr_word_q == H_SYM);
        chk_en_q    <= chk_en;
        chk_sym_q   <= 16'(chk_sym);
      end
      if (pready) begin
        chk_pending <= 1'b0;
      end
    end
  end

  // A checked write is refused exactly when a rule fails for the written value, with sch_csr_live
  // as it stood in the first access cycle and the egress busy bits of the cycle before.
  a_check_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) (pready && chk_pending) |-> (pslverr == !chk_expect));

  a_check_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pready && chk_pending && !pslverr) |-> (chk_is_sym ? (csr_host_sym_cycles == chk_sym_q) : (csr_ten_en == chk_en_q)));

  // A refused write changes no register of the host page or the tenant enables.
  a_refused_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) (pready && pslverr) |-> (config_now == config_before));

  // The configuration in force always meets the rules, because a counted tenant's registers are
  // locked, a tenant leaves the counted set only after its jobs have ended, and a busy tenant's
  // egress partition stays locked until it is empty.
  a_rules_hold :
  assert property (@(posedge clk) disable iff (!rst_n) host_rules(
      csr_ten_en, int'(csr_host_sym_cycles), sch_csr_live, busy_seen
  ));

  // HOST BLOCK LOCK
  // Every host block word of a counted tenant is locked. EGR_BASE, EGR_SIZE and RATE of a tenant
  // whose egress is busy are locked as well, whatever its enable and live bits, and no other word
  // is locked.
  logic block_write;
  logic block_egress;
  logic [TEN_W-1:0] block_tenant;
  logic block_held;
  assign block_write = (csr_state == ST_FINISH) && csr_wr_q && (csr_page_q == 4'd0) &&
      (csr_word_q >= H_BLOCK0) && (csr_word_q < H_BLOCK0 + 10'(16 * TEN)) &&
      (csr_word_q[3:0] <= T_LAST);
  assign block_egress = (csr_word_q[3:0] == T_EGR_BASE) || (csr_word_q[3:0] == T_EGR_SIZE) ||
      (csr_word_q[3:0] == T_LAST);
  assign block_tenant = TEN_W'((csr_word_q - H_BLOCK0) >> 4);
  assign block_held = counted_now[block_tenant] || (busy_seen[block_tenant] && block_egress);

  a_counted_locks :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_write && counted_now[block_tenant] |-> host_locked ##1 (pready && pslverr));

  a_busy_locks :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_write && busy_seen[block_tenant] && block_egress |-> host_locked ##1 (pready && pslverr));

  a_lock_only_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_write && !block_held |-> !host_locked ##1 (pready && !pslverr));

  // TEN_STATUS
  // A read returns the counted and busy bits of its setup cycle.
  logic status_read;
  assign status_read = (csr_state == ST_FINISH) && !csr_wr_q && (csr_page_q == 4'd0) &&
      (csr_word_q == H_STATUS);

  logic [31:0] status_word;
  assign status_word = 32'(status_held[TEN-1:0]) | (32'(status_held[2*TEN-1:TEN]) << 8);

  a_status_read :
  assert property (@(posedge clk) disable iff (!rst_n) status_read |=> (prdata == $past(
      status_word
  )));

endmodule

bind mtr_csr mtr_csr_chk #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_csr_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pready             (pready),
    .pslverr            (pslverr),
    .csr_sch_push_valid (csr_sch_push_valid),
    .sch_csr_push_done  (sch_csr_push_done),
    .csr_state          (csr_state),
    .csr_wr_q           (csr_wr_q),
    .csr_page_q         (csr_page_q),
    .csr_word_q         (csr_word_q),
    .csr_wdata_q        (csr_wdata_q),
    .csr_dlo_rd_valid   (csr_dlo_rd_valid),
    .sch_csr_live       (sch_csr_live),
    .io_csr_egr_busy    (io_csr_egr_busy),
    .host_counted       (u_host.host_counted),
    .host_locked        (host_locked),
    .prdata             (prdata),
    .csr_ten_en         (csr_ten_en),
    .csr_ten_rst        (csr_ten_rst),
    .csr_ten_in_rst     (csr_ten_in_rst),
    .csr_ten_rst_next   (csr_ten_rst_next),
    .csr_ten_in_rst_next(csr_ten_in_rst_next),
    .csr_host_sym_cycles(csr_host_sym_cycles),
    .csr_host_rsv       (csr_host_rsv),
    .csr_host_fbud      (csr_host_fbud),
    .host_rate          (u_host.host_rate),
    .csr_host_cmem_base (csr_host_cmem_base),
    .csr_host_cmem_limit(csr_host_cmem_limit),
    .csr_host_aing_base (csr_host_aing_base),
    .csr_host_aing_size (csr_host_aing_size),
    .csr_host_ling_base (csr_host_ling_base),
    .csr_host_ling_size (csr_host_ling_size),
    .csr_host_egr_base  (csr_host_egr_base),
    .csr_host_egr_size  (csr_host_egr_size)
);
