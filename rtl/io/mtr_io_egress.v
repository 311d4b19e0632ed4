// Egress banks, per-tenant beat accounting, credits and the llr_m output.

module mtr_io_egress #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ten_rst,
    ten_idle,
    egr_park,
    hold_ptr,
    egr_base,
    egr_size,
    rate,
    alloc,
    opened,
    wr_en,
    wr_row,
    wr_data,
    commit_ten,
    commit_beats,
    commit_gap,
    commit_tail,
    commit_tail_ten,
    closed_hot,
    closed_ten,
    closed_addr,
    io_sch_egr_room,
    llr_credit,
    llr_m_tdata,
    llr_m_tvalid,
    llr_m_tready,
    llr_m_tlast,
    llr_m_tdest,
    llr_m_tuser,
    busy,
    busy_q
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = LLR_BEAT_W;
  localparam BANK_W = W + 1 + LLR_TUSER_W;   // {status, last, beat}
  localparam CW = EGR_AW + 1;
  localparam PW = EGR_AW + 2;
  localparam ROW_W = EGR_AW - 1;
  localparam CREDIT_W = 16;
  localparam [CREDIT_W:0] CREDIT_MAX = {1'b0, {CREDIT_W{1'b1}}};
  localparam QUEUE_DEPTH = 4;                // covers the two-cycle read at full rate
  localparam QUEUE_AW = 2;
  localparam RATE_W = 8;
  localparam [QUEUE_AW:0] QUEUE_FULL = QUEUE_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [TEN-1:0] ten_rst;
  input wire [TEN-1:0] ten_idle;   // neither enabled nor live
  output wire [TEN-1:0] egr_park;  // idle with every beat read out
  output wire [TEN*CW-1:0] hold_ptr;  // packer write pointer while reset or parked
  // Bit 0 of each partition setting is ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TEN*CW-1:0] egr_base;
  input wire [TEN*CW-1:0] egr_size;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TEN*RATE_W-1:0] rate;  // weights of the egress share

  // FROM THE PACKER
  input wire [TEN*2-1:0] alloc;
  input wire [TEN*2-1:0] opened;
  input wire [1:0] wr_en;
  input wire [2*ROW_W-1:0] wr_row;
  input wire [2*BANK_W-1:0] wr_data;
  input wire [TEN_W-1:0] commit_ten;
  input wire [1:0] commit_beats;
  input wire [TEN-1:0] commit_gap;
  input wire commit_tail;
  input wire [TEN_W-1:0] commit_tail_ten;
  input wire [TEN-1:0] closed_hot;
  input wire [TEN_W-1:0] closed_ten;
  input wire [CW-1:0] closed_addr;

  // ROOM AND CREDITS
  output wire [TEN*CW-1:0] io_sch_egr_room;
  input wire [TEN-1:0] llr_credit;

  // LLR STREAM
  output wire [W-1:0] llr_m_tdata;
  output wire llr_m_tvalid;
  input wire llr_m_tready;
  output wire llr_m_tlast;
  output wire [TID_W-1:0] llr_m_tdest;
  output wire [LLR_TUSER_W-1:0] llr_m_tuser;

  // EGRESS STATE PER TENANT
  output reg [TEN-1:0] busy;  // beats not yet transferred, a packet begun on llr_m, a RESET beat owed
  input wire [TEN-1:0] busy_q;  // busy of the cycle before, packer included

  integer t;
  integer q;
  genvar g;

  // ring pointer plus one, wrapped into [base, base + size)
  function [CW-1:0] ring_next;
    input [CW-1:0] ptr;
    input [CW-1:0] base;
    input [CW-1:0] size;
    reg [PW-1:0] sum;
    reg [PW-1:0] limit;
    begin
      sum   = {1'b0, ptr} + {{(PW - 1) {1'b0}}, 1'b1};
      limit = {1'b0, base} + {1'b0, size};
      ring_next = (sum >= limit) ? base : sum[CW-1:0];
    end
  endfunction

  wire [CW-1:0] base[0:TEN-1];
  wire [CW-1:0] size[0:TEN-1];

  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_part
      assign base[g] = {egr_base[CW*g+1+:CW-1], 1'b0};
      assign size[g] = {egr_size[CW*g+1+:CW-1], 1'b0};
    end
  endgenerate

  // PER-TENANT STATE
  reg [      CW-1:0] used       [0:TEN-1];
  reg [      CW-1:0] ready      [0:TEN-1];
  reg [      CW-1:0] held       [0:TEN-1];
  reg [         1:0] gaps       [0:TEN-1];
  reg [      CW-1:0] rd_ptr     [0:TEN-1];
  reg [CREDIT_W-1:0] credit     [0:TEN-1];
  reg [     TEN-1:0] reset_close;
  reg [     TEN-1:0] mid_packet;
  reg [      CW-1:0] done_beats [0:TEN-1];  // unread beats of closed packets
  reg [      CW-1:0] done_end   [0:TEN-1];  // address after the last closed packet
  reg [     TEN-1:0] done_any;
  reg [     TEN-1:0] kept_any;  // a beat that a soft reset keeps is waiting

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      done_any[t] = (done_beats[t] != {CW{1'b0}});
    end
  end

  // READ QUEUE AND OUTPUT REGISTER
  reg                 s1_valid;
  reg [    TEN_W-1:0] s1_ten;
  reg                 s1_bank;
  reg                 s1_reset_beat;
  reg                 s1_keep;

  reg [   BANK_W-1:0] queue_data [0:QUEUE_DEPTH-1];
  reg [    TEN_W-1:0] queue_ten  [0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_kill;
  reg [QUEUE_DEPTH-1:0] queue_keep;  // beat of a closed packet or a RESET beat
  reg [ QUEUE_AW-1:0] queue_wr;
  reg [ QUEUE_AW-1:0] queue_rd;
  reg [   QUEUE_AW:0] queue_count;

  reg                 out_valid;
  reg [        W-1:0] out_data;
  reg                 out_last;
  reg [LLR_TUSER_W-1:0] out_user;
  reg [    TEN_W-1:0] out_ten;

  // SHARE COUNTERS
  reg [RATE_W-1:0] weight[0:TEN-1];
  reg [RATE_W-1:0] share[0:TEN-1];
  reg [TEN-1:0] owed;

  // SELECTION
  // Tenants with share left go first. When every competing tenant has used its share, the round
  // ends in the same cycle and all competing tenants are candidates.
  reg [TEN-1:0] eligible;
  reg [TEN-1:0] candidate;
  reg round_end;
  reg [TEN_W-1:0] pick;
  reg [TEN_W-1:0] index;
  reg pick_any;
  reg [TEN_W-1:0] select_rr;
  wire space_ok = ({1'b0, queue_count} + {{QUEUE_AW{1'b0}}, s1_valid}) < {1'b0, QUEUE_FULL};

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      eligible[t] = !ten_rst[t] && (credit[t] != {CREDIT_W{1'b0}}) &&
          (reset_close[t] || (ready[t] != {CW{1'b0}})) && space_ok;
      owed[t] = (share[t] != {RATE_W{1'b0}});
    end
    round_end = (|eligible) && !(|(eligible & owed));
    candidate = round_end ? eligible : (eligible & owed);
    pick = {TEN_W{1'b0}};
    pick_any = 1'b0;
    for (t = TEN; t >= 1; t = t - 1) begin
      index = select_rr + t[TEN_W-1:0];
      if (candidate[index]) begin
        pick     = index;
        pick_any = 1'b1;
      end
    end
  end

  wire select_reset = pick_any && reset_close[pick];
  wire select_ram = pick_any && !reset_close[pick];
  // A beat address is below EGR_DEPTH, so its top bit is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CW-1:0] read_addr = rd_ptr[pick];
  /* verilator lint_on UNUSEDSIGNAL */

  // BANKS
  wire [BANK_W-1:0] bank_rdata[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      mtr_sram_1r1w #(
          .DEPTH(EGR_DEPTH / 2),
          .WIDTH(BANK_W)
      ) u_bank (
          .clk  (clk),
          .we   (wr_en[g]),
          .waddr(wr_row[ROW_W*g+:ROW_W]),
          .wdata(wr_data[BANK_W*g+:BANK_W]),
          .re   (select_ram && (read_addr[0] == g)),
          .raddr(read_addr[EGR_AW-1:1]),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  // READ STAGE
  wire [BANK_W-1:0] s1_word = s1_reset_beat ? {ST_RESET, 1'b1, {W{1'b0}}} : bank_rdata[s1_bank];
  wire queue_push = s1_valid;
  wire queue_head = (queue_count != {(QUEUE_AW + 1) {1'b0}});
  wire [TEN_W-1:0] head_ten = queue_ten[queue_rd];
  // The keep bit is folded into the decoded head tenant, so the soft reset reaches the output
  // register through no more gates than the tenant select alone.
  reg [TEN-1:0] head_killable;

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      head_killable[t] = (head_ten == t[TEN_W-1:0]) && !queue_keep[queue_rd];
    end
  end

  wire head_kill = queue_kill[queue_rd] || (|(ten_rst & head_killable));
  wire queue_pop = queue_head && (head_kill || !out_valid || llr_m_tready);
  wire out_load = queue_pop && !head_kill;
  wire [BANK_W-1:0] head_word = queue_data[queue_rd];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid      <= 1'b0;
      s1_ten        <= {TEN_W{1'b0}};
      s1_bank       <= 1'b0;
      s1_reset_beat <= 1'b0;
      s1_keep       <= 1'b0;
      select_rr     <= {TEN_W{1'b0}};
      queue_kill    <= {QUEUE_DEPTH{1'b0}};
      queue_keep    <= {QUEUE_DEPTH{1'b0}};
      queue_wr      <= {QUEUE_AW{1'b0}};
      queue_rd      <= {QUEUE_AW{1'b0}};
      queue_count   <= {(QUEUE_AW + 1) {1'b0}};
      out_valid     <= 1'b0;
      out_last      <= 1'b0;
      out_user      <= {LLR_TUSER_W{1'b0}};
      out_ten       <= {TEN_W{1'b0}};
      for (t = 0; t < QUEUE_DEPTH; t = t + 1) begin
        queue_ten[t] <= {TEN_W{1'b0}};
      end
    end else begin
      s1_valid      <= pick_any;
      s1_ten        <= pick;
      s1_bank       <= read_addr[0];
      s1_reset_beat <= select_reset;
      s1_keep       <= select_reset || done_any[pick] || closed_hot[pick];
      if (pick_any) begin
        select_rr <= pick;
      end

      // queue, a soft reset kills the beats of packets not yet closed
      for (t = 0; t < QUEUE_DEPTH; t = t + 1) begin
        queue_kill[t] <= queue_kill[t] || (ten_rst[queue_ten[t]] && !queue_keep[t]);
        queue_keep[t] <= queue_keep[t] || closed_hot[queue_ten[t]];
      end
      if (queue_push) begin
        queue_ten[queue_wr]  <= s1_ten;
        queue_kill[queue_wr] <= ten_rst[s1_ten] && !s1_keep;
        queue_keep[queue_wr] <= s1_keep || closed_hot[s1_ten];
        queue_wr             <= queue_wr + 1'b1;
      end
      if (queue_pop) begin
        queue_rd <= queue_rd + 1'b1;
      end
      queue_count <= queue_count + {{QUEUE_AW{1'b0}}, queue_push} -
          {{QUEUE_AW{1'b0}}, queue_pop};

      // output register, held until TREADY
      if (out_load) begin
        out_valid <= 1'b1;
        out_last  <= head_word[W];
        out_user  <= head_word[W+1+:LLR_TUSER_W];
        out_ten   <= head_ten;
      end else if (llr_m_tready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_data[queue_wr] <= s1_word;
    end
    if (out_load) begin
      out_data <= head_word[W-1:0];
    end
  end

  assign llr_m_tvalid = out_valid;
  assign llr_m_tdata  = out_data;
  assign llr_m_tlast  = out_last;
  assign llr_m_tuser  = out_user;
  assign llr_m_tdest  = out_ten;

  // KEPT BEATS
  // A close report names the last beat of its packet. Every beat of the tenant from the read
  // pointer up to that one belongs to a closed packet and survives a soft reset.
  reg [QUEUE_DEPTH-1:0] queue_valid;
  reg [QUEUE_AW-1:0] queue_offset;
  wire [CW-1:0] closed_rd = rd_ptr[closed_ten];
  wire [CW-1:0] closed_size = size[closed_ten];
  wire [CW-1:0] closed_span = (closed_addr >= closed_rd) ? closed_addr - closed_rd :
      closed_addr + closed_size - closed_rd;

  always @(*) begin
    for (t = 0; t < QUEUE_DEPTH; t = t + 1) begin
      queue_offset   = t[QUEUE_AW-1:0] - queue_rd;
      queue_valid[t] = ({1'b0, queue_offset} < queue_count);
    end
    for (t = 0; t < TEN; t = t + 1) begin
      kept_any[t] = done_any[t] || (s1_valid && s1_keep && (s1_ten == t[TEN_W-1:0]));
      for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
        if (queue_valid[q] && queue_keep[q] && !queue_kill[q] &&
            (queue_ten[q] == t[TEN_W-1:0])) begin
          kept_any[t] = 1'b1;
        end
      end
    end
  end

  // BUSY
  // A presented beat that transfers in this cycle no longer counts, so that the registered copy
  // falls in the cycle after the last beat of the tenant has left.
  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      busy[t] = (used[t] != {CW{1'b0}}) || (s1_valid && (s1_ten == t[TEN_W-1:0])) ||
          (out_valid && !llr_m_tready && (out_ten == t[TEN_W-1:0])) || reset_close[t] ||
          mid_packet[t];
      for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
        if (queue_valid[q] && !queue_kill[q] && (queue_ten[q] == t[TEN_W-1:0])) begin
          busy[t] = 1'b1;
        end
      end
    end
  end

  // ACCOUNTING
  reg [TEN-1:0] take;
  reg [TEN-1:0] take_ram;
  reg [TEN-1:0] tail_write;
  reg [      1:0] new_beats  [0:TEN-1];
  reg [      1:0] gaps_left  [0:TEN-1];
  reg [CREDIT_W+1:0] credit_sum[0:TEN-1];

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      take[t] = pick_any && (pick == t[TEN_W-1:0]);
      take_ram[t] = select_ram && (pick == t[TEN_W-1:0]);

      // credits survive a soft reset, and a discarded beat returns its credit
      credit_sum[t] = {2'b00, credit[t]} + {{(CREDIT_W + 1) {1'b0}}, llr_credit[t]} +
          {{(CREDIT_W + 1) {1'b0}}, queue_pop && head_kill && (head_ten == t[TEN_W-1:0])} -
          {{(CREDIT_W + 1) {1'b0}}, take[t]};

      tail_write[t] = commit_tail && (commit_tail_ten == t[TEN_W-1:0]);
      new_beats[t] = (commit_ten == t[TEN_W-1:0]) ? commit_beats : 2'd0;
      gaps_left[t] = gaps[t] - {1'b0, tail_write[t]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_close <= {TEN{1'b0}};
      mid_packet  <= {TEN{1'b0}};
      for (t = 0; t < TEN; t = t + 1) begin
        used[t]       <= {CW{1'b0}};
        ready[t]      <= {CW{1'b0}};
        held[t]       <= {CW{1'b0}};
        gaps[t]       <= 2'd0;
        rd_ptr[t]     <= {CW{1'b0}};
        done_beats[t] <= {CW{1'b0}};
        done_end[t]   <= {CW{1'b0}};
        credit[t]     <= {CREDIT_W{1'b0}};
        share[t]      <= {RATE_W{1'b0}};
        weight[t]     <= {{(RATE_W - 1) {1'b0}}, 1'b1};
      end
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        credit[t] <= (credit_sum[t] > {1'b0, CREDIT_MAX}) ? CREDIT_MAX[CREDIT_W-1:0] :
            credit_sum[t][CREDIT_W-1:0];

        // A round end refills every counter, the chosen beat takes one. An idle tenant keeps its
        // counter while its last beats wait, so that they leave at its weight.
        if (ten_rst[t] || (ten_idle[t] && !busy_q[t])) begin
          share[t] <= {RATE_W{1'b0}};
        end else if (round_end) begin
          share[t] <= weight[t] - {{(RATE_W - 1) {1'b0}}, take[t]};
        end else begin
          share[t] <= share[t] - {{(RATE_W - 1) {1'b0}}, take[t]};
        end
        weight[t] <= (rate[RATE_W*t+:RATE_W] == {RATE_W{1'b0}}) ? {{(RATE_W - 1) {1'b0}}, 1'b1} :
            rate[RATE_W*t+:RATE_W];

        if (out_load && (head_ten == t[TEN_W-1:0])) begin
          mid_packet[t] <= !head_word[W];
        end

        // A soft reset keeps the closed packets at the front of the ring and drops the rest. A
        // packet cut on llr_m is owed a RESET beat unless a kept beat continues it.
        if (ten_rst[t]) begin
          reset_close[t] <= reset_close[t] || (mid_packet[t] && !kept_any[t]);
          used[t]        <= done_beats[t];
          ready[t]       <= done_beats[t];
          held[t]        <= {CW{1'b0}};
          gaps[t]        <= 2'd0;
          if (!done_any[t]) begin
            rd_ptr[t] <= base[t];
          end
        end else begin
          if (select_reset && take[t]) begin
            reset_close[t] <= 1'b0;
          end

          // closed packets
          if (closed_hot[t]) begin
            done_beats[t] <= closed_span + {{(CW - 1) {1'b0}}, 1'b1} -
                {{(CW - 1) {1'b0}}, take_ram[t]};
            done_end[t]   <= ring_next(closed_addr, base[t], size[t]);
          end else if (take_ram[t] && done_any[t]) begin
            done_beats[t] <= done_beats[t] - {{(CW - 1) {1'b0}}, 1'b1};
          end

          // Beats behind a last beat that is not yet written stay held until it lands.
          ready[t] <= ready[t] + (tail_write[t] ? held[t] + 1'b1 : {CW{1'b0}}) +
              ((gaps_left[t] == 2'd0) ? {{(CW - 2) {1'b0}}, new_beats[t]} : {CW{1'b0}}) -
              {{(CW - 1) {1'b0}}, take_ram[t]};
          held[t] <= (tail_write[t] ? {CW{1'b0}} : held[t]) +
              ((gaps_left[t] != 2'd0) ? {{(CW - 2) {1'b0}}, new_beats[t]} : {CW{1'b0}});
          gaps[t] <= gaps_left[t] + {1'b0, commit_gap[t]};

          used[t] <= used[t] + {{(CW - 2) {1'b0}}, alloc[2*t+:2]} -
              {{(CW - 1) {1'b0}}, take_ram[t]};
          if (take_ram[t]) begin
            rd_ptr[t] <= ring_next(rd_ptr[t], base[t], size[t]);
          end else if (egr_park[t]) begin
            rd_ptr[t] <= base[t];
          end
        end
      end
    end
  end

  // PARKING
  // A tenant that is neither enabled nor live can still have beats waiting, and the host page
  // keeps its partition locked until they have left. Its read pointer and the packer's write
  // pointer return to the partition base once the last one has been chosen. After a soft reset the
  // packer writes on behind the kept packets.
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_park
      assign egr_park[g] = ten_idle[g] && (used[g] == {CW{1'b0}});
      assign hold_ptr[CW*g+:CW] = done_any[g] ? done_end[g] : base[g];
    end
  endgenerate

  // ROOM
  // The room uses a registered copy of the partition size to keep the host page off the
  // scheduler port. The size changes only while the tenant is not counted, and the scheduler uses
  // the room of counted tenants only.
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_room
      reg [CW-1:0] room_size;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          room_size <= {CW{1'b0}};
        end else begin
          room_size <= size[g];
        end
      end

      wire [CW:0] taken = {1'b0, used[g]} + {{(CW - 1) {1'b0}}, opened[2*g+:2]};
      assign io_sch_egr_room[CW*g+:CW] = ({1'b0, room_size} > taken) ?
          room_size - taken[CW-1:0] : {CW{1'b0}};
    end
  endgenerate

endmodule
