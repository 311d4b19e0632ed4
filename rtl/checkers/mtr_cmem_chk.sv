// Bound assertions for the coefficient memory: handshakes and the partition invariant.

module mtr_cmem_chk #(
    parameter TEN = 4,
    parameter TEN_W = 2,
    parameter CMEM_AW = 13,
    parameter CMEM_W = 1024,
    parameter CMEM_SUBS = 32,
    parameter CMEM_SUB_W = 5
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       ap_cm_rd_valid,
    input wire [          TEN_W-1:0] ap_cm_rd_tenant,
    input wire [        CMEM_AW-1:0] ap_cm_rd_addr,
    input wire                       cm_ap_rd_valid,
    input wire                       cm_ap_rd_fault,
    input wire [         CMEM_W-1:0] cm_ap_rd_data,
    input wire                       flt_cm_wr_valid,
    input wire                       wr_take,
    input wire [          TEN_W-1:0] flt_cm_wr_tenant,
    input wire [        CMEM_AW-1:0] flt_cm_wr_addr,
    input wire [         CMEM_W-1:0] flt_cm_wr_data,
    input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_base,
    input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_limit,
    input wire                       rd_valid_s1,
    input wire [          TEN_W-1:0] rd_tenant_s1,
    input wire [        CMEM_AW-1:0] rd_addr_s1,
    input wire                       wr_valid_s1,
    input wire [          TEN_W-1:0] wr_tenant_s1,
    input wire [        CMEM_AW-1:0] wr_addr_s1,
    input wire [      CMEM_SUBS-1:0] sram_ce,
    input wire [      CMEM_SUBS-1:0] sram_we
);

  localparam BOUND_W = CMEM_AW + 1;

  function automatic logic in_partition(input logic [TEN_W-1:0] tenant,
                                        input logic [CMEM_AW-1:0] addr);
    logic [BOUND_W-1:0] base;
    logic [BOUND_W-1:0] limit;
    base  = csr_host_cmem_base[tenant*BOUND_W+:BOUND_W];
    limit = csr_host_cmem_limit[tenant*BOUND_W+:BOUND_W];
    return ({1'b0, addr} >= base) && ({1'b0, addr} < limit);
  endfunction

  // RESET HISTORY
  // Registered so that the $past terms skip the first cycle after reset. rst_n itself
  // also disables, because live holds its power-on value until the first edge in reset.
  logic [1:0] live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 2'b00;
    end else begin
      live <= {live[0], 1'b1};
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !live[0]);

  wire wr_wait = flt_cm_wr_valid && !wr_take;
  wire [TEN_W+CMEM_AW+CMEM_W-1:0] wr_payload = {flt_cm_wr_tenant, flt_cm_wr_addr, flt_cm_wr_data};
  wire [TEN_W+CMEM_AW-1:0] rd_request = {ap_cm_rd_tenant, ap_cm_rd_addr};
  wire [TEN_W+CMEM_AW-1:0] wr_request = {flt_cm_wr_tenant, flt_cm_wr_addr};
  wire [TEN_W+CMEM_AW-1:0] rd_stage = {rd_tenant_s1, rd_addr_s1};
  wire [TEN_W+CMEM_AW-1:0] wr_stage = {wr_tenant_s1, wr_addr_s1};
  wire [CMEM_SUB_W-1:0] rd_sub = ap_cm_rd_addr[CMEM_SUB_W-1:0];
  wire [CMEM_SUB_W-1:0] wr_sub = flt_cm_wr_addr[CMEM_SUB_W-1:0];
  wire [CMEM_SUB_W-1:0] rd_sub_s1 = rd_addr_s1[CMEM_SUB_W-1:0];
  wire [CMEM_SUB_W-1:0] wr_sub_s1 = wr_addr_s1[CMEM_SUB_W-1:0];
  wire rd_inside_s1 = in_partition(rd_tenant_s1, rd_addr_s1);
  wire wr_inside_s1 = in_partition(wr_tenant_s1, wr_addr_s1);

  // WRITE WAITS ONLY FOR A READ ON ITS SUB-BANK
  a_wr_take_rule :
  assert property (wr_take == (flt_cm_wr_valid && !(ap_cm_rd_valid && rd_sub == wr_sub)));

  // WRITE PAYLOAD HELD WHILE WAITING
  a_wr_hold :
  assert property (wr_wait |=> flt_cm_wr_valid && $stable(wr_payload));

  // REQUESTS REACH THE SRAM STAGE UNCHANGED
  a_rd_stage_valid :
  assert property (rd_valid_s1 == $past(ap_cm_rd_valid));
  a_rd_stage_request :
  assert property (rd_valid_s1 |-> rd_stage == $past(rd_request));
  a_wr_stage_valid :
  assert property (wr_valid_s1 == $past(wr_take));
  a_wr_stage_request :
  assert property (wr_valid_s1 |-> wr_stage == $past(wr_request));

  // READ ANSWER TWO CYCLES LATER
  a_rd_latency :
  assert property (live[1] |-> cm_ap_rd_valid == $past(ap_cm_rd_valid, 2));
  a_fault_valid :
  assert property (cm_ap_rd_fault |-> cm_ap_rd_valid);
  a_fault_zero :
  assert property (cm_ap_rd_fault |-> cm_ap_rd_data == '0);

  // ONE ACCESS PER SUB-BANK
  a_one_access :
  assert property (!(rd_valid_s1 && wr_valid_s1 && rd_sub_s1 == wr_sub_s1));

  // NO ACCESS CROSSES A PARTITION
  for (genvar gs = 0; gs < CMEM_SUBS; gs++) begin : g_sub
    a_read_inside :
    assert property (sram_ce[gs] && !sram_we[gs] |-> rd_valid_s1 && rd_sub_s1 == gs && rd_inside_s1);
    a_write_inside :
    assert property (sram_we[gs] |-> wr_valid_s1 && wr_sub_s1 == gs && wr_inside_s1);
  end

endmodule

bind mtr_cmem mtr_cmem_chk #(
    .TEN(TEN),
    .TEN_W(TEN_W),
    .CMEM_AW(CMEM_AW),
    .CMEM_W(CMEM_W),
    .CMEM_SUBS(CMEM_SUBS),
    .CMEM_SUB_W(CMEM_SUB_W)
) u_mtr_cmem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ap_cm_rd_valid(ap_cm_rd_valid),
    .ap_cm_rd_tenant(ap_cm_rd_tenant),
    .ap_cm_rd_addr(ap_cm_rd_addr),
    .cm_ap_rd_valid(cm_ap_rd_valid),
    .cm_ap_rd_fault(cm_ap_rd_fault),
    .cm_ap_rd_data(cm_ap_rd_data),
    .flt_cm_wr_valid(flt_cm_wr_valid),
    .wr_take        (wr_take),
    .flt_cm_wr_tenant(flt_cm_wr_tenant),
    .flt_cm_wr_addr(flt_cm_wr_addr),
    .flt_cm_wr_data(flt_cm_wr_data),
    .csr_host_cmem_base(csr_host_cmem_base),
    .csr_host_cmem_limit(csr_host_cmem_limit),
    .rd_valid_s1(rd_valid_s1),
    .rd_tenant_s1(rd_tenant_s1),
    .rd_addr_s1(rd_addr_s1),
    .wr_valid_s1(wr_valid_s1),
    .wr_tenant_s1(wr_tenant_s1),
    .wr_addr_s1(wr_addr_s1),
    .sram_ce(sram_ce),
    .sram_we(sram_we)
);
