// Bound assertions for the stream ports and egress of mtr_io.

module mtr_io_chk #(
    parameter TEN = 4,
    parameter W = 512,
    parameter AING_CW = 12,
    parameter LING_CW = 12,
    parameter EGR_CW = 13,
    parameter TEN_W = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [          W-1:0] llr_m_tdata,
    input wire                   llr_m_tvalid,
    input wire                   llr_m_tready,
    input wire                   llr_m_tlast,
    input wire [            1:0] llr_m_tdest,
    input wire [            3:0] llr_m_tuser,
    input wire [        TEN-1:0] llr_credit,
    input wire [TEN*AING_CW-1:0] io_sch_avail,
    input wire [TEN*AING_CW-1:0] csr_host_aing_size,
    input wire                   sch_io_rd_valid,
    input wire [      TEN_W-1:0] sch_io_rd_tenant,
    input wire                   sch_io_skip_valid,
    input wire [      TEN_W-1:0] sch_io_skip_tenant,
    input wire [    AING_CW-1:0] sch_io_skip_cnt,
    input wire [TEN*LING_CW-1:0] io_sch_lavail,
    input wire                   sch_io_lrd_valid,
    input wire [      TEN_W-1:0] sch_io_lrd_tenant,
    input wire                   sch_io_lskip_valid,
    input wire [      TEN_W-1:0] sch_io_lskip_tenant,
    input wire [    LING_CW-1:0] sch_io_lskip_cnt,
    input wire [        TEN-1:0] csr_ten_en,
    input wire [        TEN-1:0] sch_csr_live,
    input wire [        TEN-1:0] ten_rst,
    input wire [      TEN*2-1:0] opened,
    input wire [        TEN-1:0] close_pop,
    input wire [  TEN*EGR_CW-1:0] io_sch_egr_room,
    input wire [  TEN*EGR_CW-1:0] csr_host_egr_size,
    input wire [        TEN-1:0] sch_io_rx_act,
    input wire [      TEN*4-1:0] sch_io_rx_jid,
    input wire [        TEN-1:0] sch_io_rx_next_act,
    input wire [      TEN*4-1:0] sch_io_rx_next_jid,
    input wire                   use_first,
    input wire                   use_second,
    input wire                   first_bank,
    input wire                   second_bank,
    input wire                   tail_any,
    input wire                   tail_bank,
    input wire [      TEN*8-1:0] csr_host_rate,
    input wire [        TEN-1:0] share_clear,
    input wire [        TEN-1:0] eligible,
    input wire                   pick_any,
    input wire [      TEN_W-1:0] pick,
    input wire                   io_sch_closed_valid,
    input wire [      TEN_W-1:0] io_sch_closed_tenant,
    input wire [              3:0] io_sch_closed_status,
    input wire [     EGR_CW-1:0] egr_used [TEN],
    input wire [     EGR_CW-1:0] egr_ready[TEN],
    input wire [     EGR_CW-1:0] egr_done [TEN],
    input wire                   s1_valid,
    input wire [      TEN_W-1:0] s1_ten,
    input wire [              3:0] queue_valid,
    input wire [              3:0] queue_kill,
    input wire [      TEN_W-1:0] queue_ten[4],
    input wire [        TEN-1:0] io_csr_egr_busy,
    input wire [        TEN-1:0] egr_park,
    input wire [        TEN-1:0] reset_owed
);

  // AXI4-STREAM HOLD ON LLR_M
  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_m_tvalid && !llr_m_tready |=> llr_m_tvalid && $stable(llr_m_tdata) &&
      $stable(llr_m_tlast) && $stable(llr_m_tdest) && $stable(llr_m_tuser));
  a_llr_user_last :
  assert property (@(posedge clk) disable iff (!rst_n) llr_m_tvalid && !llr_m_tlast |-> llr_m_tuser == 4'd0);

  // CREDIT COUNTERS SEEN AT THE PORTS
  logic [17:0] credit_count[TEN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TEN; t++) credit_count[t] <= '0;
    end else begin
      for (int t = 0; t < TEN; t++) begin
        credit_count[t] <= credit_count[t] + 18'(llr_credit[t]) -
            18'(llr_m_tvalid && llr_m_tready && (llr_m_tdest == t[1:0]));
      end
    end
  end

  for (genvar g = 0; g < TEN; g++) begin : g_tenant
    a_no_send_without_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_m_tvalid && llr_m_tready && (llr_m_tdest == g) |-> credit_count[g] != '0);
    a_ring_within_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
        io_sch_avail[AING_CW*g+:AING_CW] <= csr_host_aing_size[AING_CW*g+:AING_CW]);
    // the room uses the partition size of the cycle before
    a_room_within_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
        io_sch_egr_room[EGR_CW*g+:EGR_CW] <= $past(csr_host_egr_size[EGR_CW*g+:EGR_CW]));
    a_next_not_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        sch_io_rx_act[g] && sch_io_rx_next_act[g] |-> sch_io_rx_next_jid[4*g+:4] != sch_io_rx_jid[4*g+:4]);
  end

  // NOTHING LOST WHILE COUNTED
  // A tenant that is enabled or live loses ring entries only to pops and skips, and open packets
  // only to their close, unless it is in soft reset. A disabled tenant's admitted jobs need both.
  // The cycle before is kept in registers, because $past of a generate-local value reads the
  // first instance in Verilator.
  logic [AING_CW:0] ring_kept [TEN];
  logic [LING_CW:0] lring_kept[TEN];
  logic [      1:0] open_kept [TEN];
  logic [  TEN-1:0] ring_check;
  logic [  TEN-1:0] open_check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_check <= '0;
      open_check <= '0;
      for (int t = 0; t < TEN; t++) begin
        ring_kept[t]  <= '0;
        lring_kept[t] <= '0;
        open_kept[t]  <= '0;
      end
    end else begin
      for (int t = 0; t < TEN; t++) begin
        ring_check[t] <= (csr_ten_en[t] || sch_csr_live[t]) && !ten_rst[t];
        open_check[t] <= (csr_ten_en[t] || sch_csr_live[t]) && !ten_rst[t] && !close_pop[t];
        ring_kept[t] <= (AING_CW + 1)'(io_sch_avail[AING_CW*t+:AING_CW]) -
            (AING_CW + 1)'(sch_io_rd_valid && (sch_io_rd_tenant == TEN_W'(t))) -
            ((sch_io_skip_valid && (sch_io_skip_tenant == TEN_W'(t))) ?
             (AING_CW + 1)'(sch_io_skip_cnt) : '0);
        lring_kept[t] <= (LING_CW + 1)'(io_sch_lavail[LING_CW*t+:LING_CW]) -
            (LING_CW + 1)'(sch_io_lrd_valid && (sch_io_lrd_tenant == TEN_W'(t))) -
            ((sch_io_lskip_valid && (sch_io_lskip_tenant == TEN_W'(t))) ?
             (LING_CW + 1)'(sch_io_lskip_cnt) : '0);
        open_kept[t] <= opened[2*t+:2];
      end
    end
  end

  for (genvar g = 0; g < TEN; g++) begin : g_kept
    a_ring_kept_while_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_check[g] |-> (AING_CW + 1)'(io_sch_avail[AING_CW*g+:AING_CW]) >= ring_kept[g]);
    a_layer_ring_kept_while_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_check[g] |-> (LING_CW + 1)'(io_sch_lavail[LING_CW*g+:LING_CW]) >= lring_kept[g]);
    a_packet_kept_while_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_check[g] |-> opened[2*g+:2] >= open_kept[g]);
  end

  // EGRESS SHARE
  // A model of the share counters from the port rule. The arbiter must choose the tenant that the
  // model chooses, and no tenant gets more than its weight of beats between two round ends.
  logic [      7:0] model_weight    [TEN];
  logic [      7:0] model_share     [TEN];
  logic [      8:0] round_beats     [TEN];
  logic [TEN_W-1:0] model_last;
  logic [  TEN-1:0] model_owed;
  logic [  TEN-1:0] model_cand;
  logic             model_round_end;
  logic [TEN_W-1:0] model_pick;
  logic [  TEN-1:0] take;

  always_comb begin
    for (int t = 0; t < TEN; t++) begin
      model_owed[t] = model_share[t] != '0;
      take[t] = pick_any && (pick == TEN_W'(t));
    end
    model_round_end = (|eligible) && !(|(eligible & model_owed));
    model_cand = model_round_end ? eligible : (eligible & model_owed);
    model_pick = '0;
    for (int k = TEN; k >= 1; k--) begin
      if (model_cand[TEN_W'(model_last + TEN_W'(k))]) model_pick = TEN_W'(model_last + TEN_W'(k));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_last <= '0;
      for (int t = 0; t < TEN; t++) begin
        model_weight[t] <= 8'd1;
        model_share[t]  <= '0;
        round_beats[t]  <= '0;
      end
    end else begin
      if (pick_any) model_last <= pick;
      for (int t = 0; t < TEN; t++) begin
        model_weight[t] <= (csr_host_rate[8*t+:8] == '0) ? 8'd1 : csr_host_rate[8*t+:8];
        if (share_clear[t]) model_share[t] <= '0;
        else if (model_round_end) model_share[t] <= model_weight[t] - 8'(take[t]);
        else model_share[t] <= model_share[t] - 8'(take[t]);
        round_beats[t] <= (model_round_end || share_clear[t] ? 9'd0 : round_beats[t]) + 9'(take[t]);
      end
    end
  end

  a_share_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|eligible) |-> pick_any);
  a_share_pick_competes :
  assert property (@(posedge clk) disable iff (!rst_n) pick_any |-> eligible[pick]);
  a_share_owed_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_any && (|(eligible & model_owed)) |-> model_owed[pick]);
  a_share_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) pick_any |-> pick == model_pick);

  for (genvar g = 0; g < TEN; g++) begin : g_share
    a_share_within_weight :
    assert property (@(posedge clk) disable iff (!rst_n) round_beats[g] <= 9'(model_weight[g]));
  end

  // ONE WRITE PER BANK AND CYCLE
  a_two_beats_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      use_first && use_second |-> first_bank != second_bank);
  a_last_beat_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_any |-> !(use_first && first_bank == tail_bank) && !(use_second && second_bank == tail_bank));

  // COMPLETE PACKETS
  // A packet whose close was reported is delivered whole with the reported status, also across a
  // soft reset. Reported closes are counted per tenant against TLAST beats that are not RESET
  // beats, and the statuses are compared in order while no more than STATUS_DEPTH are waiting.
  localparam STATUS_DEPTH = 32;
  localparam [3:0] ST_RESET_CODE = 4'd6;

  logic [15:0] closes_owed[TEN];
  logic [3:0] status_fifo[TEN][STATUS_DEPTH];
  logic [4:0] status_wr[TEN];
  logic [4:0] status_rd[TEN];
  logic [TEN-1:0] status_lost;  // more waited than the list holds since the tenant last had none
  logic [TEN-1:0] beats_left;
  logic [TEN-1:0] closed_now;
  logic [TEN-1:0] delivered_now;

  wire last_out = llr_m_tvalid && llr_m_tready && llr_m_tlast && (llr_m_tuser != ST_RESET_CODE);

  always_comb begin
    for (int t = 0; t < TEN; t++) begin
      closed_now[t] = io_sch_closed_valid && (io_sch_closed_tenant == TEN_W'(t));
      delivered_now[t] = last_out && (llr_m_tdest == 2'(t));
      beats_left[t] = (egr_used[t] != '0) || (s1_valid && (s1_ten == TEN_W'(t))) ||
          (llr_m_tvalid && (llr_m_tdest == 2'(t)));
      for (int k = 0; k < 4; k++) begin
        if (queue_valid[k] && !queue_kill[k] && (queue_ten[k] == TEN_W'(t))) beats_left[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_lost <= '0;
      for (int t = 0; t < TEN; t++) begin
        closes_owed[t] <= '0;
        status_wr[t]   <= '0;
        status_rd[t]   <= '0;
      end
    end else begin
      for (int t = 0; t < TEN; t++) begin
        closes_owed[t] <= closes_owed[t] + 16'(closed_now[t]) - 16'(delivered_now[t]);
        if (closed_now[t]) begin
          status_fifo[t][status_wr[t]] <= io_sch_closed_status;
          status_wr[t] <= status_wr[t] + 5'd1;
        end
        if (delivered_now[t]) status_rd[t] <= status_rd[t] + 5'd1;
        if (closed_now[t] && (closes_owed[t] >= 16'(STATUS_DEPTH))) status_lost[t] <= 1'b1;
        else if (closes_owed[t] == '0) status_lost[t] <= 1'b0;
      end
    end
  end

  for (genvar g = 0; g < TEN; g++) begin : g_complete
    a_last_beat_was_closed :
    assert property (@(posedge clk) disable iff (!rst_n) delivered_now[g] |-> closes_owed[g] != '0);
    a_last_beat_status :
    assert property (@(posedge clk) disable iff (!rst_n)
        delivered_now[g] && !status_lost[g] |-> llr_m_tuser == status_fifo[g][status_rd[g]]);
    a_closed_packet_kept :
    assert property (@(posedge clk) disable iff (!rst_n) closes_owed[g] != '0 |-> beats_left[g]);
    a_kept_beats_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        (egr_done[g] <= egr_ready[g]) && (egr_done[g] <= egr_used[g]));
  end

  // RESET BEATS
  // A RESET beat closes a packet begun on llr_m, so however many soft resets come before it
  // leaves, a tenant owes one. The egress keeps the debt as a flag, and a RESET beat that has been
  // chosen counts against it until it transfers.
  logic [TEN-1:0] port_mid;  // last beat of the tenant on llr_m had no TLAST
  logic [1:0] reset_on_way[TEN];
  logic [TEN-1:0] reset_out_now;

  wire beat_out = llr_m_tvalid && llr_m_tready;

  always_comb begin
    for (int t = 0; t < TEN; t++) begin
      reset_out_now[t] = beat_out && llr_m_tlast && (llr_m_tuser == ST_RESET_CODE) &&
          (llr_m_tdest == 2'(t));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_mid <= '0;
      for (int t = 0; t < TEN; t++) reset_on_way[t] <= '0;
    end else begin
      for (int t = 0; t < TEN; t++) begin
        if (beat_out && (llr_m_tdest == 2'(t))) port_mid[t] <= !llr_m_tlast;
        reset_on_way[t] <= reset_on_way[t] + 2'(take[t] && reset_owed[t]) - 2'(reset_out_now[t]);
      end
    end
  end

  for (genvar g = 0; g < TEN; g++) begin : g_reset_beat
    a_reset_beat_cuts_packet :
    assert property (@(posedge clk) disable iff (!rst_n) reset_out_now[g] |-> port_mid[g]);
    a_reset_beat_owed_once :
    assert property (@(posedge clk) disable iff (!rst_n) 3'(reset_on_way[g]) + 3'(reset_owed[g]) <= 3'd1);
  end

  // EGRESS BUSY
  // io_csr_egr_busy is registered. A tenant with a reported close whose last beat has not left, a
  // presented beat or an open packet must show it, and one that shows it neither while it is
  // neither enabled nor live must be parked at its partition base.
  logic [TEN-1:0] idle_seen;  // neither enabled nor live in the cycle before

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_seen <= '1;
    end else begin
      idle_seen <= ~(csr_ten_en | sch_csr_live);
    end
  end

  for (genvar g = 0; g < TEN; g++) begin : g_busy
    a_busy_closed_packet :
    assert property (@(posedge clk) disable iff (!rst_n) closes_owed[g] != '0 |-> io_csr_egr_busy[g]);
    a_busy_presented :
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_m_tvalid && (llr_m_tdest == 2'(g)) |-> io_csr_egr_busy[g]);
    a_busy_open_packet :
    assert property (@(posedge clk) disable iff (!rst_n) opened[2*g+:2] != 2'd0 |-> io_csr_egr_busy[g]);
    a_busy_kept_beats :
    assert property (@(posedge clk) disable iff (!rst_n) egr_used[g] != '0 |=> io_csr_egr_busy[g]);
    a_idle_empty_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle_seen[g] && !io_csr_egr_busy[g] |-> egr_park[g] && (egr_used[g] == '0));
  end

endmodule

bind mtr_io mtr_io_chk #(
    .TEN(TEN),
    .W(LLR_BEAT_W),
    .AING_CW(AING_AW + 1),
    .LING_CW(LING_AW + 1),
    .EGR_CW(EGR_AW + 1),
    .TEN_W(TEN_W)
) u_mtr_io_chk (
    .clk(clk),
    .rst_n(rst_n),
    .llr_m_tdata(llr_m_tdata),
    .llr_m_tvalid(llr_m_tvalid),
    .llr_m_tready(llr_m_tready),
    .llr_m_tlast(llr_m_tlast),
    .llr_m_tdest(llr_m_tdest),
    .llr_m_tuser(llr_m_tuser),
    .llr_credit(llr_credit),
    .io_sch_avail(io_sch_avail),
    .csr_host_aing_size(csr_host_aing_size),
    .sch_io_rd_valid(sch_io_rd_valid),
    .sch_io_rd_tenant(sch_io_rd_tenant),
    .sch_io_skip_valid(sch_io_skip_valid),
    .sch_io_skip_tenant(sch_io_skip_tenant),
    .sch_io_skip_cnt(sch_io_skip_cnt),
    .io_sch_lavail(io_sch_lavail),
    .sch_io_lrd_valid(sch_io_lrd_valid),
    .sch_io_lrd_tenant(sch_io_lrd_tenant),
    .sch_io_lskip_valid(sch_io_lskip_valid),
    .sch_io_lskip_tenant(sch_io_lskip_tenant),
    .sch_io_lskip_cnt(sch_io_lskip_cnt),
    .csr_ten_en(csr_ten_en),
    .sch_csr_live(sch_csr_live),
    .ten_rst(ten_rst),
    .opened(u_out.egr_opened),
    .close_pop(u_out.u_pack.close_pop),
    .io_sch_egr_room(io_sch_egr_room),
    .csr_host_egr_size(csr_host_egr_size),
    .sch_io_rx_act(sch_io_rx_act),
    .sch_io_rx_jid(sch_io_rx_jid),
    .sch_io_rx_next_act(sch_io_rx_next_act),
    .sch_io_rx_next_jid(sch_io_rx_next_jid),
    .use_first(u_out.u_pack.use_first),
    .use_second(u_out.u_pack.use_second),
    .first_bank(u_out.u_pack.addr0_p2[0]),
    .second_bank(u_out.u_pack.addr1_p2[0]),
    .tail_any(u_out.u_pack.tail_any),
    .tail_bank(u_out.u_pack.tail_addr[u_out.u_pack.tail_pick][0]),
    .csr_host_rate(csr_host_rate),
    .share_clear(ten_rst | (ten_idle & ~io_csr_egr_busy)),
    .eligible(u_out.u_egress.eligible),
    .pick_any(u_out.u_egress.pick_any),
    .pick(u_out.u_egress.pick),
    .io_sch_closed_valid(io_sch_closed_valid),
    .io_sch_closed_tenant(io_sch_closed_tenant),
    .io_sch_closed_status(io_sch_closed_status),
    .egr_used(u_out.u_egress.used),
    .egr_ready(u_out.u_egress.ready),
    .egr_done(u_out.u_egress.done_beats),
    .s1_valid(u_out.u_egress.s1_valid),
    .s1_ten(u_out.u_egress.s1_ten),
    .queue_valid(u_out.u_egress.queue_valid),
    .queue_kill(u_out.u_egress.queue_kill),
    .queue_ten(u_out.u_egress.queue_ten),
    .io_csr_egr_busy(io_csr_egr_busy),
    .egr_park(u_out.egr_park),
    .reset_owed(u_out.u_egress.reset_close)
);
