// Resets the gate-level mtr_top from unknown state and checks that its control outputs are known.

`timescale 1ns / 1ps

module tb_gate_x;

  localparam ANT = 8;
  localparam LAY = 4;
  localparam TEN = 4;

  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"

  localparam HALF_PERIOD = 1.5625;
  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 200;

  reg clk;
  reg rst_n;
  reg sym_stb;
  reg slot_stb;
  reg [LANES*LANE_W-1:0] ul_ant_s_tdata;
  reg [LANES-1:0] ul_ant_s_tvalid;
  wire [LANES-1:0] ul_ant_s_tready;
  reg [LANES-1:0] ul_ant_s_tlast;
  reg [LANES*TID_W-1:0] ul_ant_s_tid;
  reg [LANES*UL_TUSER_W-1:0] ul_ant_s_tuser;
  reg [LVEC_W-1:0] est_s_tdata;
  reg est_s_tvalid;
  wire est_s_tready;
  reg est_s_tlast;
  reg [TID_W-1:0] est_s_tid;
  reg [EST_TUSER_W-1:0] est_s_tuser;
  reg [LVEC_W-1:0] lay_s_tdata;
  reg lay_s_tvalid;
  wire lay_s_tready;
  reg lay_s_tlast;
  reg [TID_W-1:0] lay_s_tid;
  reg [UL_TUSER_W-1:0] lay_s_tuser;
  wire [LANES*LANE_W-1:0] dl_ant_m_tdata;
  wire [LANES-1:0] dl_ant_m_tvalid;
  reg [LANES-1:0] dl_ant_m_tready;
  wire [LANES-1:0] dl_ant_m_tlast;
  wire [LANES*TID_W-1:0] dl_ant_m_tid;
  wire [LANES*DL_TUSER_W-1:0] dl_ant_m_tuser;
  wire [LLR_BEAT_W-1:0] llr_m_tdata;
  wire llr_m_tvalid;
  reg llr_m_tready;
  wire llr_m_tlast;
  wire [TID_W-1:0] llr_m_tdest;
  wire [LLR_TUSER_W-1:0] llr_m_tuser;
  reg [TEN-1:0] llr_credit;
  reg psel;
  reg penable;
  reg pwrite;
  reg [APB_AW-1:0] paddr;
  reg [31:0] pwdata;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [TEN-1:0] irq_tenant;
  wire irq_host;

  mtr_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sym_stb(sym_stb),
      .slot_stb(slot_stb),
      .ul_ant_s_tdata(ul_ant_s_tdata),
      .ul_ant_s_tvalid(ul_ant_s_tvalid),
      .ul_ant_s_tready(ul_ant_s_tready),
      .ul_ant_s_tlast(ul_ant_s_tlast),
      .ul_ant_s_tid(ul_ant_s_tid),
      .ul_ant_s_tuser(ul_ant_s_tuser),
      .est_s_tdata(est_s_tdata),
      .est_s_tvalid(est_s_tvalid),
      .est_s_tready(est_s_tready),
      .est_s_tlast(est_s_tlast),
      .est_s_tid(est_s_tid),
      .est_s_tuser(est_s_tuser),
      .lay_s_tdata(lay_s_tdata),
      .lay_s_tvalid(lay_s_tvalid),
      .lay_s_tready(lay_s_tready),
      .lay_s_tlast(lay_s_tlast),
      .lay_s_tid(lay_s_tid),
      .lay_s_tuser(lay_s_tuser),
      .dl_ant_m_tdata(dl_ant_m_tdata),
      .dl_ant_m_tvalid(dl_ant_m_tvalid),
      .dl_ant_m_tready(dl_ant_m_tready),
      .dl_ant_m_tlast(dl_ant_m_tlast),
      .dl_ant_m_tid(dl_ant_m_tid),
      .dl_ant_m_tuser(dl_ant_m_tuser),
      .llr_m_tdata(llr_m_tdata),
      .llr_m_tvalid(llr_m_tvalid),
      .llr_m_tready(llr_m_tready),
      .llr_m_tlast(llr_m_tlast),
      .llr_m_tdest(llr_m_tdest),
      .llr_m_tuser(llr_m_tuser),
      .llr_credit(llr_credit),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq_tenant(irq_tenant),
      .irq_host(irq_host)
  );

  integer errors;
  integer cycle;

  // CONTROL OUTPUTS
  task check_known;
    begin
      if (^ul_ant_s_tready === 1'bx) report("ul_ant_s_tready", ul_ant_s_tready);
      if (^dl_ant_m_tvalid === 1'bx) report("dl_ant_m_tvalid", dl_ant_m_tvalid);
      if (^dl_ant_m_tlast === 1'bx) report("dl_ant_m_tlast", dl_ant_m_tlast);
      if (^irq_tenant === 1'bx) report("irq_tenant", irq_tenant);
      if (est_s_tready === 1'bx) report("est_s_tready", est_s_tready);
      if (lay_s_tready === 1'bx) report("lay_s_tready", lay_s_tready);
      if (llr_m_tvalid === 1'bx) report("llr_m_tvalid", llr_m_tvalid);
      if (llr_m_tlast === 1'bx) report("llr_m_tlast", llr_m_tlast);
      if (^llr_m_tdest === 1'bx) report("llr_m_tdest", llr_m_tdest);
      if (pready === 1'bx) report("pready", pready);
      if (pslverr === 1'bx) report("pslverr", pslverr);
      if (irq_host === 1'bx) report("irq_host", irq_host);
    end
  endtask

  task report(input [8*16-1:0] name, input [31:0] value);
    begin
      $display("FAIL cycle %0d after reset: %0s is %b", cycle, name, value);
      errors = errors + 1;
    end
  endtask

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // STIMULUS
  // Every input is driven to a known idle value from time zero. The design state and the
  // memories start unknown.
  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    sym_stb = 1'b0;
    slot_stb = 1'b0;
    ul_ant_s_tdata = {LANES * LANE_W{1'b0}};
    ul_ant_s_tvalid = {LANES{1'b0}};
    ul_ant_s_tlast = {LANES{1'b0}};
    ul_ant_s_tid = {LANES * TID_W{1'b0}};
    ul_ant_s_tuser = {LANES * UL_TUSER_W{1'b0}};
    est_s_tdata = {LVEC_W{1'b0}};
    est_s_tvalid = 1'b0;
    est_s_tlast = 1'b0;
    est_s_tid = {TID_W{1'b0}};
    est_s_tuser = {EST_TUSER_W{1'b0}};
    lay_s_tdata = {LVEC_W{1'b0}};
    lay_s_tvalid = 1'b0;
    lay_s_tlast = 1'b0;
    lay_s_tid = {TID_W{1'b0}};
    lay_s_tuser = {UL_TUSER_W{1'b0}};
    dl_ant_m_tready = {LANES{1'b1}};
    llr_m_tready = 1'b1;
    llr_credit = {TEN{1'b0}};
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = {APB_AW{1'b0}};
    pwdata = 32'd0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Outputs are sampled half a cycle after each edge, from the first edge after reset.
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk) check_known;
    end

    if (errors == 0) begin
      $display("PASS every control output known for %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $display("FAIL %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
