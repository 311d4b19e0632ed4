// Bound assertions for the DL packets, the DL FIFO and the dl_ant_m lanes.

module mtr_io_dl_chk #(
    parameter TEN = 4,
    parameter LANES = 4,
    parameter LANE_W = 512,
    parameter TUSER_W = 12,
    parameter DEPTH = 128,
    parameter CW = 8,
    parameter RES_W = 5,
    parameter OPM_W = 19,
    parameter JID_LSB = 2,
    parameter LING_AW = 9
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [   LANES*LANE_W-1:0] dl_ant_m_tdata,
    input wire [          LANES-1:0] dl_ant_m_tvalid,
    input wire [          LANES-1:0] dl_ant_m_tready,
    input wire [          LANES-1:0] dl_ant_m_tlast,
    input wire [        LANES*2-1:0] dl_ant_m_tid,
    input wire [  LANES*TUSER_W-1:0] dl_ant_m_tuser,
    input wire [             CW-1:0] stored,
    input wire [          RES_W-1:0] reserved,
    input wire [             CW-1:0] room,
    input wire [            TEN-1:0] dopen,
    input wire [                1:0] push,
    input wire                       term_we,
    input wire [                1:0] term_tid,
    input wire                       vec_we,
    input wire [                1:0] vec_tid,
    input wire                       vec_last,
    input wire [          OPM_W-1:0] vec_meta,
    input wire [                2:0] rep_count,
    input wire                       rep_term,
    input wire                       rep_vec,
    input wire [            TEN-1:0] pkt_valid0,
    input wire [            TEN-1:0] pkt_valid1,
    input wire [            TEN-1:0] open_s1,
    input wire [            TEN-1:0] term_hit,
    input wire [            TEN-1:0] close_hit,
    input wire [            TEN-1:0] rst_s1,
    input wire                       lay_we,
    input wire [        LING_AW-1:0] lay_waddr,
    input wire [                1:0] lay_wten,
    input wire                       lay_re,
    input wire [        LING_AW-1:0] lay_raddr,
    input wire [                1:0] lay_rten,
    input wire [TEN*(LING_AW+1)-1:0] ling_base,
    input wire [TEN*(LING_AW+1)-1:0] ling_size
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [LANES-1:0] holding = dl_ant_m_tvalid & ~dl_ant_m_tready;

  // LANES IN LOCKSTEP
  a_lanes_start_together :
  assert property ($rose(|dl_ant_m_tvalid) |-> &dl_ant_m_tvalid);

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    a_lane_hold :
    assert property (holding[k] |=> dl_ant_m_tvalid[k] && $stable(
        dl_ant_m_tdata[LANE_W*k+:LANE_W]
    ) && $stable(
        dl_ant_m_tlast[k]
    ) && $stable(
        dl_ant_m_tid[2*k+:2]
    ) && $stable(
        dl_ant_m_tuser[TUSER_W*k+:TUSER_W]
    ));
    a_lane_waits_for_others :
    assert property (!dl_ant_m_tvalid[k] && (|holding) |=> !dl_ant_m_tvalid[k]);
    a_lane_sidebands_agree :
    assert property (dl_ant_m_tvalid[k] |-> dl_ant_m_tlast[k] == dl_ant_m_tlast[0] &&
                     dl_ant_m_tid[2*k+:2] == dl_ant_m_tid[1:0] &&
                     dl_ant_m_tuser[TUSER_W*k+:TUSER_W] == dl_ant_m_tuser[TUSER_W-1:0]);
  end

  // FIFO BOUNDS
  a_stored_range :
  assert property (stored <= CW'(DEPTH));
  a_no_write_when_full :
  assert property (CW'(stored) + CW'(push) <= CW'(DEPTH));
  a_reserved_covered :
  assert property ((CW + 1)'(stored) + (CW + 1)'(reserved) <= (CW + 1)'(DEPTH));
  a_room_value :
  assert property ((CW + 1)'(room) == (CW + 1)'(DEPTH) - (CW + 1)'(stored) - (CW + 1)'(reserved));
  // the scheduler opens a packet only while its last entry has room
  a_open_with_room :
  assert property (|dopen |-> room != '0);

  // REPORT QUEUE AND OPEN PACKETS
  a_report_queue_room :
  assert property (rep_count + 3'(rep_term) + 3'(rep_vec) <= 3'd5);
  for (genvar t = 0; t < TEN; t++) begin : g_ten
    a_two_open_at_most :
    assert property (open_s1[t] && pkt_valid1[t] && !rst_s1[t] |-> term_hit[t] || close_hit[t]);
  end

  // LAYER RING ACCESSES INSIDE THE OWNER'S PARTITION
  function automatic logic in_partition(input logic [LING_AW-1:0] addr, input logic [1:0] ten);
    logic [LING_AW+1:0] base = (LING_AW + 2)'(ling_base[(LING_AW+1)*ten+:(LING_AW+1)]);
    logic [LING_AW+1:0] size = (LING_AW + 2)'(ling_size[(LING_AW+1)*ten+:(LING_AW+1)]);
    return ((LING_AW + 2)'(addr) >= base) && ((LING_AW + 2)'(addr) < base + size);
  endfunction

  a_layer_write_in_partition :
  assert property (lay_we |-> in_partition(lay_waddr, lay_wten));
  a_layer_read_in_partition :
  assert property (lay_re |-> in_partition(lay_raddr, lay_rten));

  // ONE TLAST PER JOB
  // Between a tenant's first entry of a job and its TLAST, every entry of that tenant carries the
  // job id of the first one, and a terminating entry only ends a job that has entries.
  logic [TEN-1:0] mid;
  logic [3:0] mid_jid[TEN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid <= '0;
      for (int t = 0; t < TEN; t++) mid_jid[t] <= '0;
    end else begin
      if (term_we) mid[term_tid] <= 1'b0;
      if (vec_we) begin
        mid[vec_tid] <= !vec_last;
        mid_jid[vec_tid] <= vec_meta[JID_LSB+:4];
      end
    end
  end

  a_term_ends_a_job :
  assert property (term_we |-> mid[term_tid]);
  a_job_entries_contiguous :
  assert property (vec_we && mid[vec_tid] && !(term_we && term_tid == vec_tid) |->
                   vec_meta[JID_LSB+:4] == mid_jid[vec_tid]);

endmodule

bind mtr_io mtr_io_dl_chk #(
    .TEN(TEN),
    .LANES(LANES),
    .LANE_W(LANE_W),
    .TUSER_W(DL_TUSER_W),
    .DEPTH(DLQ_DEPTH),
    .CW(DLQ_AW + 1),
    .RES_W(RES_W),
    .OPM_W(OPM_W),
    .JID_LSB(OPM_JID_LSB),
    .LING_AW(LING_AW)
) u_mtr_io_dl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dl_ant_m_tdata (dl_ant_m_tdata),
    .dl_ant_m_tvalid(dl_ant_m_tvalid),
    .dl_ant_m_tready(dl_ant_m_tready),
    .dl_ant_m_tlast (dl_ant_m_tlast),
    .dl_ant_m_tid   (dl_ant_m_tid),
    .dl_ant_m_tuser (dl_ant_m_tuser),
    .stored         (dl_stored),
    .reserved       (dl_reserved),
    .room           (io_sch_dlq_room),
    .dopen          (sch_io_dopen),
    .push           (u_dlq.push),
    .term_we        (dl_term_we),
    .term_tid       (dl_term_tid),
    .vec_we         (dl_vec_we),
    .vec_tid        (dl_vec_tid),
    .vec_last       (dl_vec_last),
    .vec_meta       (u_dlpkt.meta_s1),
    .rep_count      (u_dlpkt.rep_count),
    .rep_term       (u_dlpkt.rep_term),
    .rep_vec        (u_dlpkt.rep_vec),
    .pkt_valid0     (u_dlpkt.pkt_valid0),
    .pkt_valid1     (u_dlpkt.pkt_valid1),
    .open_s1        (u_dlpkt.open_s1),
    .term_hit       (u_dlpkt.term_hit),
    .close_hit      (u_dlpkt.vec_hit & {TEN{u_dlpkt.vec_lastj}}),
    .rst_s1         (u_dlpkt.rst_s1),
    .lay_we         (u_lay_ingress.ram_we),
    .lay_waddr      (u_lay_ingress.ram_waddr),
    .lay_wten       (lay_tid_s1),
    .lay_re         (sch_io_lrd_valid),
    .lay_raddr      (u_lay_ingress.ram_raddr),
    .lay_rten       (sch_io_lrd_tenant),
    .ling_base      (csr_host_ling_base),
    .ling_size      (csr_host_ling_size)
);
