// State memories of one tile lane of the ADMM batches, with the write-back's output registers.

module mtr_admm_bank #(
    parameter ROWS   = 96,
    parameter VEC_W  = 512,  // one layer vector
    parameter DIFF_W = 544   // d of one layer vector
) (
    clk,
    rst_n,
    m_we,
    m_waddr,
    m_wdata,
    m_re,
    m_raddr,
    m_rdata,
    d_re,
    d_raddr,
    d_rdata,
    lam_re,
    lam_raddr,
    lam_rdata,
    state_we,
    final_we,
    state_waddr,
    lam_wdata,
    diff_wdata,
    final_wdata,
    final_re,
    final_raddr,
    final_rdata
);

  localparam ROW_W = $clog2(ROWS);

  input wire clk;
  input wire rst_n;

  // MATCHED FILTER
  input wire m_we;
  input wire [ROW_W-1:0] m_waddr;
  input wire [VEC_W-1:0] m_wdata;
  input wire m_re;
  input wire [ROW_W-1:0] m_raddr;
  output wire [VEC_W-1:0] m_rdata;

  // ITERATION STATE
  input wire d_re;
  input wire [ROW_W-1:0] d_raddr;
  output wire [DIFF_W-1:0] d_rdata;
  input wire lam_re;
  input wire [ROW_W-1:0] lam_raddr;
  output wire [VEC_W-1:0] lam_rdata;

  // WRITE-BACK, one cycle before the write
  input wire state_we;
  input wire final_we;
  input wire [ROW_W-1:0] state_waddr;
  input wire [VEC_W-1:0] lam_wdata;
  input wire [DIFF_W-1:0] diff_wdata;
  input wire [VEC_W-1:0] final_wdata;

  // DRAIN
  input wire final_re;
  input wire [ROW_W-1:0] final_raddr;
  output wire [VEC_W-1:0] final_rdata;

  // WRITE REGISTERS
  // Each lane keeps its own copy of the write controls, so no register drives the macros of
  // more than one lane.
  reg state_we_q;
  reg final_we_q;
  reg [ROW_W-1:0] waddr_q;
  reg [VEC_W-1:0] lam_wdata_q;
  reg [DIFF_W-1:0] diff_wdata_q;
  reg [VEC_W-1:0] final_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_we_q <= 1'b0;
      final_we_q <= 1'b0;
    end else begin
      state_we_q <= state_we;
      final_we_q <= final_we;
    end
  end

  always @(posedge clk) begin
    waddr_q       <= state_waddr;
    lam_wdata_q   <= lam_wdata;
    diff_wdata_q  <= diff_wdata;
    final_wdata_q <= final_wdata;
  end

  // MEMORIES
  mtr_sram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(VEC_W)
  ) u_m_ram (
      .clk  (clk),
      .we   (m_we),
      .waddr(m_waddr),
      .wdata(m_wdata),
      .re   (m_re),
      .raddr(m_raddr),
      .rdata(m_rdata)
  );

  mtr_sram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(VEC_W)
  ) u_lambda_ram (
      .clk  (clk),
      .we   (state_we_q),
      .waddr(waddr_q),
      .wdata(lam_wdata_q),
      .re   (lam_re),
      .raddr(lam_raddr),
      .rdata(lam_rdata)
  );

  mtr_sram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(DIFF_W)
  ) u_diff_ram (
      .clk  (clk),
      .we   (state_we_q),
      .waddr(waddr_q),
      .wdata(diff_wdata_q),
      .re   (d_re),
      .raddr(d_raddr),
      .rdata(d_rdata)
  );

  mtr_sram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(VEC_W)
  ) u_final_ram (
      .clk  (clk),
      .we   (final_we_q),
      .waddr(waddr_q),
      .wdata(final_wdata_q),
      .re   (final_re),
      .raddr(final_raddr),
      .rdata(final_rdata)
  );

endmodule
