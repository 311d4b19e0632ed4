// Per-tenant LLR packers, packet open and close, and the two-bank egress write port.

module mtr_io_pack #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ten_rst,
    hold_ptr,
    egr_base,
    egr_size,
    dm_io_valid,
    dm_io_meta,
    dm_io_llr,
    sch_io_open,
    sch_io_open_jid,
    sch_io_term_valid,
    sch_io_term_tenant,
    sch_io_term_jid,
    sch_io_term_status,
    io_sch_closed_valid,
    io_sch_closed_tenant,
    io_sch_closed_jid,
    io_sch_closed_status,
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
    busy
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
  localparam FILL_W = $clog2(W);
  localparam TOT_W = FILL_W + 2;
  localparam NBITS_W = $clog2(LLR_VEC_W + 1);
  localparam WIN_W = W * 5 / 2;              // partial beat plus a 1.5-beat vector
  localparam LLR_SLOTS = LAY * 8;

  input wire clk;
  input wire rst_n;
  input wire [TEN-1:0] ten_rst;
  input wire [TEN*CW-1:0] hold_ptr;  // write pointer while held
  // Bit 0 of each partition setting is ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TEN*CW-1:0] egr_base;
  input wire [TEN*CW-1:0] egr_size;
  /* verilator lint_on UNUSEDSIGNAL */

  // LLR VECTORS
  input wire dm_io_valid;
  input wire [OPM_W-1:0] dm_io_meta;
  input wire [LLR_VEC_W-1:0] dm_io_llr;

  // PACKETS
  input wire [TEN-1:0] sch_io_open;
  input wire [TEN*4-1:0] sch_io_open_jid;
  input wire sch_io_term_valid;
  input wire [TEN_W-1:0] sch_io_term_tenant;
  input wire [3:0] sch_io_term_jid;
  input wire [3:0] sch_io_term_status;
  output wire io_sch_closed_valid;
  output wire [TEN_W-1:0] io_sch_closed_tenant;
  output wire [3:0] io_sch_closed_jid;
  output wire [3:0] io_sch_closed_status;

  // EGRESS ACCOUNTING
  output reg [TEN*2-1:0] alloc;
  output wire [TEN*2-1:0] opened;

  // BANK WRITES, BANK B IN SLICE B
  output reg [1:0] wr_en;
  output reg [2*ROW_W-1:0] wr_row;
  output reg [2*BANK_W-1:0] wr_data;

  // COMMIT EVENTS, SAME CYCLE AS THE BANK WRITES
  output reg [TEN_W-1:0] commit_ten;
  output reg [1:0] commit_beats;
  output reg [TEN-1:0] commit_gap;
  output reg commit_tail;
  output reg [TEN_W-1:0] commit_tail_ten;

  // CLOSE REPORTS TO THE EGRESS
  output wire [TEN-1:0] closed_hot;  // before the reset gate
  output wire [TEN_W-1:0] closed_ten;
  output wire [CW-1:0] closed_addr;  // last beat of the packet

  // PACKER STATE PER TENANT
  output reg [TEN-1:0] busy;  // an open or opening packet, a beat being assigned, a last beat

  integer t;

  // ring pointer plus k, wrapped into [base, base + size)
  function [CW-1:0] ring_add;
    input [CW-1:0] ptr;
    input [1:0] k;
    input [CW-1:0] base;
    input [CW-1:0] size;
    reg [PW-1:0] sum;
    reg [PW-1:0] limit;
    begin
      sum   = {1'b0, ptr} + {{(PW - 2) {1'b0}}, k};
      limit = {1'b0, base} + {1'b0, size};
      if (sum >= limit) begin
        ring_add = sum[CW-1:0] - size;
      end else begin
        ring_add = sum[CW-1:0];
      end
    end
  endfunction

  // Bit 0 of the egress base and size is ignored so beats alternate banks.
  wire [CW-1:0] base[0:TEN-1];
  wire [CW-1:0] size[0:TEN-1];

  genvar g;
  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_part
      assign base[g] = {egr_base[CW*g+1+:CW-1], 1'b0};
      assign size[g] = {egr_size[CW*g+1+:CW-1], 1'b0};
    end
  endgenerate

  // INPUT STAGE
  wire [      LAY_W-1:0] in_layers = dm_io_meta[OPM_LAY_LSB+:LAY_W];
  wire [            1:0] in_mod = dm_io_meta[OPM_MOD_LSB+:2];
  reg  [  LLR_CNT_W-1:0] in_count;
  wire [    NBITS_W-1:0] in_bits;
  reg  [  LLR_VEC_W-1:0] in_mask;

  always @(*) begin
    case (in_mod)
      MOD_QPSK:   in_count = {{(LLR_CNT_W - LAY_W) {1'b0}}, in_layers} << 1;
      MOD_QAM16:  in_count = {{(LLR_CNT_W - LAY_W) {1'b0}}, in_layers} << 2;
      MOD_QAM64:
      in_count = ({{(LLR_CNT_W - LAY_W) {1'b0}}, in_layers} << 2) +
          ({{(LLR_CNT_W - LAY_W) {1'b0}}, in_layers} << 1);
      default:    in_count = {{(LLR_CNT_W - LAY_W) {1'b0}}, in_layers} << 3;
    endcase
    for (t = 0; t < LLR_SLOTS; t = t + 1) begin
      in_mask[LLR_W*t+:LLR_W] = (t < in_count) ? {LLR_W{1'b1}} : {LLR_W{1'b0}};
    end
  end

  assign in_bits = ({{(NBITS_W - LLR_CNT_W) {1'b0}}, in_count} << 2) +
      ({{(NBITS_W - LLR_CNT_W) {1'b0}}, in_count} << 1);

  reg                 vec_p1;
  reg [          1:0] ten_p1;
  reg [          3:0] jid_p1;
  reg                 lastj_p1;
  reg [  NBITS_W-1:0] bits_p1;
  reg [LLR_VEC_W-1:0] llr_p1;
  reg [      TEN-1:0] open_p1;
  reg [    TEN*4-1:0] open_jid_p1;
  reg                 term_p1;
  reg [    TEN_W-1:0] term_ten_p1;
  reg [          3:0] term_jid_p1;
  reg [          3:0] term_status_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_p1         <= 1'b0;
      ten_p1         <= 2'd0;
      jid_p1         <= 4'd0;
      lastj_p1       <= 1'b0;
      bits_p1        <= {NBITS_W{1'b0}};
      open_p1        <= {TEN{1'b0}};
      open_jid_p1    <= {TEN * 4{1'b0}};
      term_p1        <= 1'b0;
      term_ten_p1    <= {TEN_W{1'b0}};
      term_jid_p1    <= 4'd0;
      term_status_p1 <= 4'd0;
    end else begin
      vec_p1         <= dm_io_valid;
      ten_p1         <= dm_io_meta[OPM_TEN_LSB+:2];
      jid_p1         <= dm_io_meta[OPM_JID_LSB+:4];
      lastj_p1       <= dm_io_meta[OPM_LASTJ_BIT];
      bits_p1        <= in_bits;
      open_p1        <= sch_io_open;
      open_jid_p1    <= sch_io_open_jid;
      term_p1        <= sch_io_term_valid;
      term_ten_p1    <= sch_io_term_tenant;
      term_jid_p1    <= sch_io_term_jid;
      term_status_p1 <= sch_io_term_status;
    end
  end

  always @(posedge clk) begin
    llr_p1 <= dm_io_llr & in_mask;
  end

  // PACKET QUEUE, FILL AND WRITE POINTERS
  reg [       1:0] open_count[0:TEN-1];
  reg [       3:0] open_jid0 [0:TEN-1];
  reg [       3:0] open_jid1 [0:TEN-1];
  reg [FILL_W-1:0] fill      [0:TEN-1];
  reg [    CW-1:0] wr_ptr    [0:TEN-1];

  wire ten_ok_p1 = ({30'd0, ten_p1} < TEN);
    wire [TEN_W-1:0] vec_ten = ten_p1[TEN_W-1:0];
  wire [TEN_W-1:0] term_ten = term_ten_p1;

  wire term_hit = term_p1 && !ten_rst[term_ten] &&
      (open_count[term_ten] != 2'd0) && (term_jid_p1 == open_jid0[term_ten]);
  wire vec_acc = vec_p1 && ten_ok_p1 && !ten_rst[vec_ten] && (open_count[vec_ten] != 2'd0) &&
      (jid_p1 == open_jid0[vec_ten]) && !(term_hit && (term_ten == vec_ten));

  wire [ TOT_W-1:0] total = {2'b00, fill[vec_ten]} + {{(TOT_W - NBITS_W) {1'b0}}, bits_p1};
  wire [       1:0] full_beats = total[FILL_W+:2];
  wire [FILL_W-1:0] rest = total[FILL_W-1:0];
  wire              vec_close = vec_acc && lastj_p1;
  wire              vec_aligned = vec_close && (rest == {FILL_W{1'b0}});
  wire              vec_slot = vec_close && !vec_aligned;
  wire [       1:0] vec_advance = full_beats + {1'b0, vec_slot};

  wire [CW-1:0] addr0 = wr_ptr[vec_ten];
  wire [CW-1:0] addr1 = ring_add(addr0, 2'd1, base[vec_ten], size[vec_ten]);
  wire [CW-1:0] addr2 = ring_add(addr0, 2'd2, base[vec_ten], size[vec_ten]);
  wire [CW-1:0] vec_tail_addr = (full_beats == 2'd0) ? addr0 : (full_beats == 2'd1) ? addr1 : addr2;
  wire [CW-1:0] term_tail_addr = wr_ptr[term_ten];

  // packet queue after this cycle's close, then open
  reg [TEN-1:0] close_pop;
  reg [    1:0] count_after_pop [0:TEN-1];
  reg [    1:0] count_next      [0:TEN-1];
  reg [    3:0] jid0_next       [0:TEN-1];
  reg [    3:0] jid1_next       [0:TEN-1];

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      close_pop[t] = (vec_close && (vec_ten == t[TEN_W-1:0])) ||
          (term_hit && (term_ten == t[TEN_W-1:0]));
      count_after_pop[t] = open_count[t] - {1'b0, close_pop[t]};
      count_next[t] = count_after_pop[t];
      jid0_next[t] = close_pop[t] ? open_jid1[t] : open_jid0[t];
      jid1_next[t] = open_jid1[t];
      if (open_p1[t] && (count_after_pop[t] != 2'd2)) begin
        count_next[t] = count_after_pop[t] + 2'd1;
        if (count_after_pop[t] == 2'd0) begin
          jid0_next[t] = open_jid_p1[4*t+:4];
        end else begin
          jid1_next[t] = open_jid_p1[4*t+:4];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc <= {TEN * 2{1'b0}};
      for (t = 0; t < TEN; t = t + 1) begin
        open_count[t] <= 2'd0;
        open_jid0[t]  <= 4'd0;
        open_jid1[t]  <= 4'd0;
        fill[t]       <= {FILL_W{1'b0}};
        wr_ptr[t]     <= {CW{1'b0}};
      end
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        alloc[2*t+:2] <= 2'd0;
        if (ten_rst[t]) begin
          open_count[t] <= 2'd0;
          fill[t]       <= {FILL_W{1'b0}};
          wr_ptr[t]     <= hold_ptr[CW*t+:CW];
        end else begin
          open_count[t] <= count_next[t];
          open_jid0[t]  <= jid0_next[t];
          open_jid1[t]  <= jid1_next[t];

          // beat addresses
          if (vec_acc && (vec_ten == t[TEN_W-1:0])) begin
            fill[t]       <= vec_close ? {FILL_W{1'b0}} : rest;
            wr_ptr[t]     <= ring_add(addr0, vec_advance, base[t], size[t]);
            alloc[2*t+:2] <= vec_advance;
          end else if (term_hit && (term_ten == t[TEN_W-1:0])) begin
            fill[t]       <= {FILL_W{1'b0}};
            wr_ptr[t]     <= ring_add(term_tail_addr, 2'd1, base[t], size[t]);
            alloc[2*t+:2] <= 2'd1;
          end
        end
      end
    end
  end

  generate
    for (g = 0; g < TEN; g = g + 1) begin : g_opened
      assign opened[2*g+:2] = open_count[g];
    end
  endgenerate

  // MERGE STAGE REGISTERS
  reg                 vec_p2;
  reg [    TEN_W-1:0] ten_p2;
  reg [          3:0] jid_p2;
  reg [LLR_VEC_W-1:0] llr_p2;
  reg [   FILL_W-1:0] fill_p2;
  reg [          1:0] beats_p2;
  reg                 slot_p2;
  reg                 aligned_p2;
  reg [       CW-1:0] addr0_p2;
  reg [       CW-1:0] addr1_p2;
  reg [       CW-1:0] tail_addr_p2;
  reg                 term_p2;
  reg [    TEN_W-1:0] term_ten_p2;
  reg [          3:0] term_jid_p2;
  reg [          3:0] term_status_p2;
  reg [       CW-1:0] term_addr_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_p2         <= 1'b0;
      ten_p2         <= {TEN_W{1'b0}};
      jid_p2         <= 4'd0;
      fill_p2        <= {FILL_W{1'b0}};
      beats_p2       <= 2'd0;
      slot_p2        <= 1'b0;
      aligned_p2     <= 1'b0;
      addr0_p2       <= {CW{1'b0}};
      addr1_p2       <= {CW{1'b0}};
      tail_addr_p2   <= {CW{1'b0}};
      term_p2        <= 1'b0;
      term_ten_p2    <= {TEN_W{1'b0}};
      term_jid_p2    <= 4'd0;
      term_status_p2 <= 4'd0;
      term_addr_p2   <= {CW{1'b0}};
    end else begin
      vec_p2         <= vec_acc;
      ten_p2         <= vec_ten;
      jid_p2         <= jid_p1;
      fill_p2        <= fill[vec_ten];
      beats_p2       <= full_beats;
      slot_p2        <= vec_slot;
      aligned_p2     <= vec_aligned;
      addr0_p2       <= addr0;
      addr1_p2       <= addr1;
      tail_addr_p2   <= vec_tail_addr;
      term_p2        <= term_hit;
      term_ten_p2    <= term_ten;
      term_jid_p2    <= term_jid_p1;
      term_status_p2 <= term_status_p1;
      term_addr_p2   <= term_tail_addr;
    end
  end

  always @(posedge clk) begin
    llr_p2 <= llr_p1;
  end

  // MERGE
  reg  [     W-1:0] partial     [0:TEN-1];
  reg  [   TEN-1:0] closing;
  reg  [    CW-1:0] closing_addr[0:TEN-1];
  reg  [       3:0] closing_jid [0:TEN-1];
  reg  [       3:0] closing_status[0:TEN-1];
  reg  [   TEN-1:0] tail_valid;
  reg  [     W-1:0] tail_data   [0:TEN-1];
  reg  [    CW-1:0] tail_addr   [0:TEN-1];
  reg  [       3:0] tail_jid    [0:TEN-1];
  reg  [       3:0] tail_status [0:TEN-1];

  wire              vec_live = vec_p2 && !ten_rst[ten_p2];
  wire              term_live = term_p2 && !ten_rst[term_ten_p2];

  wire [ WIN_W-1:0] window = ({{(WIN_W - LLR_VEC_W) {1'b0}}, llr_p2} << fill_p2) |
      {{(WIN_W - W) {1'b0}}, partial[ten_p2]};
  wire [     W-1:0] beat0 = window[W-1:0];
  wire [     W-1:0] beat1 = window[2*W-1:W];
  wire [     W-1:0] beat2 = {{(3 * W - WIN_W) {1'b0}}, window[WIN_W-1:2*W]};
  wire [     W-1:0] remainder = (beats_p2 == 2'd0) ? beat0 : (beats_p2 == 2'd1) ? beat1 : beat2;

  // banks taken by the vector
  wire              use_first = vec_live && (beats_p2 != 2'd0);
  wire              use_second = vec_live && (beats_p2 == 2'd2);
  wire [       1:0] bank_busy;

  assign bank_busy[0] = (use_first && !addr0_p2[0]) || (use_second && !addr1_p2[0]);
  assign bank_busy[1] = (use_first && addr0_p2[0]) || (use_second && addr1_p2[0]);

  // LAST BEAT WRITES
  // An aligned close reports in this cycle, so no waiting last beat is written with it.
  reg  [   TEN-1:0] tail_request;
  reg  [   TEN-1:0] tail_grant;
  reg  [ TEN_W-1:0] tail_pick;
  reg               tail_any;
  reg  [ TEN_W-1:0] tail_rr;
  reg  [ TEN_W-1:0] index;

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      tail_request[t] = tail_valid[t] && !ten_rst[t] && !bank_busy[tail_addr[t][0]] &&
          !(vec_live && aligned_p2);
    end
    tail_grant = {TEN{1'b0}};
    tail_pick  = {TEN_W{1'b0}};
    tail_any   = 1'b0;
    for (t = TEN; t >= 1; t = t - 1) begin
      index = tail_rr + t[TEN_W-1:0];
      if (tail_request[index]) begin
        tail_pick = index;
        tail_any  = 1'b1;
      end
    end
    if (tail_any) begin
      tail_grant[tail_pick] = 1'b1;
    end
  end

  // CLOSES INTO THE LAST-BEAT REGISTERS
  reg [TEN-1:0] close_now;
  reg [  W-1:0] close_data  [0:TEN-1];
  reg [ CW-1:0] close_addr  [0:TEN-1];
  reg [    3:0] close_jid   [0:TEN-1];
  reg [    3:0] close_status[0:TEN-1];

  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      close_now[t]    = 1'b0;
      close_data[t]   = partial[t];
      close_addr[t]   = term_addr_p2;
      close_jid[t]    = term_jid_p2;
      close_status[t] = term_status_p2;
      if (vec_live && slot_p2 && (ten_p2 == t[TEN_W-1:0])) begin
        close_now[t]    = 1'b1;
        close_data[t]   = remainder;
        close_addr[t]   = tail_addr_p2;
        close_jid[t]    = jid_p2;
        close_status[t] = ST_OK;
      end else if (term_live && (term_ten_p2 == t[TEN_W-1:0])) begin
        close_now[t] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing    <= {TEN{1'b0}};
      tail_valid <= {TEN{1'b0}};
      tail_rr    <= {TEN_W{1'b0}};
      for (t = 0; t < TEN; t = t + 1) begin
        partial[t]        <= {W{1'b0}};
        closing_addr[t]   <= {CW{1'b0}};
        closing_jid[t]    <= 4'd0;
        closing_status[t] <= 4'd0;
        tail_data[t]      <= {W{1'b0}};
        tail_addr[t]      <= {CW{1'b0}};
        tail_jid[t]       <= 4'd0;
        tail_status[t]    <= 4'd0;
      end
    end else begin
      if (tail_any) begin
        tail_rr <= tail_pick;
      end
      for (t = 0; t < TEN; t = t + 1) begin
        if (ten_rst[t]) begin
          partial[t]    <= {W{1'b0}};
          closing[t]    <= 1'b0;
          tail_valid[t] <= 1'b0;
        end else if (close_now[t]) begin
          if (!tail_valid[t] || tail_grant[t]) begin
            partial[t]     <= {W{1'b0}};
            tail_valid[t]  <= 1'b1;
            tail_data[t]   <= close_data[t];
            tail_addr[t]   <= close_addr[t];
            tail_jid[t]    <= close_jid[t];
            tail_status[t] <= close_status[t];
          end else begin
            partial[t]        <= close_data[t];
            closing[t]        <= 1'b1;
            closing_addr[t]   <= close_addr[t];
            closing_jid[t]    <= close_jid[t];
            closing_status[t] <= close_status[t];
          end
        end else if (closing[t] && (!tail_valid[t] || tail_grant[t])) begin
          partial[t]     <= {W{1'b0}};
          closing[t]     <= 1'b0;
          tail_valid[t]  <= 1'b1;
          tail_data[t]   <= partial[t];
          tail_addr[t]   <= closing_addr[t];
          tail_jid[t]    <= closing_jid[t];
          tail_status[t] <= closing_status[t];
        end else begin
          if (tail_grant[t]) begin
            tail_valid[t] <= 1'b0;
          end
          if (vec_live && (ten_p2 == t[TEN_W-1:0])) begin
            partial[t] <= remainder;
          end
        end
      end
    end
  end

  // BANK WRITES AND COMMIT EVENTS
  reg [     1:0] bank_en;
  reg [ROW_W-1:0] bank_row [0:1];
  reg [BANK_W-1:0] bank_data[0:1];
  reg [BANK_W-1:0] first_word;
  reg [BANK_W-1:0] second_word;
  reg [BANK_W-1:0] tail_word;

  always @(*) begin
    first_word = {ST_OK, aligned_p2 && (beats_p2 == 2'd1), beat0};
    second_word = {ST_OK, aligned_p2, beat1};
    tail_word = {tail_status[tail_pick], 1'b1, tail_data[tail_pick]};
    bank_en = 2'b00;
    bank_row[0] = {ROW_W{1'b0}};
    bank_row[1] = {ROW_W{1'b0}};
    bank_data[0] = first_word;
    bank_data[1] = second_word;
    if (use_first) begin
      bank_en[addr0_p2[0]]   = 1'b1;
      bank_row[addr0_p2[0]]  = addr0_p2[EGR_AW-1:1];
      bank_data[addr0_p2[0]] = first_word;
    end
    if (use_second) begin
      bank_en[addr1_p2[0]]   = 1'b1;
      bank_row[addr1_p2[0]]  = addr1_p2[EGR_AW-1:1];
      bank_data[addr1_p2[0]] = second_word;
    end
    if (tail_any) begin
      bank_en[tail_addr[tail_pick][0]]   = 1'b1;
      bank_row[tail_addr[tail_pick][0]]  = tail_addr[tail_pick][EGR_AW-1:1];
      bank_data[tail_addr[tail_pick][0]] = tail_word;
    end
  end

  reg [TEN-1:0] report_hot_p3;  // one bit per tenant, keeps the reset gate shallow
  reg [TEN_W-1:0] report_ten_p3;
  reg [3:0] report_jid_p3;
  reg [3:0] report_status_p3;
  reg [CW-1:0] report_addr_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en            <= 2'b00;
      wr_row           <= {2 * ROW_W{1'b0}};
      commit_ten       <= {TEN_W{1'b0}};
      commit_beats     <= 2'd0;
      commit_gap       <= {TEN{1'b0}};
      commit_tail      <= 1'b0;
      commit_tail_ten  <= {TEN_W{1'b0}};
      report_hot_p3    <= {TEN{1'b0}};
      report_ten_p3    <= {TEN_W{1'b0}};
      report_jid_p3    <= 4'd0;
      report_status_p3 <= 4'd0;
      report_addr_p3   <= {CW{1'b0}};
    end else begin
      wr_en                <= bank_en;
      wr_row[0+:ROW_W]     <= bank_row[0];
      wr_row[ROW_W+:ROW_W] <= bank_row[1];
      commit_ten           <= ten_p2;
      commit_beats         <= vec_live ? beats_p2 : 2'd0;
      for (t = 0; t < TEN; t = t + 1) begin
        commit_gap[t] <= close_now[t] && !ten_rst[t];
      end
      commit_tail     <= tail_any;
      commit_tail_ten <= tail_pick;
      for (t = 0; t < TEN; t = t + 1) begin
        report_hot_p3[t] <= (vec_live && aligned_p2) ? (ten_p2 == t[TEN_W-1:0]) :
            (tail_any && (tail_pick == t[TEN_W-1:0]));
      end
      if (vec_live && aligned_p2) begin
        report_ten_p3    <= ten_p2;
        report_jid_p3    <= jid_p2;
        report_status_p3 <= ST_OK;
        report_addr_p3   <= (beats_p2 == 2'd1) ? addr0_p2 : addr1_p2;
      end else begin
        report_ten_p3    <= tail_pick;
        report_jid_p3    <= tail_jid[tail_pick];
        report_status_p3 <= tail_status[tail_pick];
        report_addr_p3   <= tail_addr[tail_pick];
      end
    end
  end

  always @(posedge clk) begin
    wr_data[0+:BANK_W]      <= bank_data[0];
    wr_data[BANK_W+:BANK_W] <= bank_data[1];
  end

  // The close of a tenant that enters reset in this cycle is dropped, so the reset inputs reach
  // this port through a few gates.
  assign io_sch_closed_valid  = |(report_hot_p3 & ~ten_rst);
  assign io_sch_closed_tenant = report_ten_p3;
  assign io_sch_closed_jid    = report_jid_p3;
  assign io_sch_closed_status = report_status_p3;

  assign closed_hot  = report_hot_p3;
  assign closed_ten  = report_ten_p3;
  assign closed_addr = report_addr_p3;

  // BUSY
  // A beat address enters the egress count one cycle after its vector or term, so the alloc
  // pulse covers the cycle between the close and the count.
  always @(*) begin
    for (t = 0; t < TEN; t = t + 1) begin
      busy[t] = open_p1[t] || (open_count[t] != 2'd0) || (alloc[2*t+:2] != 2'd0) || closing[t] ||
          tail_valid[t];
    end
  end

endmodule
