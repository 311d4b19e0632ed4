// Host page check of partitions, reservations, turn shares and ring sizes, in six stages.

module mtr_csr_check #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    check_start,
    check_en,
    check_sym,
    check_live,
    check_busy,
    host_rsv,
    host_rate,
    host_cmem_base,
    host_cmem_limit,
    host_aing_base,
    host_aing_size,
    host_ling_base,
    host_ling_size,
    host_egr_base,
    host_egr_size,
    check_done,
    check_ok
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIELD WIDTHS
  localparam CMB_W = CMEM_AW + 1;
  localparam AIB_W = AING_AW + 1;
  localparam LIB_W = LING_AW + 1;
  localparam EGB_W = EGR_AW + 1;
  localparam RSV_W = CYC_W;
  localparam SYM_CYC_W = CYC_W;
  localparam RATE_W = 8;  // 1/256 vectors per cycle
  localparam COUNT_W = $clog2(TEN + 1);  // counted tenants
  localparam SUM_GROW = (TEN > 1) ? $clog2(TEN) : 1;
  localparam RSV_SUM_W = RSV_W + SUM_GROW;
  localparam QSUM_W = TURN_Q_W + SUM_GROW;  // SQ
  localparam SHARE_W = RATE_W + QSUM_W;  // RATE x SQ and 256 x Q
  localparam PAIRS = (TEN + 1) / 2;

  // RING WINDOW
  // Cycles per counted tenant besides T: the tile terms of two ADMM batches and one batch of debt.
  localparam STEP_INT = 2 * TILE_MAX + COST_MAX - 1;
  localparam NEED_MAX = RING_HOLD + (TEN - 1) * STEP_INT + 2 * (TEN - 1) * ((1 << TURN_Q_W) - 1);
  localparam NEED_W = $clog2(NEED_MAX + 1);  // window in array cycles
  localparam STEPS_W = NEED_W;
  localparam SIZE_W = (AIB_W > LIB_W) ? AIB_W : LIB_W;
  localparam RING_W = RATE_W + ((NEED_W > SIZE_W) ? NEED_W : SIZE_W);  // vectors x 256
  localparam [STEPS_W-1:0] STEP = STEP_INT[STEPS_W-1:0];
  localparam [NEED_W-1:0] HOLD = RING_HOLD[NEED_W-1:0];
  localparam [SIZE_W:0] FIX = RING_FIX[SIZE_W:0];
  localparam [EGB_W-1:0] EGR_SIZE_MIN = 2;
  localparam [TURN_Q_W-1:0] SHORT_Q = SHORT_QUANTUM[TURN_Q_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire check_start;  // the written values are in place
  input wire [TEN-1:0] check_en;  // enable mask after the write
  input wire [SYM_CYC_W-1:0] check_sym;  // SYM_CYCLES after the write
  input wire [TEN-1:0] check_live;
  input wire [TEN-1:0] check_busy;  // egress not yet empty, in the egress overlap only

  input wire [TEN*RSV_W-1:0] host_rsv;
  input wire [TEN*RATE_W-1:0] host_rate;
  input wire [TEN*CMB_W-1:0] host_cmem_base;
  input wire [TEN*CMB_W-1:0] host_cmem_limit;
  input wire [TEN*AIB_W-1:0] host_aing_base;
  input wire [TEN*AIB_W-1:0] host_aing_size;
  input wire [TEN*LIB_W-1:0] host_ling_base;
  input wire [TEN*LIB_W-1:0] host_ling_size;
  input wire [TEN*EGB_W-1:0] host_egr_base;
  input wire [TEN*EGB_W-1:0] host_egr_size;

  output wire check_done;
  output wire check_ok;

  integer t;
  integer u;
  genvar g;
  genvar h;

  // STAGE 1: COUNTED TENANTS, QUANTA, PARTITION ENDS
  wire [TEN-1:0] counted = check_en | check_live;
  reg [COUNT_W-1:0] count;
  always @(*) begin
    count = {COUNT_W{1'b0}};
    for (t = 0; t < TEN; t = t + 1) begin
      count = count + {{(COUNT_W - 1) {1'b0}}, counted[t]};
    end
  end

  reg valid_s1;
  reg [TEN-1:0] en_s1;
  reg [TEN-1:0] counted_s1;
  reg [TEN-1:0] egr_held_s1;  // counted or egress busy
  reg [SYM_CYC_W-1:0] sym_s1;
  reg [COUNT_W-1:0] count_s1;
  reg [TEN*TURN_Q_W-1:0] quantum_s1;  // zero for a tenant not counted
  reg [TEN*RSV_W-1:0] rsv_s1;  // zero for a tenant not counted
  reg [TEN*(AIB_W+1)-1:0] aing_end_s1;
  reg [TEN*(LIB_W+1)-1:0] ling_end_s1;
  reg [TEN*(EGB_W+1)-1:0] egr_end_s1;
  reg [TEN-1:0] bounds_ok_s1;  // CMEM order and limit, EGR_SIZE
  reg [TEN-1:0] aing_short_s1;
  reg [TEN-1:0] ling_short_s1;
  reg [TEN*SIZE_W-1:0] aing_excess_s1;  // SIZE - RING_FIX
  reg [TEN*SIZE_W-1:0] ling_excess_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1       <= 1'b0;
      en_s1          <= {TEN{1'b0}};
      counted_s1     <= {TEN{1'b0}};
      egr_held_s1    <= {TEN{1'b0}};
      sym_s1         <= {SYM_CYC_W{1'b0}};
      count_s1       <= {COUNT_W{1'b0}};
      quantum_s1     <= {TEN * TURN_Q_W{1'b0}};
      rsv_s1         <= {TEN * RSV_W{1'b0}};
      aing_end_s1    <= {TEN * (AIB_W + 1) {1'b0}};
      ling_end_s1    <= {TEN * (LIB_W + 1) {1'b0}};
      egr_end_s1     <= {TEN * (EGB_W + 1) {1'b0}};
      bounds_ok_s1   <= {TEN{1'b0}};
      aing_short_s1  <= {TEN{1'b0}};
      ling_short_s1  <= {TEN{1'b0}};
      aing_excess_s1 <= {TEN * SIZE_W{1'b0}};
      ling_excess_s1 <= {TEN * SIZE_W{1'b0}};
    end else begin
      valid_s1    <= check_start;
      en_s1       <= check_en;
      counted_s1  <= counted;
      egr_held_s1 <= counted | check_busy;
      sym_s1      <= check_sym;
      count_s1    <= count;
      for (t = 0; t < TEN; t = t + 1) begin
        quantum_s1[t*TURN_Q_W+:TURN_Q_W] <= counted[t] ?
            (host_rsv[t*RSV_W+QSHIFT+:TURN_Q_W] |
             {{(TURN_Q_W - 1) {1'b0}}, host_rsv[t*RSV_W+QSHIFT+:TURN_Q_W] == {TURN_Q_W{1'b0}}}) :
            {TURN_Q_W{1'b0}};
        rsv_s1[t*RSV_W+:RSV_W] <= counted[t] ? host_rsv[t*RSV_W+:RSV_W] : {RSV_W{1'b0}};
        aing_end_s1[t*(AIB_W+1)+:AIB_W+1] <= {1'b0, host_aing_base[t*AIB_W+:AIB_W]} +
            {1'b0, host_aing_size[t*AIB_W+:AIB_W]};
        ling_end_s1[t*(LIB_W+1)+:LIB_W+1] <= {1'b0, host_ling_base[t*LIB_W+:LIB_W]} +
            {1'b0, host_ling_size[t*LIB_W+:LIB_W]};
        egr_end_s1[t*(EGB_W+1)+:EGB_W+1] <= {1'b0, host_egr_base[t*EGB_W+:EGB_W]} +
            {1'b0, host_egr_size[t*EGB_W+:EGB_W]};
        bounds_ok_s1[t] <= (host_cmem_base[t*CMB_W+:CMB_W] < host_cmem_limit[t*CMB_W+:CMB_W]) &&
            (host_cmem_limit[t*CMB_W+:CMB_W] <= CMEM_DEPTH[CMB_W-1:0]) &&
            (host_egr_size[t*EGB_W+:EGB_W] >= EGR_SIZE_MIN);
        {aing_short_s1[t], aing_excess_s1[t*SIZE_W+:SIZE_W]} <=
            {{(SIZE_W + 1 - AIB_W) {1'b0}}, host_aing_size[t*AIB_W+:AIB_W]} - FIX;
        {ling_short_s1[t], ling_excess_s1[t*SIZE_W+:SIZE_W]} <=
            {{(SIZE_W + 1 - LIB_W) {1'b0}}, host_ling_size[t*LIB_W+:LIB_W]} - FIX;
      end
    end
  end

  // STAGE 2: SUMS, RANGES, OVERLAPS
  // Pairs first, so each sum is two adder levels for up to four tenants.
  wire [PAIRS*RSV_SUM_W-1:0] rsv_pair;
  wire [PAIRS*QSUM_W-1:0] quantum_pair;
  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
      if (2 * g + 1 < TEN) begin : g_two
        assign rsv_pair[g*RSV_SUM_W+:RSV_SUM_W] =
            {{(RSV_SUM_W - RSV_W) {1'b0}}, rsv_s1[2*g*RSV_W+:RSV_W]} +
            {{(RSV_SUM_W - RSV_W) {1'b0}}, rsv_s1[(2*g+1)*RSV_W+:RSV_W]};
        assign quantum_pair[g*QSUM_W+:QSUM_W] =
            {{(QSUM_W - TURN_Q_W) {1'b0}}, quantum_s1[2*g*TURN_Q_W+:TURN_Q_W]} +
            {{(QSUM_W - TURN_Q_W) {1'b0}}, quantum_s1[(2*g+1)*TURN_Q_W+:TURN_Q_W]};
      end else begin : g_one
        assign rsv_pair[g*RSV_SUM_W+:RSV_SUM_W] = {
          {(RSV_SUM_W - RSV_W) {1'b0}}, rsv_s1[2*g*RSV_W+:RSV_W]
        };
        assign quantum_pair[g*QSUM_W+:QSUM_W] = {
          {(QSUM_W - TURN_Q_W) {1'b0}}, quantum_s1[2*g*TURN_Q_W+:TURN_Q_W]
        };
      end
    end
  endgenerate

  reg [RSV_SUM_W-1:0] rsv_total;
  reg [QSUM_W-1:0] quantum_total;
  always @(*) begin
    rsv_total     = {RSV_SUM_W{1'b0}};
    quantum_total = {QSUM_W{1'b0}};
    for (t = 0; t < PAIRS; t = t + 1) begin
      rsv_total     = rsv_total + rsv_pair[t*RSV_SUM_W+:RSV_SUM_W];
      quantum_total = quantum_total + quantum_pair[t*QSUM_W+:QSUM_W];
    end
  end

  // Partitions of T and u clash when both are non-empty and each starts before the other ends.
  // CMEM partitions are compared as they stand, because a counted tenant has base < limit. A
  // tenant that is only egress busy enters with its egress partition alone.
  wire [TEN*TEN-1:0] clash_pair;
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_clash_t
      for (h = 0; h < TEN; h = h + 1) begin : g_clash_u
        if (g == h) begin : g_self
          assign clash_pair[g*TEN+h] = 1'b0;
        end else begin : g_other
          wire cmem_clash =
              (host_cmem_base[g*CMB_W+:CMB_W] < host_cmem_limit[h*CMB_W+:CMB_W]) &&
              (host_cmem_base[h*CMB_W+:CMB_W] < host_cmem_limit[g*CMB_W+:CMB_W]);
          wire aing_clash =
              (host_aing_size[g*AIB_W+:AIB_W] != {AIB_W{1'b0}}) &&
              (host_aing_size[h*AIB_W+:AIB_W] != {AIB_W{1'b0}}) &&
              ({1'b0, host_aing_base[g*AIB_W+:AIB_W]} < aing_end_s1[h*(AIB_W+1)+:AIB_W+1]) &&
              ({1'b0, host_aing_base[h*AIB_W+:AIB_W]} < aing_end_s1[g*(AIB_W+1)+:AIB_W+1]);
          wire ling_clash =
              (host_ling_size[g*LIB_W+:LIB_W] != {LIB_W{1'b0}}) &&
              (host_ling_size[h*LIB_W+:LIB_W] != {LIB_W{1'b0}}) &&
              ({1'b0, host_ling_base[g*LIB_W+:LIB_W]} < ling_end_s1[h*(LIB_W+1)+:LIB_W+1]) &&
              ({1'b0, host_ling_base[h*LIB_W+:LIB_W]} < ling_end_s1[g*(LIB_W+1)+:LIB_W+1]);
          wire egr_clash =
              (host_egr_size[g*EGB_W+:EGB_W] != {EGB_W{1'b0}}) &&
              (host_egr_size[h*EGB_W+:EGB_W] != {EGB_W{1'b0}}) &&
              ({1'b0, host_egr_base[g*EGB_W+:EGB_W]} < egr_end_s1[h*(EGB_W+1)+:EGB_W+1]) &&
              ({1'b0, host_egr_base[h*EGB_W+:EGB_W]} < egr_end_s1[g*(EGB_W+1)+:EGB_W+1]);
          assign clash_pair[g*TEN+h] = (counted_s1[h] && (cmem_clash || aing_clash || ling_clash)) ||
              (egr_held_s1[h] && egr_clash);
        end
      end
    end
  endgenerate

  reg valid_s2;
  reg [TEN-1:0] en_s2;
  reg [SYM_CYC_W-1:0] sym_s2;
  reg [COUNT_W-1:0] others_s2;  // n - 1
  reg [RSV_SUM_W-1:0] rsv_sum_s2;
  reg [QSUM_W-1:0] quanta_s2;  // SQ
  reg [TEN*TURN_Q_W-1:0] quantum_s2;
  reg [TEN-1:0] place_ok_s2;  // ranges, bounds and no clash
  reg [TEN-1:0] aing_short_s2;
  reg [TEN-1:0] ling_short_s2;
  reg [TEN*SIZE_W-1:0] aing_excess_s2;
  reg [TEN*SIZE_W-1:0] ling_excess_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2       <= 1'b0;
      en_s2          <= {TEN{1'b0}};
      sym_s2         <= {SYM_CYC_W{1'b0}};
      others_s2      <= {COUNT_W{1'b0}};
      rsv_sum_s2     <= {RSV_SUM_W{1'b0}};
      quanta_s2      <= {QSUM_W{1'b0}};
      quantum_s2     <= {TEN * TURN_Q_W{1'b0}};
      place_ok_s2    <= {TEN{1'b0}};
      aing_short_s2  <= {TEN{1'b0}};
      ling_short_s2  <= {TEN{1'b0}};
      aing_excess_s2 <= {TEN * SIZE_W{1'b0}};
      ling_excess_s2 <= {TEN * SIZE_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      en_s2 <= en_s1;
      sym_s2 <= sym_s1;
      others_s2      <= (count_s1 == {COUNT_W{1'b0}}) ? {COUNT_W{1'b0}} :
          count_s1 - {{(COUNT_W - 1) {1'b0}}, 1'b1};
      rsv_sum_s2 <= rsv_total;
      quanta_s2 <= quantum_total;
      quantum_s2 <= quantum_s1;
      aing_short_s2 <= aing_short_s1;
      ling_short_s2 <= ling_short_s1;
      aing_excess_s2 <= aing_excess_s1;
      ling_excess_s2 <= ling_excess_s1;
      for (t = 0; t < TEN; t = t + 1) begin
        place_ok_s2[t] <= bounds_ok_s1[t] &&
            (aing_end_s1[t*(AIB_W+1)+:AIB_W+1] <= AING_DEPTH[AIB_W:0]) &&
            (ling_end_s1[t*(LIB_W+1)+:LIB_W+1] <= LING_DEPTH[LIB_W:0]) &&
            (egr_end_s1[t*(EGB_W+1)+:EGB_W+1] <= EGR_DEPTH[EGB_W:0]) &&
            (clash_pair[t*TEN+:TEN] == {TEN{1'b0}});
      end
    end
  end

  // STAGE 3: SHARE PRODUCTS AND THE RESERVATION SUM
  reg valid_s3;
  reg [TEN-1:0] en_s3;
  reg rsv_ok_s3;
  reg [STEPS_W-1:0] steps_s3;  // (n - 1) x STEP
  reg [TEN*SHARE_W-1:0] share_s3;  // RATE_T x SQ
  reg [TEN*QSUM_W-1:0] rest_s3;  // SQ - Q_T
  reg [TEN*SHARE_W-1:0] share_max_s3;  // 256 Q_T, or 128 Q_T for a short quantum
  reg [TEN-1:0] place_ok_s3;
  reg [TEN-1:0] size_ok_s3;  // both rings at least RING_FIX
  reg [TEN*SIZE_W-1:0] aing_excess_s3;
  reg [TEN*SIZE_W-1:0] ling_excess_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3       <= 1'b0;
      en_s3          <= {TEN{1'b0}};
      rsv_ok_s3      <= 1'b0;
      steps_s3       <= {STEPS_W{1'b0}};
      share_s3       <= {TEN * SHARE_W{1'b0}};
      rest_s3        <= {TEN * QSUM_W{1'b0}};
      share_max_s3   <= {TEN * SHARE_W{1'b0}};
      place_ok_s3    <= {TEN{1'b0}};
      size_ok_s3     <= {TEN{1'b0}};
      aing_excess_s3 <= {TEN * SIZE_W{1'b0}};
      ling_excess_s3 <= {TEN * SIZE_W{1'b0}};
    end else begin
      valid_s3       <= valid_s2;
      en_s3          <= en_s2;
      rsv_ok_s3      <= (rsv_sum_s2 <= {{(RSV_SUM_W - SYM_CYC_W) {1'b0}}, sym_s2});
      steps_s3       <= {{(STEPS_W - COUNT_W) {1'b0}}, others_s2} * STEP;
      place_ok_s3    <= place_ok_s2;
      size_ok_s3     <= ~(aing_short_s2 | ling_short_s2);
      aing_excess_s3 <= aing_excess_s2;
      ling_excess_s3 <= ling_excess_s2;
      for (t = 0; t < TEN; t = t + 1) begin
        share_s3[t*SHARE_W+:SHARE_W] <=
            {{(SHARE_W - RATE_W) {1'b0}}, host_rate[t*RATE_W+:RATE_W]} *
            {{(SHARE_W - QSUM_W) {1'b0}}, quanta_s2};
        rest_s3[t*QSUM_W+:QSUM_W] <= quanta_s2 -
            {{(QSUM_W - TURN_Q_W) {1'b0}}, quantum_s2[t*TURN_Q_W+:TURN_Q_W]};
        // Halving the bound of a short quantum doubles its rate without a second product.
        share_max_s3[t*SHARE_W+:SHARE_W] <= (quantum_s2[t*TURN_Q_W+:TURN_Q_W] < SHORT_Q) ?
            {{(SHARE_W - TURN_Q_W - RATE_W + 1) {1'b0}}, quantum_s2[t*TURN_Q_W+:TURN_Q_W],
             {(RATE_W - 1) {1'b0}}} :
            {{(SHARE_W - TURN_Q_W - RATE_W) {1'b0}}, quantum_s2[t*TURN_Q_W+:TURN_Q_W], {RATE_W{1'b0}}};
      end
    end
  end

  // STAGE 4: SHARE CHECK AND RING WINDOW
  reg valid_s4;
  reg [TEN-1:0] en_s4;
  reg rsv_ok_s4;
  reg [TEN-1:0] tenant_ok_s4;  // placement, ring floor and share
  reg [TEN*NEED_W-1:0] need_s4;  // RING_HOLD + (n - 1) x STEP + 2 (SQ - Q_T)
  reg [TEN*SIZE_W-1:0] aing_excess_s4;
  reg [TEN*SIZE_W-1:0] ling_excess_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4       <= 1'b0;
      en_s4          <= {TEN{1'b0}};
      rsv_ok_s4      <= 1'b0;
      tenant_ok_s4   <= {TEN{1'b0}};
      need_s4        <= {TEN * NEED_W{1'b0}};
      aing_excess_s4 <= {TEN * SIZE_W{1'b0}};
      ling_excess_s4 <= {TEN * SIZE_W{1'b0}};
    end else begin
      valid_s4       <= valid_s3;
      en_s4          <= en_s3;
      rsv_ok_s4      <= rsv_ok_s3;
      aing_excess_s4 <= aing_excess_s3;
      ling_excess_s4 <= ling_excess_s3;
      for (t = 0; t < TEN; t = t + 1) begin
        tenant_ok_s4[t] <= place_ok_s3[t] && size_ok_s3[t] &&
            (share_s3[t*SHARE_W+:SHARE_W] <= share_max_s3[t*SHARE_W+:SHARE_W]);
        need_s4[t*NEED_W+:NEED_W] <= HOLD + steps_s3 +
            {{(NEED_W - QSUM_W - 1) {1'b0}}, rest_s3[t*QSUM_W+:QSUM_W], 1'b0};
      end
    end
  end

  // STAGE 5: RING PRODUCTS
  reg valid_s5;
  reg [TEN-1:0] en_s5;
  reg rsv_ok_s5;
  reg [TEN-1:0] tenant_ok_s5;
  reg [TEN*RING_W-1:0] ring_s5;  // RATE_T x window
  reg [TEN*SIZE_W-1:0] aing_excess_s5;
  reg [TEN*SIZE_W-1:0] ling_excess_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5       <= 1'b0;
      en_s5          <= {TEN{1'b0}};
      rsv_ok_s5      <= 1'b0;
      tenant_ok_s5   <= {TEN{1'b0}};
      ring_s5        <= {TEN * RING_W{1'b0}};
      aing_excess_s5 <= {TEN * SIZE_W{1'b0}};
      ling_excess_s5 <= {TEN * SIZE_W{1'b0}};
    end else begin
      valid_s5       <= valid_s4;
      en_s5          <= en_s4;
      rsv_ok_s5      <= rsv_ok_s4;
      tenant_ok_s5   <= tenant_ok_s4;
      aing_excess_s5 <= aing_excess_s4;
      ling_excess_s5 <= ling_excess_s4;
      for (t = 0; t < TEN; t = t + 1) begin
        ring_s5[t*RING_W+:RING_W] <= {{(RING_W - RATE_W) {1'b0}}, host_rate[t*RATE_W+:RATE_W]} *
            {{(RING_W - NEED_W) {1'b0}}, need_s4[t*NEED_W+:NEED_W]};
      end
    end
  end

  // STAGE 6: RING CHECK AND VERDICT
  reg [TEN-1:0] ring_ok;
  always @(*) begin
    for (u = 0; u < TEN; u = u + 1) begin
      ring_ok[u] =
          ({{(RING_W - SIZE_W - RATE_W) {1'b0}}, aing_excess_s5[u*SIZE_W+:SIZE_W], {RATE_W{1'b0}}} >=
           ring_s5[u*RING_W+:RING_W]) &&
          ({{(RING_W - SIZE_W - RATE_W) {1'b0}}, ling_excess_s5[u*SIZE_W+:SIZE_W], {RATE_W{1'b0}}} >=
           ring_s5[u*RING_W+:RING_W]);
    end
  end

  reg valid_s6;
  reg ok_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      ok_s6    <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
      ok_s6    <= rsv_ok_s5 && ((en_s5 & ~(tenant_ok_s5 & ring_ok)) == {TEN{1'b0}});
    end
  end

  assign check_done = valid_s6;
  assign check_ok   = ok_s6;

endmodule
