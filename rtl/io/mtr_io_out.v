// LLR packers and egress banks with the write-pointer hold between them.

module mtr_io_out #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ten_rst_next,
    csr_ten_en,
    sch_csr_live,
    ten_idle,
    io_csr_egr_busy,
    csr_host_egr_base,
    csr_host_egr_size,
    csr_host_rate,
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
    io_sch_egr_room,
    llr_credit,
    llr_m_tdata,
    llr_m_tvalid,
    llr_m_tready,
    llr_m_tlast,
    llr_m_tdest,
    llr_m_tuser
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EGR_CW = EGR_AW + 1;
  localparam ROW_W = EGR_AW - 1;
  localparam BANK_W = LLR_BEAT_W + 1 + LLR_TUSER_W;  // {status, last, beat}

  input wire clk;
  input wire rst_n;
  input wire [TEN-1:0] ten_rst_next;
  input wire [TEN-1:0] csr_ten_en;
  input wire [TEN-1:0] sch_csr_live;  // admitted jobs not completed
  output reg [TEN-1:0] ten_idle;  // neither enabled nor live
  output reg [TEN-1:0] io_csr_egr_busy;  // the egress holds something of the tenant

  // CONFIGURATION
  input wire [TEN*EGR_CW-1:0] csr_host_egr_base;
  input wire [TEN*EGR_CW-1:0] csr_host_egr_size;
  input wire [TEN*8-1:0] csr_host_rate;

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

  // ROOM AND CREDITS
  output wire [TEN*EGR_CW-1:0] io_sch_egr_room;
  input wire [TEN-1:0] llr_credit;

  // LLR STREAM
  output wire [LLR_BEAT_W-1:0] llr_m_tdata;
  output wire llr_m_tvalid;
  input wire llr_m_tready;
  output wire llr_m_tlast;
  output wire [TID_W-1:0] llr_m_tdest;
  output wire [LLR_TUSER_W-1:0] llr_m_tuser;

  // A disabled tenant keeps its rings and packets while it is live, so that its admitted jobs run
  // to their end. Only a tenant that is neither enabled nor live is held at its partition bases.
  // The hold is registered here to keep the enable off the close-report path, in the unit and at
  // the ports of this block. An idle tenant has no job, so its beats are dropped in the cycle
  // after an enable as before it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ten_idle <= {TEN{1'b1}};
    end else begin
      ten_idle <= ~(csr_ten_en | sch_csr_live);
    end
  end

  // SOFT RESET
  // An own copy of the soft reset of mtr_io, so that the close report of its first cycle starts at
  // a register of this block.
  reg [TEN-1:0] ten_rst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ten_rst <= {TEN{1'b1}};
    end else begin
      ten_rst <= ten_rst_next;
    end
  end

  // A parked tenant holds its write pointer at the partition base like a reset one.
  wire [TEN-1:0] egr_park;
  wire [TEN-1:0] pack_busy;
  wire [TEN-1:0] egress_busy;
  wire [TEN*EGR_CW-1:0] egr_hold_ptr;
  wire [TEN-1:0] pack_hold = ten_rst | egr_park;

  // LLR PACKER
  wire [TEN*2-1:0] egr_alloc;
  wire [TEN*2-1:0] egr_opened;
  wire [1:0] egr_wr_en;
  wire [2*ROW_W-1:0] egr_wr_row;
  wire [2*BANK_W-1:0] egr_wr_data;
  wire [TEN_W-1:0] commit_ten;
  wire [1:0] commit_beats;
  wire [TEN-1:0] commit_gap;
  wire commit_tail;
  wire [TEN_W-1:0] commit_tail_ten;
  wire [TEN-1:0] closed_hot;
  wire [TEN_W-1:0] closed_ten;
  wire [EGR_CW-1:0] closed_addr;

  mtr_io_pack #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ten_rst             (pack_hold),
      .hold_ptr            (egr_hold_ptr),
      .egr_base            (csr_host_egr_base),
      .egr_size            (csr_host_egr_size),
      .dm_io_valid         (dm_io_valid),
      .dm_io_meta          (dm_io_meta),
      .dm_io_llr           (dm_io_llr),
      .sch_io_open         (sch_io_open),
      .sch_io_open_jid     (sch_io_open_jid),
      .sch_io_term_valid   (sch_io_term_valid),
      .sch_io_term_tenant  (sch_io_term_tenant),
      .sch_io_term_jid     (sch_io_term_jid),
      .sch_io_term_status  (sch_io_term_status),
      .io_sch_closed_valid (io_sch_closed_valid),
      .io_sch_closed_tenant(io_sch_closed_tenant),
      .io_sch_closed_jid   (io_sch_closed_jid),
      .io_sch_closed_status(io_sch_closed_status),
      .alloc               (egr_alloc),
      .opened              (egr_opened),
      .wr_en               (egr_wr_en),
      .wr_row              (egr_wr_row),
      .wr_data             (egr_wr_data),
      .commit_ten          (commit_ten),
      .commit_beats        (commit_beats),
      .commit_gap          (commit_gap),
      .commit_tail         (commit_tail),
      .commit_tail_ten     (commit_tail_ten),
      .closed_hot          (closed_hot),
      .closed_ten          (closed_ten),
      .closed_addr         (closed_addr),
      .busy                (pack_busy)
  );

  // EGRESS AND LLR_M
  mtr_io_egress #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .ten_rst        (ten_rst),
      .ten_idle       (ten_idle),
      .egr_park       (egr_park),
      .hold_ptr       (egr_hold_ptr),
      .egr_base       (csr_host_egr_base),
      .egr_size       (csr_host_egr_size),
      .rate           (csr_host_rate),
      .alloc          (egr_alloc),
      .opened         (egr_opened),
      .wr_en          (egr_wr_en),
      .wr_row         (egr_wr_row),
      .wr_data        (egr_wr_data),
      .commit_ten     (commit_ten),
      .commit_beats   (commit_beats),
      .commit_gap     (commit_gap),
      .commit_tail    (commit_tail),
      .commit_tail_ten(commit_tail_ten),
      .closed_hot     (closed_hot),
      .closed_ten     (closed_ten),
      .closed_addr    (closed_addr),
      .io_sch_egr_room(io_sch_egr_room),
      .llr_credit     (llr_credit),
      .llr_m_tdata    (llr_m_tdata),
      .llr_m_tvalid   (llr_m_tvalid),
      .llr_m_tready   (llr_m_tready),
      .llr_m_tlast    (llr_m_tlast),
      .llr_m_tdest    (llr_m_tdest),
      .llr_m_tuser    (llr_m_tuser),
      .busy           (egress_busy),
      .busy_q         (io_csr_egr_busy)
  );

  // EGRESS BUSY
  // Registered so that the host page reads no path from the egress state. While it is high the
  // host page keeps the tenant's egress partition and RATE locked and enables no other tenant
  // on that partition.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_csr_egr_busy <= {TEN{1'b0}};
    end else begin
      io_csr_egr_busy <= pack_busy | egress_busy;
    end
  end

endmodule
