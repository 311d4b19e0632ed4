// Stream ports, ingress rings, LLR egress and the DL output FIFO.

module mtr_io #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ul_ant_s_tdata,
    ul_ant_s_tvalid,
    ul_ant_s_tlast,
    ul_ant_s_tid,
    ul_ant_s_tuser,
    lay_s_tdata,
    lay_s_tvalid,
    lay_s_tlast,
    lay_s_tid,
    lay_s_tuser,
    dl_ant_m_tdata,
    dl_ant_m_tvalid,
    dl_ant_m_tready,
    dl_ant_m_tlast,
    dl_ant_m_tid,
    dl_ant_m_tuser,
    llr_m_tdata,
    llr_m_tvalid,
    llr_m_tready,
    llr_m_tlast,
    llr_m_tdest,
    llr_m_tuser,
    llr_credit,
    csr_host_aing_base,
    csr_host_aing_size,
    csr_host_ling_base,
    csr_host_ling_size,
    csr_host_egr_base,
    csr_host_egr_size,
    csr_host_rate,
    csr_ten_en,
    csr_ten_rst_next,
    csr_ten_in_rst_next,
    sch_csr_live,
    io_csr_egr_busy,
    io_csr_ev_valid,
    io_csr_ev_tenant,
    io_csr_ev_src,
    io_csr_ev_code,
    io_csr_ev_tag,
    io_csr_ev_info,
    io_csr_host_lockstep,
    io_csr_cnt_drop,
    io_csr_cnt_lay_drop,
    sch_io_rx_act,
    sch_io_rx_slot,
    sch_io_rx_sym,
    sch_io_rx_nvec,
    sch_io_rx_jid,
    sch_io_rx_next_act,
    sch_io_rx_next_slot,
    sch_io_rx_next_sym,
    sch_io_rx_next_nvec,
    sch_io_rx_next_jid,
    io_sch_rx_done,
    io_sch_rx_status,
    io_sch_avail,
    sch_io_rd_valid,
    sch_io_rd_tenant,
    io_ap_vec,
    sch_io_skip_valid,
    sch_io_skip_tenant,
    sch_io_skip_cnt,
    io_sch_egr_room,
    sch_io_open,
    sch_io_open_jid,
    dm_io_valid,
    dm_io_meta,
    dm_io_llr,
    sch_io_term_valid,
    sch_io_term_tenant,
    sch_io_term_jid,
    sch_io_term_status,
    io_sch_closed_valid,
    io_sch_closed_tenant,
    io_sch_closed_jid,
    io_sch_closed_status,
    sch_io_lrx_act,
    sch_io_lrx_slot,
    sch_io_lrx_sym,
    sch_io_lrx_nvec,
    sch_io_lrx_jid,
    sch_io_lrx_next_act,
    sch_io_lrx_next_slot,
    sch_io_lrx_next_sym,
    sch_io_lrx_next_nvec,
    sch_io_lrx_next_jid,
    io_sch_lrx_done,
    io_sch_lrx_status,
    io_sch_lavail,
    sch_io_lrd_valid,
    sch_io_lrd_tenant,
    io_ap_lvec,
    sch_io_lskip_valid,
    sch_io_lskip_tenant,
    sch_io_lskip_cnt,
    dlo_io_valid,
    dlo_io_meta,
    dlo_io_vec,
    sch_io_dopen,
    sch_io_dopen_jid,
    sch_io_dopen_slot,
    sch_io_dopen_sym,
    sch_io_dterm_valid,
    sch_io_dterm_tenant,
    sch_io_dterm_jid,
    sch_io_dterm_status,
    io_sch_dclosed_valid,
    io_sch_dclosed_tenant,
    io_sch_dclosed_jid,
    io_sch_dclosed_status,
    io_sch_dlq_room
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AING_CW = AING_AW + 1;
  localparam LING_CW = LING_AW + 1;
  localparam EGR_CW = EGR_AW + 1;
  localparam DLQ_CW = DLQ_AW + 1;

  input wire clk;
  input wire rst_n;

  // UL ANTENNA LANES
  input wire [LANES*LANE_W-1:0] ul_ant_s_tdata;
  input wire [LANES-1:0] ul_ant_s_tvalid;
  input wire [LANES-1:0] ul_ant_s_tlast;
  input wire [LANES*TID_W-1:0] ul_ant_s_tid;
  input wire [LANES*UL_TUSER_W-1:0] ul_ant_s_tuser;

  // LAYER SYMBOLS
  input wire [LVEC_W-1:0] lay_s_tdata;
  input wire lay_s_tvalid;
  input wire lay_s_tlast;
  input wire [TID_W-1:0] lay_s_tid;
  input wire [UL_TUSER_W-1:0] lay_s_tuser;

  // DL ANTENNA LANES
  output wire [LANES*LANE_W-1:0] dl_ant_m_tdata;
  output wire [LANES-1:0] dl_ant_m_tvalid;
  input wire [LANES-1:0] dl_ant_m_tready;
  output wire [LANES-1:0] dl_ant_m_tlast;
  output wire [LANES*TID_W-1:0] dl_ant_m_tid;
  output wire [LANES*DL_TUSER_W-1:0] dl_ant_m_tuser;

  // LLR STREAM
  output wire [LLR_BEAT_W-1:0] llr_m_tdata;
  output wire llr_m_tvalid;
  input wire llr_m_tready;
  output wire llr_m_tlast;
  output wire [TID_W-1:0] llr_m_tdest;
  output wire [LLR_TUSER_W-1:0] llr_m_tuser;
  input wire [TEN-1:0] llr_credit;

  // CONFIGURATION
  input wire [TEN*AING_CW-1:0] csr_host_aing_base;
  input wire [TEN*AING_CW-1:0] csr_host_aing_size;
  input wire [TEN*LING_CW-1:0] csr_host_ling_base;
  input wire [TEN*LING_CW-1:0] csr_host_ling_size;
  input wire [TEN*EGR_CW-1:0] csr_host_egr_base;
  input wire [TEN*EGR_CW-1:0] csr_host_egr_size;
  input wire [TEN*8-1:0] csr_host_rate;
  input wire [TEN-1:0] csr_ten_en;
  input wire [TEN-1:0] csr_ten_rst_next;
  input wire [TEN-1:0] csr_ten_in_rst_next;
  input wire [TEN-1:0] sch_csr_live;  // admitted jobs not completed
  output wire [TEN-1:0] io_csr_egr_busy;  // registered, the egress holds something of the tenant

  // EVENTS AND COUNTERS
  output reg io_csr_ev_valid;
  output reg [TEN_W-1:0] io_csr_ev_tenant;
  output wire [3:0] io_csr_ev_src;
  output reg [3:0] io_csr_ev_code;
  output reg [7:0] io_csr_ev_tag;
  output reg [15:0] io_csr_ev_info;
  output reg io_csr_host_lockstep;
  output wire [TEN-1:0] io_csr_cnt_drop;
  output wire [TEN-1:0] io_csr_cnt_lay_drop;

  // RECEIVING JOBS AND RING READS
  input wire [TEN-1:0] sch_io_rx_act;
  input wire [TEN*SLOT_W-1:0] sch_io_rx_slot;
  input wire [TEN*SYM_W-1:0] sch_io_rx_sym;
  input wire [TEN*12-1:0] sch_io_rx_nvec;
  input wire [TEN*4-1:0] sch_io_rx_jid;
  input wire [TEN-1:0] sch_io_rx_next_act;
  input wire [TEN*SLOT_W-1:0] sch_io_rx_next_slot;
  input wire [TEN*SYM_W-1:0] sch_io_rx_next_sym;
  input wire [TEN*12-1:0] sch_io_rx_next_nvec;
  input wire [TEN*4-1:0] sch_io_rx_next_jid;
  output wire [TEN-1:0] io_sch_rx_done;
  output wire [TEN*4-1:0] io_sch_rx_status;
  output wire [TEN*AING_CW-1:0] io_sch_avail;
  input wire sch_io_rd_valid;
  input wire [TEN_W-1:0] sch_io_rd_tenant;
  output wire [AVEC_W-1:0] io_ap_vec;
  input wire sch_io_skip_valid;
  input wire [TEN_W-1:0] sch_io_skip_tenant;
  input wire [AING_CW-1:0] sch_io_skip_cnt;

  // PACKETS
  output wire [TEN*EGR_CW-1:0] io_sch_egr_room;
  input wire [TEN-1:0] sch_io_open;
  input wire [TEN*4-1:0] sch_io_open_jid;
  input wire dm_io_valid;
  input wire [OPM_W-1:0] dm_io_meta;
  input wire [LLR_VEC_W-1:0] dm_io_llr;
  input wire sch_io_term_valid;
  input wire [TEN_W-1:0] sch_io_term_tenant;
  input wire [3:0] sch_io_term_jid;
  input wire [3:0] sch_io_term_status;
  output wire io_sch_closed_valid;
  output wire [TEN_W-1:0] io_sch_closed_tenant;
  output wire [3:0] io_sch_closed_jid;
  output wire [3:0] io_sch_closed_status;

  // DL RECEIVING JOBS AND LAYER RING READS
  input wire [TEN-1:0] sch_io_lrx_act;
  input wire [TEN*SLOT_W-1:0] sch_io_lrx_slot;
  input wire [TEN*SYM_W-1:0] sch_io_lrx_sym;
  input wire [TEN*12-1:0] sch_io_lrx_nvec;
  input wire [TEN*4-1:0] sch_io_lrx_jid;
  input wire [TEN-1:0] sch_io_lrx_next_act;
  input wire [TEN*SLOT_W-1:0] sch_io_lrx_next_slot;
  input wire [TEN*SYM_W-1:0] sch_io_lrx_next_sym;
  input wire [TEN*12-1:0] sch_io_lrx_next_nvec;
  input wire [TEN*4-1:0] sch_io_lrx_next_jid;
  output wire [TEN-1:0] io_sch_lrx_done;
  output wire [TEN*4-1:0] io_sch_lrx_status;
  output wire [TEN*LING_CW-1:0] io_sch_lavail;
  input wire sch_io_lrd_valid;
  input wire [TEN_W-1:0] sch_io_lrd_tenant;
  output wire [LVEC_W-1:0] io_ap_lvec;
  input wire sch_io_lskip_valid;
  input wire [TEN_W-1:0] sch_io_lskip_tenant;
  input wire [LING_CW-1:0] sch_io_lskip_cnt;

  // DL PACKETS
  input wire dlo_io_valid;
  input wire [OPM_W-1:0] dlo_io_meta;
  input wire [AVEC_W-1:0] dlo_io_vec;
  input wire [TEN-1:0] sch_io_dopen;
  input wire [TEN*4-1:0] sch_io_dopen_jid;
  input wire [TEN*SLOT_W-1:0] sch_io_dopen_slot;
  input wire [TEN*SYM_W-1:0] sch_io_dopen_sym;
  input wire sch_io_dterm_valid;
  input wire [TEN_W-1:0] sch_io_dterm_tenant;
  input wire [3:0] sch_io_dterm_jid;
  input wire [3:0] sch_io_dterm_status;
  output wire io_sch_dclosed_valid;
  output wire [TEN_W-1:0] io_sch_dclosed_tenant;
  output wire [3:0] io_sch_dclosed_jid;
  output wire [3:0] io_sch_dclosed_status;
  output reg [DLQ_CW-1:0] io_sch_dlq_room;

  integer t;

  // SOFT RESET
  // The soft reset is loaded from its next value, so that the outputs that react in its first
  // cycle start at a register. It is also set in the first cycle after rst_n, in which the ring
  // pointers load their partition base.
  wire [TEN-1:0] ten_rst_next = csr_ten_rst_next | csr_ten_in_rst_next;
  reg  [TEN-1:0] ten_rst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ten_rst <= {TEN{1'b1}};
    end else begin
      ten_rst <= ten_rst_next;
    end
  end

  wire [TEN-1:0] ten_idle;  // neither enabled nor live, registered in u_out


  // LANE REGISTERS
  reg [        LANES-1:0] lane_valid_s1;
  reg [        LANES-1:0] lane_last_s1;
  reg [  LANES*TID_W-1:0] lane_tid_s1;
  reg [LANES*UL_TUSER_W-1:0] lane_user_s1;
  reg [ LANES*LANE_W-1:0] lane_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s1 <= {LANES{1'b0}};
      lane_last_s1  <= {LANES{1'b0}};
      lane_tid_s1   <= {LANES * TID_W{1'b0}};
      lane_user_s1  <= {LANES * UL_TUSER_W{1'b0}};
    end else begin
      lane_valid_s1 <= ul_ant_s_tvalid;
      lane_last_s1  <= ul_ant_s_tlast;
      lane_tid_s1   <= ul_ant_s_tid;
      lane_user_s1  <= ul_ant_s_tuser;
    end
  end

  always @(posedge clk) begin
    lane_data_s1 <= ul_ant_s_tdata;
  end

  // LOCKSTEP CHECK
  reg lanes_agree;

  always @(*) begin
    lanes_agree = 1'b1;
    for (t = 1; t < LANES; t = t + 1) begin
      if ((lane_tid_s1[TID_W*t+:TID_W] != lane_tid_s1[0+:TID_W]) ||
          (lane_user_s1[UL_TUSER_W*t+:UL_TUSER_W] != lane_user_s1[0+:UL_TUSER_W]) ||
          (lane_last_s1[t] != lane_last_s1[0])) begin
        lanes_agree = 1'b0;
      end
    end
  end

  wire ant_valid = (&lane_valid_s1) && lanes_agree;
  wire misaligned = (|lane_valid_s1) && !ant_valid;
  wire [UL_TUSER_W-1:0] ant_user = lane_user_s1[0+:UL_TUSER_W];

  // ANTENNA INGRESS
  wire [TEN-1:0] ant_drop;
  wire [1:0] ant_drop_code;

  mtr_io_ingress #(
      .ANT  (ANT),
      .LAY  (LAY),
      .TEN  (TEN),
      .VEC_W(AVEC_W),
      .DEPTH(AING_DEPTH)
  ) u_ant_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .ten_en     (csr_ten_en),
      .ten_idle   (ten_idle),
      .ten_rst    (ten_rst),
      .part_base  (csr_host_aing_base),
      .part_size  (csr_host_aing_size),
      .beat_valid (ant_valid),
      .beat_tenant(lane_tid_s1[0+:TID_W]),
      .beat_slot  (ant_user[TU_SLOT_LSB+:SLOT_W]),
      .beat_sym   (ant_user[TU_SYM_LSB+:SYM_W]),
      .beat_sos   (ant_user[TU_SOS_BIT]),
      .beat_last  (lane_last_s1[0]),
      .beat_data  (lane_data_s1),
      .rx_act     (sch_io_rx_act),
      .rx_slot    (sch_io_rx_slot),
      .rx_sym     (sch_io_rx_sym),
      .rx_nvec    (sch_io_rx_nvec),
      .rx_jid     (sch_io_rx_jid),
      .next_act   (sch_io_rx_next_act),
      .next_slot  (sch_io_rx_next_slot),
      .next_sym   (sch_io_rx_next_sym),
      .next_nvec  (sch_io_rx_next_nvec),
      .next_jid   (sch_io_rx_next_jid),
      .rx_done    (io_sch_rx_done),
      .rx_status  (io_sch_rx_status),
      .avail      (io_sch_avail),
      .rd_valid   (sch_io_rd_valid),
      .rd_tenant  (sch_io_rd_tenant),
      .skip_valid (sch_io_skip_valid),
      .skip_tenant(sch_io_skip_tenant),
      .skip_cnt   (sch_io_skip_cnt),
      .rd_vec     (io_ap_vec),
      .drop       (ant_drop),
      .drop_code  (ant_drop_code)
  );

  // DROP EVENTS AND LOCKSTEP PULSE
  reg [UL_TUSER_W-1:0] ant_user_s2;
  reg                  ant_last_s2;

  assign io_csr_ev_src   = EL_DROP;
  assign io_csr_cnt_drop = ant_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ant_user_s2          <= {UL_TUSER_W{1'b0}};
      ant_last_s2          <= 1'b0;
      io_csr_host_lockstep <= 1'b0;
    end else begin
      ant_user_s2          <= ant_user;
      ant_last_s2          <= lane_last_s1[0];
      io_csr_host_lockstep <= misaligned;
    end
  end

  always @(*) begin
    io_csr_ev_valid  = |ant_drop;
    io_csr_ev_tenant = {TEN_W{1'b0}};
    for (t = 0; t < TEN; t = t + 1) begin
      if (ant_drop[t]) begin
        io_csr_ev_tenant = t[TEN_W-1:0];
      end
    end
    io_csr_ev_code = {2'b00, ant_drop_code};
    io_csr_ev_tag  = ant_user_s2[TU_SLOT_LSB+:SLOT_W];
    io_csr_ev_info = {10'd0, ant_last_s2, ant_user_s2[TU_SOS_BIT], ant_user_s2[TU_SYM_LSB+:SYM_W]};
  end

  // LAYER INGRESS
  reg                  lay_valid_s1;
  reg                  lay_last_s1;
  reg [     TID_W-1:0] lay_tid_s1;
  reg [UL_TUSER_W-1:0] lay_user_s1;
  reg [    LVEC_W-1:0] lay_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lay_valid_s1 <= 1'b0;
      lay_last_s1  <= 1'b0;
      lay_tid_s1   <= {TID_W{1'b0}};
      lay_user_s1  <= {UL_TUSER_W{1'b0}};
    end else begin
      lay_valid_s1 <= lay_s_tvalid;
      lay_last_s1  <= lay_s_tlast;
      lay_tid_s1   <= lay_s_tid;
      lay_user_s1  <= lay_s_tuser;
    end
  end

  always @(posedge clk) begin
    lay_data_s1 <= lay_s_tdata;
  end

  // Layer drops are counted but not logged.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] lay_drop_code;
  /* verilator lint_on UNUSEDSIGNAL */

  mtr_io_ingress #(
      .ANT  (ANT),
      .LAY  (LAY),
      .TEN  (TEN),
      .VEC_W(LVEC_W),
      .DEPTH(LING_DEPTH)
  ) u_lay_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .ten_en     (csr_ten_en),
      .ten_idle   (ten_idle),
      .ten_rst    (ten_rst),
      .part_base  (csr_host_ling_base),
      .part_size  (csr_host_ling_size),
      .beat_valid (lay_valid_s1),
      .beat_tenant(lay_tid_s1),
      .beat_slot  (lay_user_s1[TU_SLOT_LSB+:SLOT_W]),
      .beat_sym   (lay_user_s1[TU_SYM_LSB+:SYM_W]),
      .beat_sos   (lay_user_s1[TU_SOS_BIT]),
      .beat_last  (lay_last_s1),
      .beat_data  (lay_data_s1),
      .rx_act     (sch_io_lrx_act),
      .rx_slot    (sch_io_lrx_slot),
      .rx_sym     (sch_io_lrx_sym),
      .rx_nvec    (sch_io_lrx_nvec),
      .rx_jid     (sch_io_lrx_jid),
      .next_act   (sch_io_lrx_next_act),
      .next_slot  (sch_io_lrx_next_slot),
      .next_sym   (sch_io_lrx_next_sym),
      .next_nvec  (sch_io_lrx_next_nvec),
      .next_jid   (sch_io_lrx_next_jid),
      .rx_done    (io_sch_lrx_done),
      .rx_status  (io_sch_lrx_status),
      .avail      (io_sch_lavail),
      .rd_valid   (sch_io_lrd_valid),
      .rd_tenant  (sch_io_lrd_tenant),
      .skip_valid (sch_io_lskip_valid),
      .skip_tenant(sch_io_lskip_tenant),
      .skip_cnt   (sch_io_lskip_cnt),
      .rd_vec     (io_ap_lvec),
      .drop       (io_csr_cnt_lay_drop),
      .drop_code  (lay_drop_code)
  );

  // LLR PACKER, EGRESS AND LLR_M
  mtr_io_out #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ten_rst_next        (ten_rst_next),
      .csr_ten_en          (csr_ten_en),
      .sch_csr_live        (sch_csr_live),
      .ten_idle            (ten_idle),
      .io_csr_egr_busy     (io_csr_egr_busy),
      .csr_host_egr_base   (csr_host_egr_base),
      .csr_host_egr_size   (csr_host_egr_size),
      .csr_host_rate       (csr_host_rate),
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
      .io_sch_egr_room     (io_sch_egr_room),
      .llr_credit          (llr_credit),
      .llr_m_tdata         (llr_m_tdata),
      .llr_m_tvalid        (llr_m_tvalid),
      .llr_m_tready        (llr_m_tready),
      .llr_m_tlast         (llr_m_tlast),
      .llr_m_tdest         (llr_m_tdest),
      .llr_m_tuser         (llr_m_tuser)
  );

  // DL PACKETS
  localparam RES_W = $clog2(TEN * 4 + 1);

  wire                  dl_term_we;
  wire [     TID_W-1:0] dl_term_tid;
  wire [DL_TUSER_W-1:0] dl_term_user;
  wire                  dl_vec_we;
  wire [    AVEC_W-1:0] dl_vec_data;
  wire [     TID_W-1:0] dl_vec_tid;
  wire [DL_TUSER_W-1:0] dl_vec_user;
  wire                  dl_vec_last;
  wire [     RES_W-1:0] dl_reserved;
  wire [    DLQ_CW-1:0] dl_stored;

  mtr_io_dlpkt #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_dlpkt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ten_rst              (ten_rst),
      .sch_io_dopen         (sch_io_dopen),
      .sch_io_dopen_jid     (sch_io_dopen_jid),
      .sch_io_dopen_slot    (sch_io_dopen_slot),
      .sch_io_dopen_sym     (sch_io_dopen_sym),
      .sch_io_dterm_valid   (sch_io_dterm_valid),
      .sch_io_dterm_tenant  (sch_io_dterm_tenant),
      .sch_io_dterm_jid     (sch_io_dterm_jid),
      .sch_io_dterm_status  (sch_io_dterm_status),
      .dlo_io_valid         (dlo_io_valid),
      .dlo_io_meta          (dlo_io_meta),
      .dlo_io_vec           (dlo_io_vec),
      .io_sch_dclosed_valid (io_sch_dclosed_valid),
      .io_sch_dclosed_tenant(io_sch_dclosed_tenant),
      .io_sch_dclosed_jid   (io_sch_dclosed_jid),
      .io_sch_dclosed_status(io_sch_dclosed_status),
      .term_we              (dl_term_we),
      .term_tid             (dl_term_tid),
      .term_user            (dl_term_user),
      .vec_we               (dl_vec_we),
      .vec_data             (dl_vec_data),
      .vec_tid              (dl_vec_tid),
      .vec_user             (dl_vec_user),
      .vec_last             (dl_vec_last),
      .reserved             (dl_reserved)
  );

  // DL FIFO AND DL_ANT_M
  mtr_io_dlq #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_dlq (
      .clk            (clk),
      .rst_n          (rst_n),
      .term_we        (dl_term_we),
      .term_tid       (dl_term_tid),
      .term_user      (dl_term_user),
      .vec_we         (dl_vec_we),
      .vec_data       (dl_vec_data),
      .vec_tid        (dl_vec_tid),
      .vec_user       (dl_vec_user),
      .vec_last       (dl_vec_last),
      .stored         (dl_stored),
      .dl_ant_m_tdata (dl_ant_m_tdata),
      .dl_ant_m_tvalid(dl_ant_m_tvalid),
      .dl_ant_m_tready(dl_ant_m_tready),
      .dl_ant_m_tlast (dl_ant_m_tlast),
      .dl_ant_m_tid   (dl_ant_m_tid),
      .dl_ant_m_tuser (dl_ant_m_tuser)
  );

  // FIFO ROOM
  wire [DLQ_CW:0] dl_taken = {1'b0, dl_stored} + {{(DLQ_CW + 1 - RES_W) {1'b0}}, dl_reserved};

  always @(*) begin
    if (dl_taken >= DLQ_DEPTH) begin
      io_sch_dlq_room = {DLQ_CW{1'b0}};
    end else begin
      io_sch_dlq_room = DLQ_DEPTH[DLQ_CW-1:0] - dl_taken[DLQ_CW-1:0];
    end
  end

endmodule
