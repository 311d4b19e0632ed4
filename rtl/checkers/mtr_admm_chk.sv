// Bound assertions for ADMM slots, state memory writers, tile op returns and the drain.

module mtr_admm_chk #(
    parameter TEN = 4,
    parameter NSLOT = 8,
    parameter LAY = 16,
    parameter OPM_W = 19,
    parameter LVEC_W = 512,
    parameter ADM_TAG_W = 16,
    parameter TAG_USED = 10,
    parameter MOD_LSB = 6,
    parameter PATH_LSB = 16,
    parameter TEN_LSB = 0,
    parameter ASLOT_BIT = 18,
    parameter ITER_W = 4,
    parameter TILE_LAT = 9,
    parameter TILES = 4,
    parameter TEN_W = 2,
    parameter BATCH_W = 6,
    parameter OWN_DELAY = 8,
    parameter OPS_W = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     sch_adm_start_valid,
    input wire [       ITER_W-1:0] sch_adm_start_iter,
    input wire                     start_take,
    input wire                     start_hold,
    input wire                     start_idle,
    input wire [        TEN_W-1:0] start_tenant,
    input wire                     adm_sch_tile_next,
    input wire                     adm_ap_tile_valid,
    input wire [    ADM_TAG_W-1:0] adm_ap_tile_tag,
    input wire                     ap_adm_valid,
    input wire [    ADM_TAG_W-1:0] ap_adm_tag,
    input wire                     rec_valid_res,
    input wire [     TAG_USED-1:0] rec_tag_res,
    input wire                     ap_dm_valid,
    input wire [        OPM_W-1:0] ap_dm_meta,
    input wire                     ap_dm_busy_next,
    input wire                     adm_dm_valid,
    input wire [        OPM_W-1:0] adm_dm_meta,
    input wire [       LVEC_W-1:0] adm_dm_x,
    input wire                     mf_take,
    input wire                     state_we,
    input wire                     final_we,
    input wire                     fire_valid,
    input wire                     fire_live,
    input wire                     fire_first,
    input wire [        TILES-1:0] m_re,
    input wire [        TILES-1:0] d_re,
    input wire                     sch_adm_own_valid,
    input wire [        TEN_W-1:0] sch_adm_own_tenant,
    input wire [        TEN_W-1:0] tile_tenant,
    input wire [          TEN-1:0] csr_ten_rst,
    input wire [          TEN-1:0] csr_ten_in_rst,
    input wire                     finish_take,
    input wire [          TEN_W:0] finish_slot,
    input wire                     drain_read,
    input wire [          TEN_W:0] drain_slot,
    input wire [        NSLOT-1:0] slot_draining,
    input wire [NSLOT*BATCH_W-1:0] slot_nvec,
    input wire [NSLOT*BATCH_W-1:0] slot_index,
    input wire [  NSLOT*OPS_W-1:0] tile_ops_next,
    input wire [  TEN*BATCH_W-1:0] adm_sch_drain_cnt,
    input wire [          TEN-1:0] adm_sch_drain_aslot,
    input wire [        NSLOT-1:0] slot_busy,
    input wire [        NSLOT-1:0] slot_queued,
    input wire [        NSLOT-1:0] slot_dummy,
    input wire [        NSLOT-1:0] slot_opened,
    input wire [          TEN-1:0] adm_sch_tile_wait,
    input wire [        NSLOT-1:0] head_onehot,
    input wire [              1:0] head_state,
    input wire                     head_valid,
    input wire                     head_dummy
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ITER = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;
  localparam [1:0] PATH_MMSE = 2'd0;
  localparam [1:0] PATH_ADMM = 2'd1;

  int settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < OWN_DELAY + TILE_LAT + 2) begin
      settled <= settled + 1;
    end
  end

  // BOX
  function automatic logic inside_box(input logic [LVEC_W-1:0] x, input logic [1:0] mod);
    int box;
    logic signed [15:0] part;
    box = (mod == 2'd0) ? 2896 : (mod == 2'd1) ? 3886 : (mod == 2'd2) ? 4424 : 4712;
    inside_box = 1'b1;
    for (int value = 0; value < LVEC_W / 16; value++) begin
      part = x[value*16+:16];
      if (int'(part) > box || int'(part) < -box) begin
        inside_box = 1'b0;
      end
    end
  endfunction

  a_output_in_box :
  assert property (@(posedge clk) disable iff (!rst_n) adm_dm_valid |-> inside_box(
      adm_dm_x, adm_dm_meta[MOD_LSB+:2]
  ));

  // DRAIN HANDSHAKE
  a_drain_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) adm_dm_valid |-> $past(!ap_dm_busy_next));
  a_one_vector_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(adm_dm_valid && ap_dm_valid && ap_dm_meta[PATH_LSB+:2] == PATH_MMSE));
  a_drain_meta_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_dm_valid |-> adm_dm_meta[PATH_LSB+:2] == PATH_ADMM);
  a_drain_meta_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_dm_valid |-> {adm_dm_meta[TEN_LSB+:TEN_W], adm_dm_meta[ASLOT_BIT]} == $past(
      drain_slot
  ));

  // OWNERS OF DEMAPPER CYCLES
  // The owner of the array slot OWN_DELAY cycles back, a tile op counting for its own batch.
  logic own_valid;
  logic [TEN_W-1:0] own_tenant;
  logic [NSLOT-1:0] slot_hold;
  logic [NSLOT-1:0] slot_ready;
  logic [TEN-1:0] tenant_ready;

  assign own_valid  = sch_adm_own_valid || adm_ap_tile_valid;
  assign own_tenant = adm_ap_tile_valid ? tile_tenant : sch_adm_own_tenant;

  for (genvar slot = 0; slot < NSLOT; slot++) begin : g_hold
    assign slot_hold[slot] = csr_ten_rst[slot/2] || csr_ten_in_rst[slot/2];
  end
  assign slot_ready = slot_draining & ~slot_hold;
  for (genvar tenant = 0; tenant < TEN; tenant++) begin : g_tenant_ready
    assign tenant_ready[tenant] = slot_ready[2*tenant] || slot_ready[2*tenant+1];
  end

  logic [OWN_DELAY:1] own_valid_past;
  logic [TEN_W-1:0] own_tenant_past[OWN_DELAY:1];
  logic owner_valid;
  logic [TEN_W-1:0] owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_past <= '0;
    end else begin
      own_valid_past <= {own_valid_past[OWN_DELAY-1:1], own_valid};
    end
  end

  always_ff @(posedge clk) begin
    own_tenant_past[1] <= own_tenant;
    for (int stage = 2; stage <= OWN_DELAY; stage++) begin
      own_tenant_past[stage] <= own_tenant_past[stage-1];
    end
  end

  assign owner_valid = own_valid_past[OWN_DELAY];
  assign owner = own_tenant_past[OWN_DELAY];

  a_own_not_on_tile_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(sch_adm_own_valid && adm_ap_tile_valid));
  // A tagged slot carries no MMSE op, so its demapper cycle is free.
  a_owned_cycle_free :
  assert property (@(posedge clk) disable iff (!rst_n) owner_valid |-> !ap_dm_busy_next);

  // Every free demapper cycle goes to exactly one draining slot while any is left.
  a_free_cycle_used :
  assert property (@(posedge clk) disable iff (!rst_n) settled > 0 |-> adm_dm_valid == $past(
      !ap_dm_busy_next && slot_ready != '0
  ));
  a_drain_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> slot_ready[drain_slot]);
  a_drain_to_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read && owner_valid && tenant_ready[owner] |-> drain_slot[TEN_W:1] == owner);
  a_draining_state :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_draining & ~slot_busy) == '0);

  // Every tile op of a slot has issued before it drains.
  for (genvar slot = 0; slot < NSLOT; slot++) begin : g_tile_ops
    a_tile_ops_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled > 0 && slot_draining[slot] |-> $past(
        tile_ops_next[slot*OPS_W+:OPS_W]
    ) == 0);
  end

  // DRAIN ORDER
  // Slots are numbered in the order they start draining. A tenant's slot sends only when it is
  // the tenant's oldest, and a cycle that is not the owner's goes to the oldest of all.
  int unsigned drain_seq[NSLOT];
  int unsigned next_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq <= 0;
      for (int slot = 0; slot < NSLOT; slot++) drain_seq[slot] <= 0;
    end else if (finish_take) begin
      next_seq <= next_seq + 1;
      drain_seq[finish_slot] <= next_seq;
    end
  end

  function automatic logic oldest_of(input logic [TEN_W:0] slot, input logic [NSLOT-1:0] among);
    oldest_of = 1'b1;
    for (int other = 0; other < NSLOT; other++) begin
      if (other != int'(slot) && among[other] && drain_seq[other] < drain_seq[slot])
        oldest_of = 1'b0;
    end
  endfunction

  function automatic logic [NSLOT-1:0] tenant_mask(input logic [TEN_W-1:0] tenant);
    tenant_mask = NSLOT'(3) << (2 * tenant);
  endfunction

  a_tenant_order :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> oldest_of(
      drain_slot, slot_ready & tenant_mask(drain_slot[TEN_W:1])
  ));
  a_fallback_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_read && !(owner_valid && tenant_ready[owner]) |-> oldest_of(
      drain_slot, slot_ready
  ));

  // NET DRAIN COUNT
  for (genvar tenant = 0; tenant < TEN; tenant++) begin : g_count
    logic [TEN_W:0] shown;
    logic [BATCH_W-1:0] count;
    logic [BATCH_W-1:0] left;

    assign shown = {TEN_W'(tenant), adm_sch_drain_aslot[tenant]};
    assign count = adm_sch_drain_cnt[tenant*BATCH_W+:BATCH_W];
    assign left  = slot_nvec[shown*BATCH_W+:BATCH_W] - slot_index[shown*BATCH_W+:BATCH_W];

    a_count_within_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        count != 0 |-> slot_draining[shown] && count <= left &&
        count <= slot_nvec[shown*BATCH_W+:BATCH_W]);
    a_count_oldest_slot :
    assert property (@(posedge clk) disable iff (!rst_n) count != 0 |-> oldest_of(
        shown, slot_draining & tenant_mask(TEN_W'(tenant))
    ));
    // The pulse reaches the count through its registered copy, one cycle after csr_ten_in_rst.
    a_count_zero_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        csr_ten_in_rst[tenant]
    ) || $past(
        csr_ten_rst[tenant], 2
    ) |-> count == 0);
  end

  // SLOT OWNERSHIP
  a_start_to_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_adm_start_valid && !start_hold |-> start_idle);
  a_start_iterations :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_adm_start_valid |-> sch_adm_start_iter >= 1 && sch_adm_start_iter <= 8);
  // Only the head can be cancelled after its first tile op, and it leaves in the next cycle.
  a_queued_slots_busy_or_dummy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_queued & ~slot_busy & ~slot_dummy & ~head_onehot) == '0);
  a_live_tile_op_from_iterating_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_live |-> head_valid && !head_dummy && head_state == ST_ITER);

  // FIRST TILE OP WAIT
  // A started batch holds a tile shadow set until its first tile op, so at most two wait, and the
  // scheduler starts no batch of a tenant while another of its batches waits.
  logic [NSLOT-1:0] slot_waiting;
  assign slot_waiting = slot_queued & ~slot_opened;

  a_two_waiting_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_waiting) <= 2);
  a_wait_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_take |=> adm_sch_tile_wait[start_tenant]);
  for (genvar tenant = 0; tenant < TEN; tenant++) begin : g_wait
    a_one_waiting_per_tenant :
    assert property (@(posedge clk) disable iff (!rst_n) !(&slot_waiting[2*tenant+:2]));
    a_wait_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        adm_sch_tile_wait[tenant] == |slot_waiting[2*tenant+:2]);
  end

  // ONE WRITER PER MEMORY
  // The matched filter memory is written only by results, lambda and d only by non-final
  // write-backs and the final memory only by final write-backs, so no two in one cycle.
  a_one_state_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(state_we && final_we));
  a_filter_writes_from_results :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_take |-> ap_dm_valid && ap_dm_meta[PATH_LSB+:2] == PATH_ADMM);

  // TILE OPS
  a_tile_after_claim :
  assert property (@(posedge clk) disable iff (!rst_n) adm_ap_tile_valid == $past(
      adm_sch_tile_next
  ));
  a_claim_is_fire :
  assert property (@(posedge clk) disable iff (!rst_n) adm_sch_tile_next == fire_valid);

  // STATE READS ONLY FOR DATA THAT IS USED
  a_m_read_live :
  assert property (@(posedge clk) disable iff (!rst_n) |m_re |-> fire_live);
  a_d_read_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) |d_re |-> fire_live && !fire_first);
  a_tile_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled > TILE_LAT |-> ap_adm_valid == rec_valid_res);
  a_tile_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_adm_valid |-> ap_adm_tag[TAG_USED-1:0] == rec_tag_res);
  a_tag_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled > TILE_LAT && ap_adm_valid |-> ap_adm_tag == $past(
      adm_ap_tile_tag, TILE_LAT
  ));

endmodule

bind mtr_admm mtr_admm_chk #(
    .TEN(TEN),
    .NSLOT(NSLOT),
    .LAY(LAY),
    .OPM_W(OPM_W),
    .LVEC_W(LVEC_W),
    .ADM_TAG_W(ADM_TAG_W),
    .TAG_USED(3 + GRP_W + BSLOT_W),
    .MOD_LSB(OPM_MOD_LSB),
    .PATH_LSB(OPM_PATH_LSB),
    .TEN_LSB(OPM_TEN_LSB),
    .ASLOT_BIT(OPM_ASLOT_BIT),
    .ITER_W(ITER_W),
    .TILE_LAT(ADM_TILE_LAT),
    .TILES(TILES),
    .TEN_W(TEN_W),
    .BATCH_W(BATCH_W),
    .OWN_DELAY(ADM_OWN_DELAY),
    .OPS_W(ADM_OPS_W)
) u_mtr_admm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_adm_start_valid(sch_adm_start_valid),
    .sch_adm_start_iter(sch_adm_start_iter),
    .start_take(start_take),
    .start_hold(start_hold),
    .start_idle(slot_state[start_slot] == 2'd0),
    .start_tenant(sch_adm_start_tenant),
    .adm_sch_tile_next(adm_sch_tile_next),
    .adm_ap_tile_valid(adm_ap_tile_valid),
    .adm_ap_tile_tag(adm_ap_tile_tag),
    .ap_adm_valid(ap_adm_valid),
    .ap_adm_tag(ap_adm_tag),
    .rec_valid_res(u_wb.rec_valid_res),
    .rec_tag_res(u_wb.rec_tag_res),
    .ap_dm_valid(ap_dm_valid),
    .ap_dm_meta(ap_dm_meta),
    .ap_dm_busy_next(ap_dm_busy_next),
    .adm_dm_valid(adm_dm_valid),
    .adm_dm_meta(adm_dm_meta),
    .adm_dm_x(adm_dm_x),
    .mf_take(mf_take),
    .state_we(state_we),
    .final_we(final_we),
    .fire_valid(fire_valid),
    .fire_live(fire_live),
    .fire_first(fire_first),
    .m_re(m_re),
    .d_re(d_re),
    .sch_adm_own_valid(sch_adm_own_valid),
    .sch_adm_own_tenant(sch_adm_own_tenant),
    .tile_tenant(tile_slot[BSLOT_W-1-:TEN_W]),
    .csr_ten_rst(csr_ten_rst),
    .csr_ten_in_rst(csr_ten_in_rst),
    .finish_take(finish_take),
    .finish_slot(finish_slot),
    .drain_read(drain_read),
    .drain_slot(drain_slot),
    .slot_draining(slot_draining),
    .slot_nvec(slot_nvec_flat),
    .slot_index(u_drain.slot_index_flat),
    .tile_ops_next(tile_ops_next),
    .adm_sch_drain_cnt(adm_sch_drain_cnt),
    .adm_sch_drain_aslot(adm_sch_drain_aslot),
    .slot_busy(adm_sch_slot_busy),
    .slot_queued(slot_queued),
    .slot_dummy(slot_dummy),
    .slot_opened(slot_opened),
    .adm_sch_tile_wait(adm_sch_tile_wait),
    .head_onehot(iter_head_valid ? NSLOT'(1) << iter_head : '0),
    .head_state(slot_state[iter_head]),
    .head_valid(iter_head_valid),
    .head_dummy(slot_dummy[iter_head])
);
