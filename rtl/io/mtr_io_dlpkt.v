// DL packets per tenant: vector matching, terminating entries and close reports.

module mtr_io_dlpkt #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ten_rst,
    sch_io_dopen,
    sch_io_dopen_jid,
    sch_io_dopen_slot,
    sch_io_dopen_sym,
    sch_io_dterm_valid,
    sch_io_dterm_tenant,
    sch_io_dterm_jid,
    sch_io_dterm_status,
    dlo_io_valid,
    dlo_io_meta,
    dlo_io_vec,
    io_sch_dclosed_valid,
    io_sch_dclosed_tenant,
    io_sch_dclosed_jid,
    io_sch_dclosed_status,
    term_we,
    term_tid,
    term_user,
    vec_we,
    vec_data,
    vec_tid,
    vec_user,
    vec_last,
    reserved
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam JID_W = 4;
  localparam ST_W = 4;
  localparam OPEN_MAX = 2;  // packets per tenant opened and not yet closed
  localparam RES_W = $clog2(TEN * (OPEN_MAX + 2) + 1);
  localparam REP_W = TEN_W + JID_W + ST_W;  // {status, jid, tenant}
  localparam REP_DEPTH = 4;
  localparam REP_AW = 2;

  input wire clk;
  input wire rst_n;
  input wire [TEN-1:0] ten_rst;

  // OPEN AND TERM
  input wire [TEN-1:0] sch_io_dopen;
  input wire [TEN*JID_W-1:0] sch_io_dopen_jid;
  input wire [TEN*SLOT_W-1:0] sch_io_dopen_slot;
  input wire [TEN*SYM_W-1:0] sch_io_dopen_sym;
  input wire sch_io_dterm_valid;
  input wire [TEN_W-1:0] sch_io_dterm_tenant;
  input wire [JID_W-1:0] sch_io_dterm_jid;
  input wire [ST_W-1:0] sch_io_dterm_status;

  // VECTORS FROM MTR_DLOUT
  input wire dlo_io_valid;
  input wire [OPM_W-1:0] dlo_io_meta;
  input wire [AVEC_W-1:0] dlo_io_vec;

  // CLOSE REPORTS
  output wire io_sch_dclosed_valid;
  output wire [TEN_W-1:0] io_sch_dclosed_tenant;
  output wire [JID_W-1:0] io_sch_dclosed_jid;
  output wire [ST_W-1:0] io_sch_dclosed_status;

  // FIFO WRITES, the terminating entry goes first
  output reg term_we;
  output reg [TID_W-1:0] term_tid;
  output reg [DL_TUSER_W-1:0] term_user;
  output reg vec_we;
  output wire [AVEC_W-1:0] vec_data;
  output reg [TID_W-1:0] vec_tid;
  output reg [DL_TUSER_W-1:0] vec_user;
  output reg vec_last;
  output reg [RES_W-1:0] reserved;

  integer                      t;

  // STAGE 1, REQUESTS OF THE PREVIOUS CYCLE
  reg                          vec_s1;
  reg     [         OPM_W-1:0] meta_s1;
  reg     [        AVEC_W-1:0] data_s1;
  reg                          term_s1;
  reg     [         TEN_W-1:0] term_ten_s1;
  reg     [         JID_W-1:0] term_jid_s1;
  reg     [          ST_W-1:0] term_status_s1;
  reg     [           TEN-1:0] open_s1;
  reg     [     TEN*JID_W-1:0] open_jid_s1;
  reg     [TEN*DL_TUSER_W-1:0] open_user_s1;
  reg     [           TEN-1:0] rst_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_s1         <= 1'b0;
      meta_s1        <= {OPM_W{1'b0}};
      term_s1        <= 1'b0;
      term_ten_s1    <= {TEN_W{1'b0}};
      term_jid_s1    <= {JID_W{1'b0}};
      term_status_s1 <= {ST_W{1'b0}};
      open_s1        <= {TEN{1'b0}};
      open_jid_s1    <= {TEN * JID_W{1'b0}};
      open_user_s1   <= {TEN * DL_TUSER_W{1'b0}};
      rst_s1         <= {TEN{1'b1}};
    end else begin
      vec_s1         <= dlo_io_valid;
      meta_s1        <= dlo_io_meta;
      term_s1        <= sch_io_dterm_valid;
      term_ten_s1    <= sch_io_dterm_tenant;
      term_jid_s1    <= sch_io_dterm_jid;
      term_status_s1 <= sch_io_dterm_status;
      open_s1        <= sch_io_dopen & ~ten_rst;
      open_jid_s1    <= sch_io_dopen_jid;
      for (t = 0; t < TEN; t = t + 1) begin
        open_user_s1[DL_TUSER_W*t+:DL_TUSER_W] <= {
          sch_io_dopen_slot[SLOT_W*t+:SLOT_W], sch_io_dopen_sym[SYM_W*t+:SYM_W]
        };
      end
      rst_s1 <= ten_rst;
    end
  end

  always @(posedge clk) begin
    if (dlo_io_valid) begin
      data_s1 <= dlo_io_vec;
    end
  end

  assign vec_data = data_s1;

  // OPEN PACKETS, entry 0 is the oldest
  reg [TEN-1:0] pkt_valid0;
  reg [TEN-1:0] pkt_valid1;
  reg [JID_W-1:0] pkt_jid0[0:TEN-1];
  reg [JID_W-1:0] pkt_jid1[0:TEN-1];
  reg [DL_TUSER_W-1:0] pkt_user0[0:TEN-1];
  reg [DL_TUSER_W-1:0] pkt_user1[0:TEN-1];
  reg [TEN-1:0] pkt_written;  // entry 0 has vectors in the FIFO
  reg [TEN-1:0] reset_term;  // terminating entry still owed by a soft reset
  reg [DL_TUSER_W-1:0] reset_user[0:TEN-1];

  wire [TEN_W-1:0] vec_ten = meta_s1[OPM_TEN_LSB+:TEN_W];
  wire [JID_W-1:0] vec_jid = meta_s1[OPM_JID_LSB+:JID_W];
  wire vec_lastj = meta_s1[OPM_LASTJ_BIT];

  // MATCHING
  reg [TEN-1:0] term_hit;
  reg [TEN-1:0] vec_hit;
  reg [TEN-1:0] head_valid;
  reg [TEN-1:0] reset_start;
  reg [TEN-1:0] reset_pick;
  reg [JID_W-1:0] head_jid[0:TEN-1];
  reg [DL_TUSER_W-1:0] head_user[0:TEN-1];

  always @(*) begin
    term_hit    = {TEN{1'b0}};
    vec_hit     = {TEN{1'b0}};
    head_valid  = {TEN{1'b0}};
    reset_start = {TEN{1'b0}};
    for (t = 0; t < TEN; t = t + 1) begin
      term_hit[t] = term_s1 && (term_ten_s1 == t[TEN_W-1:0]) && !rst_s1[t] && pkt_valid0[t] &&
          (pkt_jid0[t] == term_jid_s1);

      // a term closes its packet before the vector of the same cycle
      head_valid[t] = term_hit[t] ? pkt_valid1[t] : pkt_valid0[t];
      head_jid[t] = term_hit[t] ? pkt_jid1[t] : pkt_jid0[t];
      head_user[t] = term_hit[t] ? pkt_user1[t] : pkt_user0[t];
      vec_hit[t] = vec_s1 && (vec_ten == t[TEN_W-1:0]) && !rst_s1[t] && head_valid[t] &&
          (head_jid[t] == vec_jid);

      reset_start[t] = rst_s1[t] && pkt_valid0[t] && pkt_written[t];
    end
  end

  // one owed terminating entry per cycle, lowest tenant first, when no term writes one
  always @(*) begin
    reset_pick = {TEN{1'b0}};
    for (t = TEN - 1; t >= 0; t = t - 1) begin
      if (reset_term[t]) begin
        reset_pick = {TEN{1'b0}};
        reset_pick[t] = 1'b1;
      end
    end
    if (|(term_hit & pkt_written)) begin
      reset_pick = {TEN{1'b0}};
    end
  end

  // FIFO WRITES
  always @(*) begin
    term_we   = 1'b0;
    term_tid  = {TID_W{1'b0}};
    term_user = {DL_TUSER_W{1'b0}};
    vec_we    = 1'b0;
    vec_tid   = {TID_W{1'b0}};
    vec_user  = {DL_TUSER_W{1'b0}};
    vec_last  = vec_lastj;
    for (t = 0; t < TEN; t = t + 1) begin
      if ((term_hit[t] && pkt_written[t]) || reset_pick[t]) begin
        term_we   = 1'b1;
        term_tid  = t[TID_W-1:0];
        term_user = reset_pick[t] ? reset_user[t] : pkt_user0[t];
      end
      if (vec_hit[t]) begin
        vec_we   = 1'b1;
        vec_tid  = t[TID_W-1:0];
        vec_user = head_user[t];
      end
    end
  end

  // PACKET STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_valid0  <= {TEN{1'b0}};
      pkt_valid1  <= {TEN{1'b0}};
      pkt_written <= {TEN{1'b0}};
      reset_term  <= {TEN{1'b0}};
      for (t = 0; t < TEN; t = t + 1) begin
        pkt_jid0[t]   <= {JID_W{1'b0}};
        pkt_jid1[t]   <= {JID_W{1'b0}};
        pkt_user0[t]  <= {DL_TUSER_W{1'b0}};
        pkt_user1[t]  <= {DL_TUSER_W{1'b0}};
        reset_user[t] <= {DL_TUSER_W{1'b0}};
      end
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (reset_pick[t]) begin
          reset_term[t] <= 1'b0;
        end
        if (rst_s1[t]) begin
          pkt_valid0[t]  <= 1'b0;
          pkt_valid1[t]  <= 1'b0;
          pkt_written[t] <= 1'b0;
          if (reset_start[t]) begin
            reset_term[t] <= 1'b1;
            reset_user[t] <= pkt_user0[t];
          end
        end else begin
          // closes move the queue up, then an open is appended behind what is left
          case ({
            term_hit[t], vec_hit[t] && vec_lastj
          })
            2'b11: begin
              pkt_valid0[t] <= open_s1[t];
              pkt_jid0[t] <= open_jid_s1[JID_W*t+:JID_W];
              pkt_user0[t] <= open_user_s1[DL_TUSER_W*t+:DL_TUSER_W];
              pkt_valid1[t] <= 1'b0;
              pkt_written[t] <= 1'b0;
            end
            2'b10, 2'b01: begin
              if (pkt_valid1[t]) begin
                pkt_valid0[t] <= 1'b1;
                pkt_jid0[t]   <= pkt_jid1[t];
                pkt_user0[t]  <= pkt_user1[t];
                pkt_valid1[t] <= open_s1[t];
                pkt_jid1[t]   <= open_jid_s1[JID_W*t+:JID_W];
                pkt_user1[t]  <= open_user_s1[DL_TUSER_W*t+:DL_TUSER_W];
              end else begin
                pkt_valid0[t] <= open_s1[t];
                pkt_jid0[t]   <= open_jid_s1[JID_W*t+:JID_W];
                pkt_user0[t]  <= open_user_s1[DL_TUSER_W*t+:DL_TUSER_W];
              end
              pkt_written[t] <= vec_hit[t] && !vec_lastj;
            end
            default: begin
              if (open_s1[t] && !pkt_valid0[t]) begin
                pkt_valid0[t] <= 1'b1;
                pkt_jid0[t]   <= open_jid_s1[JID_W*t+:JID_W];
                pkt_user0[t]  <= open_user_s1[DL_TUSER_W*t+:DL_TUSER_W];
              end else if (open_s1[t]) begin
                pkt_valid1[t] <= 1'b1;
                pkt_jid1[t]   <= open_jid_s1[JID_W*t+:JID_W];
                pkt_user1[t]  <= open_user_s1[DL_TUSER_W*t+:DL_TUSER_W];
              end
              if (vec_hit[t]) begin
                pkt_written[t] <= 1'b1;
              end
            end
          endcase
        end
      end
    end
  end

  // RESERVED FIFO ENTRIES
  always @(*) begin
    reserved = {RES_W{1'b0}};
    for (t = 0; t < TEN; t = t + 1) begin
      reserved = reserved + {{(RES_W - 1) {1'b0}}, pkt_valid0[t]} +
          {{(RES_W - 1) {1'b0}}, pkt_valid1[t]} + {{(RES_W - 1) {1'b0}}, open_s1[t]} +
          {{(RES_W - 1) {1'b0}}, reset_term[t]};
    end
  end

  // CLOSE REPORT QUEUE
  reg  [ REP_W-1:0] rep_entry                                      [0:REP_DEPTH-1];
  reg  [REP_AW-1:0] rep_wr_ptr;
  reg  [REP_AW-1:0] rep_rd_ptr;
  reg  [  REP_AW:0] rep_count;
  reg               rep_term;
  reg               rep_vec;
  reg  [ REP_W-1:0] rep_term_entry;
  reg  [ REP_W-1:0] rep_vec_entry;
  wire              rep_pop = (rep_count != {(REP_AW + 1) {1'b0}});

  always @(*) begin
    rep_term       = |term_hit;
    rep_vec        = |(vec_hit) && vec_lastj;
    rep_term_entry = {term_status_s1, term_jid_s1, term_ten_s1};
    rep_vec_entry  = {ST_OK, vec_jid, vec_ten};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_wr_ptr <= {REP_AW{1'b0}};
      rep_rd_ptr <= {REP_AW{1'b0}};
      rep_count  <= {(REP_AW + 1) {1'b0}};
      for (t = 0; t < REP_DEPTH; t = t + 1) begin
        rep_entry[t] <= {REP_W{1'b0}};
      end
    end else begin
      if (rep_term) begin
        rep_entry[rep_wr_ptr] <= rep_term_entry;
      end
      if (rep_vec) begin
        rep_entry[rep_wr_ptr+{{(REP_AW-1) {1'b0}}, rep_term}] <= rep_vec_entry;
      end
      rep_wr_ptr <= rep_wr_ptr + {{(REP_AW - 1) {1'b0}}, rep_term} +
          {{(REP_AW - 1) {1'b0}}, rep_vec};
      if (rep_pop) begin
        rep_rd_ptr <= rep_rd_ptr + 1'b1;
      end
      rep_count <= rep_count + {{REP_AW{1'b0}}, rep_term} + {{REP_AW{1'b0}}, rep_vec} -
          {{REP_AW{1'b0}}, rep_pop};
    end
  end

  assign io_sch_dclosed_valid = rep_pop;
  assign {io_sch_dclosed_status, io_sch_dclosed_jid, io_sch_dclosed_tenant} = rep_entry[rep_rd_ptr];

endmodule
