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
    parameter ITER_W = 4,
    parameter TILE_LAT = 9,
    parameter TILES = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 sch_adm_start_valid,
    input wire [   ITER_W-1:0] sch_adm_start_iter,
    input wire                 start_take,
    input wire                 start_hold,
    input wire                 start_idle,
    input wire                 adm_sch_tile_next,
    input wire                 adm_ap_tile_valid,
    input wire [ADM_TAG_W-1:0] adm_ap_tile_tag,
    input wire                 ap_adm_valid,
    input wire [ADM_TAG_W-1:0] ap_adm_tag,
    input wire                 rec_valid_res,
    input wire [ TAG_USED-1:0] rec_tag_res,
    input wire                 ap_dm_valid,
    input wire [    OPM_W-1:0] ap_dm_meta,
    input wire                 ap_dm_busy_next,
    input wire                 adm_dm_valid,
    input wire [    OPM_W-1:0] adm_dm_meta,
    input wire [   LVEC_W-1:0] adm_dm_x,
    input wire                 mf_take,
    input wire                 state_we,
    input wire                 final_we,
    input wire                 fire_valid,
    input wire                 fire_live,
    input wire                 fire_first,
    input wire [    TILES-1:0] m_re,
    input wire [    TILES-1:0] d_re,
    input wire                 drain_go,
    input wire [    NSLOT-1:0] slot_busy,
    input wire [    NSLOT-1:0] slot_queued,
    input wire [    NSLOT-1:0] slot_dummy,
    input wire [    NSLOT-1:0] head_onehot,
    input wire [    NSLOT-1:0] drain_onehot,
    input wire [          1:0] head_state,
    input wire                 head_valid,
    input wire                 head_dummy,
    input wire [          1:0] drain_state,
    input wire                 drain_valid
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
    end else if (settled < TILE_LAT + 2) begin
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
  a_drain_from_draining_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_go |-> drain_valid && drain_state == ST_DRAIN);
  a_draining_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && drain_state == ST_DRAIN |-> (slot_busy & drain_onehot) != '0);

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
    .ITER_W(ITER_W),
    .TILE_LAT(ADM_TILE_LAT),
    .TILES(TILES)
) u_mtr_admm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_adm_start_valid(sch_adm_start_valid),
    .sch_adm_start_iter(sch_adm_start_iter),
    .start_take(start_take),
    .start_hold(start_hold),
    .start_idle(slot_state[start_slot] == 2'd0),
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
    .drain_go(drain_go),
    .slot_busy(adm_sch_slot_busy),
    .slot_queued(slot_queued),
    .slot_dummy(slot_dummy),
    .head_onehot(iter_head_valid ? NSLOT'(1) << iter_head : '0),
    .drain_onehot(NSLOT'(1) << drain_head),
    .head_state(slot_state[iter_head]),
    .head_valid(iter_head_valid),
    .head_dummy(slot_dummy[iter_head]),
    .drain_state(slot_state[drain_head]),
    .drain_valid(drain_head_valid)
);
