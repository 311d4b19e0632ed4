// Drain of finished ADMM slots into free demapper cycles, each cycle offered to its owner first.

module mtr_admm_drain #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    own_valid,
    own_tenant,
    ap_dm_busy_next,
    finish_take,
    finish_ready,
    finish_slot,
    slot_nvec,
    tile_ops_left,
    csr_ten_rst,
    csr_ten_in_rst,
    drain_read,
    drain_slot,
    drain_index,
    drain_end,
    slot_draining,
    adm_sch_drain_cnt,
    adm_sch_drain_aslot
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = TEN * ASLOTS;
  localparam BSLOT_W = $clog2(NSLOT);
  localparam OWN_CNT_W = $clog2(ADM_OWN_DELAY + 1);
  localparam NET_W = ADM_OPS_W + 2;

  input wire clk;
  input wire rst_n;

  // OWNER OF THE ARRAY SLOT OF THIS CYCLE
  input wire own_valid;
  input wire [TEN_W-1:0] own_tenant;
  input wire ap_dm_busy_next;

  // SLOTS
  input wire finish_take;  // the slot has its final vectors
  input wire finish_ready;  // finish_take, soft reset aside
  input wire [BSLOT_W-1:0] finish_slot;
  input wire [NSLOT*BATCH_W-1:0] slot_nvec;
  input wire [NSLOT*ADM_OPS_W-1:0] tile_ops_left;  // not yet issued, soft reset aside
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] csr_ten_in_rst;

  // FINAL MEMORY READ
  output wire drain_read;
  output wire [BSLOT_W-1:0] drain_slot;
  output wire [BATCH_W-1:0] drain_index;
  output wire drain_end;
  output reg [NSLOT-1:0] slot_draining;  // final vectors left to send

  // TO THE SCHEDULER
  output reg [TEN*BATCH_W-1:0] adm_sch_drain_cnt;
  output reg [TEN-1:0] adm_sch_drain_aslot;

  integer stage;
  genvar slot;
  genvar tenant;

  // OWNER DELAY
  // Stage n holds the tag of the array slot n cycles back, so the last stage meets the
  // ap_dm_busy_next of that slot.
  reg [ADM_OWN_DELAY:1] own_pipe_valid;
  reg [TEN_W-1:0] own_pipe_tenant[1:ADM_OWN_DELAY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_pipe_valid <= {ADM_OWN_DELAY{1'b0}};
    end else begin
      own_pipe_valid <= {own_pipe_valid[ADM_OWN_DELAY-1:1], own_valid};
    end
  end

  always @(posedge clk) begin
    own_pipe_tenant[1] <= own_tenant;
    for (stage = 2; stage <= ADM_OWN_DELAY; stage = stage + 1) begin
      own_pipe_tenant[stage] <= own_pipe_tenant[stage-1];
    end
  end

  wire owner_valid = own_pipe_valid[ADM_OWN_DELAY];
  wire [TEN_W-1:0] owner = own_pipe_tenant[ADM_OWN_DELAY];

  // SLOT TABLE
  reg [BATCH_W-1:0] slot_index[0:NSLOT-1];  // next final vector
  reg [NSLOT-1:0] slot_older[0:NSLOT-1];  // row i, bit j: i drains ahead of j

  wire [NSLOT-1:0] slot_hold;
  wire [NSLOT-1:0] slot_ready = slot_draining & ~slot_hold;
  wire [NSLOT-1:0] slot_oldest;
  wire [TEN-1:0] tenant_ready;
  wire [TEN-1:0] tenant_aslot;

  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_ready
      localparam TENANT = slot / ASLOTS;
      localparam [NSLOT-1:0] SELF = {{(NSLOT - 1) {1'b0}}, 1'b1} << slot;

      assign slot_hold[slot]   = csr_ten_rst[TENANT] || csr_ten_in_rst[TENANT];
      assign slot_oldest[slot] = slot_ready[slot] && (&(~slot_ready | slot_older[slot] | SELF));
    end

    for (tenant = 0; tenant < TEN; tenant = tenant + 1) begin : g_tenant_ready
      assign tenant_ready[tenant] = slot_ready[2*tenant] || slot_ready[2*tenant+1];
      assign tenant_aslot[tenant] = slot_ready[2*tenant+1] &&
          (!slot_ready[2*tenant] || slot_older[2*tenant+1][2*tenant]);
    end
  endgenerate

  // CHOICE
  // The owner's oldest draining slot takes the cycle. Without one it goes to the oldest draining
  // slot of any tenant.
  reg [BSLOT_W-1:0] oldest_slot;
  integer candidate;

  always @(*) begin
    oldest_slot = {BSLOT_W{1'b0}};
    for (candidate = 0; candidate < NSLOT; candidate = candidate + 1) begin
      if (slot_oldest[candidate]) begin
        oldest_slot = oldest_slot | candidate[BSLOT_W-1:0];
      end
    end
  end

  wire owner_take = owner_valid && tenant_ready[owner];

  assign drain_slot  = owner_take ? {owner, tenant_aslot[owner]} : oldest_slot;
  assign drain_read  = (|slot_ready) && !ap_dm_busy_next;
  assign drain_index = slot_index[drain_slot];
  assign drain_end   = (drain_index == slot_nvec[drain_slot*BATCH_W+:BATCH_W] - 1'b1);

  // SLOT UPDATE
  wire [NSLOT-1:0] slot_start;
  wire [NSLOT-1:0] slot_sent;
  wire [NSLOT-1:0] draining_next;
  wire [BATCH_W-1:0] index_next[0:NSLOT-1];

  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_slot
      localparam TENANT = slot / ASLOTS;
      localparam [BSLOT_W-1:0] SLOT_ID = slot;

      integer other;

      assign slot_start[slot] = finish_take && (finish_slot == SLOT_ID);
      assign slot_sent[slot] = drain_read && (drain_slot == SLOT_ID);
      assign draining_next[slot] = slot_start[slot] ||
          (slot_draining[slot] && !csr_ten_rst[TENANT] && !(slot_sent[slot] && drain_end));
      assign index_next[slot] = slot_start[slot] ? {BATCH_W{1'b0}} :
          slot_index[slot] + {{(BATCH_W - 1) {1'b0}}, slot_sent[slot]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_draining[slot] <= 1'b0;
          slot_index[slot]    <= {BATCH_W{1'b0}};
          slot_older[slot]    <= {NSLOT{1'b0}};
        end else begin
          slot_draining[slot] <= draining_next[slot];
          slot_index[slot]    <= index_next[slot];
          for (other = 0; other < NSLOT; other = other + 1) begin
            if (slot_start[slot]) begin
              slot_older[slot][other] <= 1'b0;
            end else if (slot_start[other] && (other != slot)) begin
              slot_older[slot][other] <= 1'b1;
            end
          end
        end
      end
    end
  endgenerate

  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NSLOT*BATCH_W-1:0] slot_index_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_index
      assign slot_index_flat[slot*BATCH_W+:BATCH_W] = slot_index[slot];
    end
  endgenerate

  // OWNED CYCLES IN FLIGHT
  // Tags of each tenant in the delay, including the one entering now.
  reg  [OWN_CNT_W-1:0] own_inflight [0:TEN-1];
  wire [OWN_CNT_W-1:0] inflight_next[0:TEN-1];

  generate
    for (tenant = 0; tenant < TEN; tenant = tenant + 1) begin : g_inflight
      localparam [TEN_W-1:0] TENANT_ID = tenant;

      wire enter = own_valid && (own_tenant == TENANT_ID);
      wire leave = owner_valid && (owner == TENANT_ID);

      assign inflight_next[tenant] = own_inflight[tenant] + {{(OWN_CNT_W - 1) {1'b0}}, enter} -
          {{(OWN_CNT_W - 1) {1'b0}}, leave};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          own_inflight[tenant] <= {OWN_CNT_W{1'b0}};
        end else begin
          own_inflight[tenant] <= inflight_next[tenant];
        end
      end
    end
  endgenerate

  // SOFT RESET SEEN
  reg [TEN-1:0] reset_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= {TEN{1'b0}};
    end else begin
      reset_seen <= csr_ten_rst;
    end
  end

  // NET DRAIN COUNT
  // Taken from the next state of the tenant's two slots, so the registered count already
  // leaves out the vector read in this cycle and counts a slot that has just started draining.
  // The tile ops still to come from the tenant's other slot are owned cycles of the tenant too,
  // so the next batch of a job drains the one before without a drain turn.
  //
  // The soft reset inputs are kept off the count arithmetic to meet the input budget. Its three
  // outcomes (nothing, slot A or slot B sent in this cycle) are formed from registers, and the
  // drain choice, which sees the soft reset of every tenant, only selects one of them. The count is
  // cleared by csr_ten_in_rst, which mtr_csr raises in the pulse cycle too, and by a registered
  // copy of csr_ten_rst.
  localparam OUTCOMES = 3;

  genvar outcome;

  generate
    for (tenant = 0; tenant < TEN; tenant = tenant + 1) begin : g_count
      localparam SLOT_A = 2 * tenant;
      localparam SLOT_B = 2 * tenant + 1;
      localparam [BSLOT_W-1:0] SLOT_A_ID = SLOT_A;
      localparam [BSLOT_W-1:0] SLOT_B_ID = SLOT_B;

      wire start_a = finish_ready && (finish_slot == SLOT_A_ID);
      wire start_b = finish_ready && (finish_slot == SLOT_B_ID);
      wire b_older_next = start_a || (!start_b && slot_older[SLOT_B][SLOT_A]);
      wire [BATCH_W-1:0] nvec_a = slot_nvec[SLOT_A*BATCH_W+:BATCH_W];
      wire [BATCH_W-1:0] nvec_b = slot_nvec[SLOT_B*BATCH_W+:BATCH_W];
      wire end_a = (slot_index[SLOT_A] == nvec_a - 1'b1);
      wire end_b = (slot_index[SLOT_B] == nvec_b - 1'b1);
      wire clear = csr_ten_in_rst[tenant] || reset_seen[tenant];

      wire [OUTCOMES*BATCH_W-1:0] count_of;
      wire [OUTCOMES-1:0] aslot_of;

      for (outcome = 0; outcome < OUTCOMES; outcome = outcome + 1) begin : g_outcome
        wire sent_a = (outcome == 1);
        wire sent_b = (outcome == 2);
        wire draining_a = start_a || (slot_draining[SLOT_A] && !(sent_a && end_a));
        wire draining_b = start_b || (slot_draining[SLOT_B] && !(sent_b && end_b));
        wire [BATCH_W-1:0] index_a = start_a ? {BATCH_W{1'b0}} :
            slot_index[SLOT_A] + {{(BATCH_W - 1) {1'b0}}, sent_a};
        wire [BATCH_W-1:0] index_b = start_b ? {BATCH_W{1'b0}} :
            slot_index[SLOT_B] + {{(BATCH_W - 1) {1'b0}}, sent_b};

        wire aslot_next = draining_b && (!draining_a || b_older_next);
        wire [BATCH_W-1:0] left_next = aslot_next ? nvec_b - index_b : nvec_a - index_a;
        wire [ADM_OPS_W-1:0] other_ops = aslot_next ? tile_ops_left[SLOT_A*ADM_OPS_W+:ADM_OPS_W] :
            tile_ops_left[SLOT_B*ADM_OPS_W+:ADM_OPS_W];
        wire [NET_W-1:0] net_next = {{(NET_W - BATCH_W) {1'b0}}, left_next} -
            {{(NET_W - OWN_CNT_W) {1'b0}}, inflight_next[tenant]} -
            {{(NET_W - ADM_OPS_W) {1'b0}}, other_ops};
        wire drains = draining_a || draining_b;

        assign count_of[outcome*BATCH_W+:BATCH_W] = (drains && !net_next[NET_W-1]) ?
            net_next[BATCH_W-1:0] : {BATCH_W{1'b0}};
        assign aslot_of[outcome] = drains && aslot_next;
      end

      wire [BATCH_W-1:0] count_chosen = slot_sent[SLOT_A] ? count_of[BATCH_W+:BATCH_W] :
          slot_sent[SLOT_B] ? count_of[2*BATCH_W+:BATCH_W] : count_of[BATCH_W-1:0];
      wire aslot_chosen = slot_sent[SLOT_A] ? aslot_of[1] : slot_sent[SLOT_B] ? aslot_of[2] : aslot_of[0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adm_sch_drain_cnt[tenant*BATCH_W+:BATCH_W] <= {BATCH_W{1'b0}};
          adm_sch_drain_aslot[tenant] <= 1'b0;
        end else begin
          adm_sch_drain_cnt[tenant*BATCH_W+:BATCH_W] <= clear ? {BATCH_W{1'b0}} : count_chosen;
          adm_sch_drain_aslot[tenant] <= !clear && aslot_chosen;
        end
      end
    end
  endgenerate

endmodule
