// Bound assertions for the stream ports and egress of mtr_io.

module mtr_io_chk #(
    parameter TEN = 4,
    parameter W = 512,
    parameter AING_CW = 12,
    parameter EGR_CW = 13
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
    input wire                   tail_bank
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

  // ONE WRITE PER BANK AND CYCLE
  a_two_beats_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      use_first && use_second |-> first_bank != second_bank);
  a_last_beat_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_any |-> !(use_first && first_bank == tail_bank) && !(use_second && second_bank == tail_bank));

endmodule

bind mtr_io mtr_io_chk #(
    .TEN(TEN),
    .W(LLR_BEAT_W),
    .AING_CW(AING_AW + 1),
    .EGR_CW(EGR_AW + 1)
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
    .io_sch_egr_room(io_sch_egr_room),
    .csr_host_egr_size(csr_host_egr_size),
    .sch_io_rx_act(sch_io_rx_act),
    .sch_io_rx_jid(sch_io_rx_jid),
    .sch_io_rx_next_act(sch_io_rx_next_act),
    .sch_io_rx_next_jid(sch_io_rx_next_jid),
    .use_first(u_pack.use_first),
    .use_second(u_pack.use_second),
    .first_bank(u_pack.addr0_p2[0]),
    .second_bank(u_pack.addr1_p2[0]),
    .tail_any(u_pack.tail_any),
    .tail_bank(u_pack.tail_addr[u_pack.tail_pick][0])
);
