// Downlink antenna vector FIFO feeding the four dl_ant_m lanes.

module mtr_io_dlq #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    term_we,
    term_tid,
    term_user,
    vec_we,
    vec_data,
    vec_tid,
    vec_user,
    vec_last,
    stored,
    dl_ant_m_tdata,
    dl_ant_m_tvalid,
    dl_ant_m_tready,
    dl_ant_m_tlast,
    dl_ant_m_tid,
    dl_ant_m_tuser
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIDE_W = TID_W + DL_TUSER_W + 2;  // {zero, last, user, tid}
  localparam ENTRY_W = AVEC_W + SIDE_W - 1;  // {last, user, tid, vector}
  localparam AW = $clog2(DLQ_DEPTH);

  input wire clk;
  input wire rst_n;

  // WRITES, the terminating entry first when both are written
  input wire term_we;
  input wire [TID_W-1:0] term_tid;
  input wire [DL_TUSER_W-1:0] term_user;
  input wire vec_we;
  input wire [AVEC_W-1:0] vec_data;
  input wire [TID_W-1:0] vec_tid;
  input wire [DL_TUSER_W-1:0] vec_user;
  input wire vec_last;
  output reg [AW:0] stored;

  // LANES
  output wire [LANES*LANE_W-1:0] dl_ant_m_tdata;
  output wire [LANES-1:0] dl_ant_m_tvalid;
  input wire [LANES-1:0] dl_ant_m_tready;
  output wire [LANES-1:0] dl_ant_m_tlast;
  output wire [LANES*TID_W-1:0] dl_ant_m_tid;
  output wire [LANES*DL_TUSER_W-1:0] dl_ant_m_tuser;

  // STORAGE
  // A terminating entry has no vector, so only its sideband is kept, in flops with two write
  // ports. The vector SRAM then needs a single write port.
  reg  [     AW-1:0] wr_ptr;
  reg  [     AW-1:0] rd_ptr;
  reg  [ SIDE_W-1:0] side      [0:DLQ_DEPTH-1];
  reg  [ SIDE_W-1:0] side_rd;
  wire [ AVEC_W-1:0] vec_rdata;
  wire [ENTRY_W-1:0] ram_rdata;
  wire [     AW-1:0] vec_addr = wr_ptr + {{(AW - 1) {1'b0}}, term_we};

  // OUTPUT STAGES
  reg                read_pend;
  reg                next_valid;
  reg  [ENTRY_W-1:0] next_entry;
  reg                out_valid;
  reg  [ENTRY_W-1:0] out_entry;
  reg  [  LANES-1:0] lane_pend;

  wire [        1:0] push = {1'b0, term_we} + {1'b0, vec_we};
  wire               out_done = out_valid && (&(~lane_pend | dl_ant_m_tready));
  wire               out_free = !out_valid || out_done;
  wire [        1:0] held = {1'b0, read_pend} + {1'b0, next_valid} + {1'b0, out_valid && !out_done};
  wire               issue = (stored != {(AW + 1) {1'b0}}) && (held < 2'd2);

  mtr_sram_1r1w #(
      .DEPTH(DLQ_DEPTH),
      .WIDTH(AVEC_W)
  ) u_queue (
      .clk  (clk),
      .we   (vec_we),
      .waddr(vec_addr),
      .wdata(vec_data),
      .re   (issue),
      .raddr(rd_ptr),
      .rdata(vec_rdata)
  );

  // SIDEBAND
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < DLQ_DEPTH; e = e + 1) begin
        side[e] <= {SIDE_W{1'b0}};
      end
      side_rd <= {SIDE_W{1'b0}};
    end else begin
      if (term_we) begin
        side[wr_ptr] <= {1'b1, 1'b1, term_user, term_tid};
      end
      if (vec_we) begin
        side[vec_addr] <= {1'b0, vec_last, vec_user, vec_tid};
      end
      if (issue) begin
        side_rd <= side[rd_ptr];
      end
    end
  end

  assign ram_rdata = {
    side_rd[SIDE_W-2:0], side_rd[SIDE_W-1] ? {AVEC_W{1'b0}} : vec_rdata
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= {AW{1'b0}};
      rd_ptr     <= {AW{1'b0}};
      stored     <= {(AW + 1) {1'b0}};
      read_pend  <= 1'b0;
      next_valid <= 1'b0;
      out_valid  <= 1'b0;
      lane_pend  <= {LANES{1'b0}};
    end else begin
      wr_ptr <= wr_ptr + {{(AW - 2) {1'b0}}, push};
      if (issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored    <= stored + {{(AW - 1) {1'b0}}, push} - {{AW{1'b0}}, issue};
      read_pend <= issue;

      // each lane holds its beat until its own TREADY
      if (out_valid) begin
        lane_pend <= lane_pend & ~dl_ant_m_tready;
      end
      if (out_free && next_valid) begin
        out_valid  <= 1'b1;
        lane_pend  <= {LANES{1'b1}};
        next_valid <= read_pend;
      end else if (out_free && read_pend) begin
        out_valid <= 1'b1;
        lane_pend <= {LANES{1'b1}};
      end else begin
        if (out_done) begin
          out_valid <= 1'b0;
        end
        if (read_pend) begin
          next_valid <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (out_free && next_valid) begin
      out_entry <= next_entry;
    end else if (out_free && read_pend) begin
      out_entry <= ram_rdata;
    end
    if (read_pend && !(out_free && !next_valid)) begin
      next_entry <= ram_rdata;
    end
  end

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign dl_ant_m_tdata[LANE_W*g+:LANE_W] = out_entry[LANE_W*g+:LANE_W];
      assign dl_ant_m_tvalid[g] = out_valid && lane_pend[g];
      // out_entry has no reset, so TLAST is gated to be known out of reset.
      assign dl_ant_m_tlast[g] = out_valid && out_entry[ENTRY_W-1];
      assign dl_ant_m_tid[TID_W*g+:TID_W] = out_entry[AVEC_W+:TID_W];
      assign dl_ant_m_tuser[DL_TUSER_W*g+:DL_TUSER_W] = out_entry[AVEC_W+TID_W+:DL_TUSER_W];
    end
  endgenerate

endmodule
