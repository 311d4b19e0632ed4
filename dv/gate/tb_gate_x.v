// Resets mtr_top from unknown state and checks its control outputs in and after reset.

`timescale 1ns / 1ps

module tb_gate_x;

  localparam ANT = 8;
  localparam LAY = 4;
  localparam TEN = 4;

  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"

  localparam HALF_PERIOD = 1.5625;
  localparam RESET_CYCLES = 8;
  localparam SYNC_CYCLES = 2;  // release synchronizer
  localparam CHECK_CYCLES = 200;
  localparam APB_WAIT_CYCLES = 4;
  localparam [31:0] HOST_ID = 32'h4D545201;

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

  mtr_top #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_dut (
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
  integer wait_cycles;

  // RESET VALUES
  // While rst_n is low and for the synchronizer cycles after it rises, no port is ready, no
  // output is valid, prdata is zero and no interrupt is raised.
  task check_reset;
    begin
      if (ul_ant_s_tready !== {LANES{1'b0}}) report("ul_ant_s_tready", ul_ant_s_tready);
      if (est_s_tready !== 1'b0) report("est_s_tready", est_s_tready);
      if (lay_s_tready !== 1'b0) report("lay_s_tready", lay_s_tready);
      if (dl_ant_m_tvalid !== {LANES{1'b0}}) report("dl_ant_m_tvalid", dl_ant_m_tvalid);
      if (llr_m_tvalid !== 1'b0) report("llr_m_tvalid", llr_m_tvalid);
      if (pready !== 1'b0) report("pready", pready);
      if (prdata !== 32'd0) report("prdata", prdata);
      if (irq_tenant !== {TEN{1'b0}}) report("irq_tenant", irq_tenant);
      if (irq_host !== 1'b0) report("irq_host", irq_host);
    end
  endtask

  // CONTROL OUTPUTS
  task check_known;
    begin
      if (^ul_ant_s_tready === 1'bx) report("ul_ant_s_tready", ul_ant_s_tready);
      if (est_s_tready === 1'bx) report("est_s_tready", est_s_tready);
      if (lay_s_tready === 1'bx) report("lay_s_tready", lay_s_tready);
      if (^dl_ant_m_tvalid === 1'bx) report("dl_ant_m_tvalid", dl_ant_m_tvalid);
      if (^dl_ant_m_tlast === 1'bx) report("dl_ant_m_tlast", dl_ant_m_tlast);
      if (llr_m_tvalid === 1'bx) report("llr_m_tvalid", llr_m_tvalid);
      if (llr_m_tlast === 1'bx) report("llr_m_tlast", llr_m_tlast);
      if (^llr_m_tdest === 1'bx) report("llr_m_tdest", llr_m_tdest);
      if (pready === 1'bx) report("pready", pready);
      if (pslverr === 1'bx) report("pslverr", pslverr);
      if (^irq_tenant === 1'bx) report("irq_tenant", irq_tenant);
      if (irq_host === 1'bx) report("irq_host", irq_host);
    end
  endtask

  task report(input [8*16-1:0] name, input [31:0] value);
    begin
      $display("FAIL %0d rising edges after rst_n rose: %0s is %b", cycle, name, value);
      errors = errors + 1;
    end
  endtask

  // One clock cycle. Inputs change and outputs are sampled at the falling edge, and cycle
  // counts the rising edges since rst_n rose. The first falling edge follows the first rising
  // edge, before which a flop whose reset was low at power-up has seen no reset event.
  task next_cycle;
    begin
      @(negedge clk);
      if (rst_n) cycle = cycle + 1;
      if (cycle < SYNC_CYCLES) check_reset;
      else check_known;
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

    repeat (RESET_CYCLES) next_cycle;
    rst_n = 1'b1;
    repeat (SYNC_CYCLES) next_cycle;

    // ID READ IN THE FIRST CYCLE AFTER RESET
    psel = 1'b1;
    next_cycle;
    penable = 1'b1;
    wait_cycles = 0;
    next_cycle;
    while (pready !== 1'b1 && wait_cycles < APB_WAIT_CYCLES) begin
      wait_cycles = wait_cycles + 1;
      next_cycle;
    end
    if (pready !== 1'b1) begin
      $display("FAIL ID read not completed after %0d wait states", wait_cycles);
      errors = errors + 1;
    end else if (prdata !== HOST_ID || pslverr !== 1'b0) begin
      $display("FAIL ID read returned %h with pslverr %b", prdata, pslverr);
      errors = errors + 1;
    end
    psel = 1'b0;
    penable = 1'b0;

    while (cycle <= CHECK_CYCLES) next_cycle;

    if (errors == 0) begin
      $display("PASS every control output known for %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $display("FAIL %0d checks failed", errors);
    end
    $finish;
  end

endmodule
