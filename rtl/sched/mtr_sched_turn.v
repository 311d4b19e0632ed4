// Batch arbiter with signed turn credits counted in array cycles.

module mtr_sched_turn #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    host_rsv,
    req,
    advance,
    cost,
    late,
    late_ops,
    gnt,
    round_end,
    credit,
    quantum
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEVELS = RAISE_MAX + 2;  // no raise, then shifts 0 to RAISE_MAX
  localparam SHIFT_W = TURN_Q_W + RAISE_MAX;
  localparam SUM_W = CREDIT_W + 2;
  localparam [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};
  localparam [CREDIT_W:0] ADD_MAX = {1'b0, {CREDIT_W{1'b1}}};

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */  // the bits below QSHIFT
  input wire [TEN*CYC_W-1:0] host_rsv;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TEN-1:0] req;  // requests of the class being chosen
  input wire advance;  // the grant is taken
  /* verilator lint_off UNUSEDSIGNAL */  // a cost never exceeds COST_MAX
  input wire [TEN*CYC_W-1:0] cost;  // charge of each offer
  input wire [CYC_W-1:0] late_ops;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TEN-1:0] late;  // tile term of an AUTO batch found ADMM
  output reg [TEN-1:0] gnt;
  output wire round_end;
  output wire [TEN*CREDIT_W-1:0] credit;
  output wire [TEN*TURN_Q_W-1:0] quantum;

  // QUANTA AND ENTRY THRESHOLDS
  // A requester passes level l when its credit exceeds thr[l]: 0 for l = 0, and -(Q << (l - 1))
  // above, saturated below every credit the bounds allow.
  reg [TEN-1:0] last;  // one-hot, tenant holding the turn
  reg [TURN_Q_W-1:0] q_reg[0:TEN-1];
  reg [CREDIT_W-1:0] thr[0:TEN-1][1:LEVELS-1];
  reg signed [CREDIT_W-1:0] cred[0:TEN-1];
  reg [TEN-1:0] late_pend;
  reg [CREDIT_W-1:0] late_amt[0:TEN-1];

  wire [TURN_Q_W-1:0] q_in[0:TEN-1];
  wire [TEN-1:0] q_load;
  wire [TEN*LEVELS-1:0] pass;

  genvar g;
  genvar l;
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_ten
      wire [TURN_Q_W-1:0] rsv_q = host_rsv[g*CYC_W+QSHIFT+:TURN_Q_W];

      assign q_in[g] = (rsv_q == {TURN_Q_W{1'b0}}) ? {{(TURN_Q_W - 1) {1'b0}}, 1'b1} : rsv_q;
      assign q_load[g] = (q_in[g] != q_reg[g]);
      assign credit[g*CREDIT_W+:CREDIT_W] = cred[g];
      assign quantum[g*TURN_Q_W+:TURN_Q_W] = q_reg[g];
      assign pass[g*LEVELS] = !cred[g][CREDIT_W-1] && (cred[g] != {CREDIT_W{1'b0}});

      for (l = 1; l < LEVELS; l = l + 1) begin : g_level
        wire [ SHIFT_W-1:0] shifted = {{RAISE_MAX{1'b0}}, q_in[g]} << (l - 1);
        wire [CREDIT_W-1:0] neg = {CREDIT_W{1'b0}} - shifted[CREDIT_W-1:0];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            thr[g][l] <= {CREDIT_W{1'b1}} << (l - 1);
          end else if (q_load[g]) begin
            thr[g][l] <= (shifted[SHIFT_W-1:CREDIT_W-1] != {(SHIFT_W - CREDIT_W + 1) {1'b0}}) ? CREDIT_MIN : neg;
          end
        end

        assign pass[g*LEVELS+l] = (cred[g] > $signed(thr[g][l]));
      end
    end
  endgenerate

  // SMALLEST RAISE
  // Level 0 is the credit as it stands. The first level at which some requester passes sets the
  // shift of a round end, and the requesters that pass there are eligible.
  reg [LEVELS-1:0] hit;
  reg [LEVELS-1:0] first;
  reg [TEN-1:0] elig;
  reg [RAISE_W-1:0] shift;
  integer i;
  integer k;
  always @* begin
    hit = {LEVELS{1'b0}};
    for (k = 0; k < LEVELS; k = k + 1) begin
      for (i = 0; i < TEN; i = i + 1) begin
        hit[k] = hit[k] | (req[i] & pass[i*LEVELS+k]);
      end
    end
    // Passing is monotonic in the level, so the first hit is where the hits begin.
    first = hit & ~(hit << 1);
    // A credit outside its bounds never stalls the array, so every requester then counts.
    elig  = (hit == {LEVELS{1'b0}}) ? req : {TEN{1'b0}};
    shift = RAISE_MAX[RAISE_W-1:0];
    for (k = 0; k < LEVELS; k = k + 1) begin
      for (i = 0; i < TEN; i = i + 1) begin
        elig[i] = elig[i] | (req[i] & first[k] & pass[i*LEVELS+k]);
      end
    end
    for (k = LEVELS - 1; k > 0; k = k - 1) begin
      if (first[k]) begin
        shift = k[RAISE_W-1:0] - 1'b1;
      end
    end
  end

  assign round_end = (req != {TEN{1'b0}}) && !hit[0];

  // TURN
  // The holder keeps the turn while eligible, otherwise the next eligible tenant after it.
  reg found;
  always @* begin
    gnt   = {TEN{1'b0}};
    found = 1'b0;
    if ((elig & last) != {TEN{1'b0}}) begin
      gnt   = last;
      found = 1'b1;
    end
    for (i = 0; i < TEN; i = i + 1) begin
      if (last[i]) begin
        for (k = 1; k <= TEN; k = k + 1) begin
          if (!found && elig[(i+k)%TEN]) begin
            gnt[(i+k)%TEN] = 1'b1;
            found          = 1'b1;
          end
        end
      end
    end
  end

  wire take = advance && (gnt != {TEN{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= {{(TEN - 1) {1'b0}}, 1'b1} << (TEN - 1);
    end else if (take) begin
      last <= gnt;
    end
  end

  // CREDIT UPDATE
  // Raise and charge of a choice land in the cycle after it. The next choice comes a prefetch
  // later, and no late charge falls in that cycle, so none sees a stale credit.
  reg upd_q;
  reg round_q;
  reg [RAISE_W-1:0] shift_q;
  reg [CREDIT_W-1:0] charge_q[0:TEN-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_q   <= 1'b0;
      round_q <= 1'b0;
      shift_q <= {RAISE_W{1'b0}};
      for (i = 0; i < TEN; i = i + 1) begin
        charge_q[i] <= {CREDIT_W{1'b0}};
      end
    end else begin
      upd_q <= take;
      if (take) begin
        round_q <= round_end;
        shift_q <= shift;
        for (i = 0; i < TEN; i = i + 1) begin
          charge_q[i] <= gnt[i] ? cost[i*CYC_W+:CREDIT_W] : {CREDIT_W{1'b0}};
        end
      end
    end
  end

  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_credit
      // Raised credit min(Q, credit + (Q << s)) less the charge, from three sums side by side.
      wire [SHIFT_W-1:0] raise_full = {{RAISE_MAX{1'b0}}, q_reg[g]} << shift_q;
      wire [CREDIT_W:0] raise = (raise_full[SHIFT_W-1:CREDIT_W] != {(SHIFT_W - CREDIT_W) {1'b0}}) ?
          ADD_MAX : {1'b0, raise_full[CREDIT_W-1:0]};
      wire signed [SUM_W-1:0] cred_x = {{2{cred[g][CREDIT_W-1]}}, cred[g]};
      wire signed [SUM_W-1:0] raise_x = {1'b0, raise};
      wire signed [SUM_W-1:0] q_x = {{(SUM_W - TURN_Q_W) {1'b0}}, q_reg[g]};
      wire signed [SUM_W-1:0] charge_x = {2'b00, charge_q[g]};
      wire signed [SUM_W-1:0] over = cred_x + raise_x - q_x;
      wire signed [SUM_W-1:0] raised = cred_x + raise_x - charge_x;
      wire signed [SUM_W-1:0] capped = q_x - charge_x;
      wire signed [SUM_W-1:0] charged = cred_x - charge_x;
      wire [SUM_W-1:0] next_round = over[SUM_W-1] ? raised : capped;
      /* verilator lint_off UNUSEDSIGNAL */  // the bounds keep the result in CREDIT_W bits
      wire [SUM_W-1:0] next_upd = round_q ? next_round : charged;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [CREDIT_W-1:0] late_sub = late[g] ? late_ops[CREDIT_W-1:0] : late_amt[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_reg[g] <= {{(TURN_Q_W - 1) {1'b0}}, 1'b1};
          cred[g] <= {CREDIT_W{1'b0}};
          late_pend[g] <= 1'b0;
          late_amt[g] <= {CREDIT_W{1'b0}};
        end else begin
          // A new quantum comes only while the tenant has no admitted job, so its credit restarts.
          if (q_load[g]) begin
            q_reg[g] <= q_in[g];
            cred[g]  <= {1'b0, q_in[g]};
          end else if (upd_q) begin
            cred[g] <= next_upd[CREDIT_W-1:0];
          end else if (late[g] || late_pend[g]) begin
            cred[g] <= cred[g] - late_sub;
          end
          if (late[g] && (q_load[g] || upd_q)) begin
            late_pend[g] <= 1'b1;
            late_amt[g]  <= late_ops[CREDIT_W-1:0];
          end else if (!q_load[g] && !upd_q) begin
            late_pend[g] <= 1'b0;
          end
        end
      end
    end
  endgenerate

endmodule
