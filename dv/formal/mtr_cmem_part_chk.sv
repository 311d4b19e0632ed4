// Partition and collision rules of the coefficient memory, checked from its ports.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_cmem_part_chk #(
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
    input wire                       cm_flt_fault,
    input wire [          TEN_W-1:0] cm_flt_fault_tenant,
    input wire [            TEN-1:0] cm_csr_cnt_rdfault,
    input wire [            TEN-1:0] cm_csr_cnt_wrfault,
    input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_base,
    input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_limit,
    input wire [      CMEM_SUBS-1:0] sram_ce,
    input wire [      CMEM_SUBS-1:0] sram_we
);

  localparam BOUND_W = CMEM_AW + 1;

  function automatic inside_partition(input [TEN*BOUND_W-1:0] base_all,
                                      input [TEN*BOUND_W-1:0] limit_all, input [TEN_W-1:0] tenant,
                                      input [CMEM_AW-1:0] addr);
    reg [BOUND_W-1:0] base;
    reg [BOUND_W-1:0] limit;
    begin
      base = base_all[tenant*BOUND_W+:BOUND_W];
      limit = limit_all[tenant*BOUND_W+:BOUND_W];
      inside_partition = ({1'b0, addr} >= base) && ({1'b0, addr} < limit);
    end
  endfunction


  // ACCESS HISTORY FROM THE PORTS
  reg rd_valid_q1;
  reg rd_valid_q2;
  reg wr_valid_q1;
  reg wr_valid_q2;
  reg [TEN_W-1:0] rd_tenant_q1;
  reg [TEN_W-1:0] rd_tenant_q2;
  reg [CMEM_AW-1:0] rd_addr_q1;
  reg rd_inside_q2;
  reg [TEN_W-1:0] wr_tenant_q1;
  reg [TEN_W-1:0] wr_tenant_q2;
  reg [CMEM_AW-1:0] wr_addr_q1;
  reg wr_inside_q2;

  // The partition is the one of the cycle in which the access reaches its sub-bank.
  wire rd_inside_q1 = inside_partition(
      csr_host_cmem_base, csr_host_cmem_limit, rd_tenant_q1, rd_addr_q1
  );
  wire wr_inside_q1 = inside_partition(
      csr_host_cmem_base, csr_host_cmem_limit, wr_tenant_q1, wr_addr_q1
  );
  wire [CMEM_SUB_W-1:0] rd_sub_q1 = rd_addr_q1[CMEM_SUB_W-1:0];
  wire [CMEM_SUB_W-1:0] wr_sub_q1 = wr_addr_q1[CMEM_SUB_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q1  <= 1'b0;
      rd_valid_q2  <= 1'b0;
      wr_valid_q1  <= 1'b0;
      wr_valid_q2  <= 1'b0;
      rd_tenant_q1 <= {TEN_W{1'b0}};
      rd_tenant_q2 <= {TEN_W{1'b0}};
      rd_addr_q1   <= {CMEM_AW{1'b0}};
      rd_inside_q2 <= 1'b0;
      wr_tenant_q1 <= {TEN_W{1'b0}};
      wr_tenant_q2 <= {TEN_W{1'b0}};
      wr_addr_q1   <= {CMEM_AW{1'b0}};
      wr_inside_q2 <= 1'b0;
    end else begin
      rd_valid_q1  <= ap_cm_rd_valid;
      rd_valid_q2  <= rd_valid_q1;
      wr_valid_q1  <= wr_take;
      wr_valid_q2  <= wr_valid_q1;
      rd_tenant_q1 <= ap_cm_rd_tenant;
      rd_tenant_q2 <= rd_tenant_q1;
      rd_addr_q1   <= ap_cm_rd_addr;
      rd_inside_q2 <= rd_inside_q1;
      wr_tenant_q1 <= flt_cm_wr_tenant;
      wr_tenant_q2 <= wr_tenant_q1;
      wr_addr_q1   <= flt_cm_wr_addr;
      wr_inside_q2 <= wr_inside_q1;
    end
  end

  // READ WINS OVER WRITE
  a_wr_take_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take == (flt_cm_wr_valid && !(ap_cm_rd_valid && (ap_cm_rd_addr[CMEM_SUB_W-1:0] ==
      flt_cm_wr_addr[CMEM_SUB_W-1:0]))));
  a_rd_never_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) cm_ap_rd_valid == rd_valid_q2);
  a_one_access_per_sub :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_valid_q1 && wr_valid_q1 && (rd_sub_q1 == wr_sub_q1)));

  // REFUSED OUTSIDE THE PARTITION
  a_rd_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_ap_rd_fault == (rd_valid_q2 && !rd_inside_q2));
  a_rd_fault_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cm_ap_rd_fault || (cm_ap_rd_data == {CMEM_W{1'b0}}));
  a_wr_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_flt_fault == (wr_valid_q2 && !wr_inside_q2));
  a_wr_fault_tenant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cm_flt_fault || (cm_flt_fault_tenant == wr_tenant_q2));

  genvar gt;
  genvar gs;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_ten
      a_rd_count_own :
      assert property (@(posedge clk) disable iff (!rst_n)
          cm_csr_cnt_rdfault[gt] == (rd_valid_q2 && !rd_inside_q2 && (rd_tenant_q2 == gt)));
      a_wr_count_own :
      assert property (@(posedge clk) disable iff (!rst_n)
          cm_csr_cnt_wrfault[gt] == (wr_valid_q2 && !wr_inside_q2 && (wr_tenant_q2 == gt)));
    end

    // NO SUB-BANK ENABLED OUTSIDE THE PARTITION
    for (gs = 0; gs < CMEM_SUBS; gs = gs + 1) begin : g_sub
      wire rd_here = rd_valid_q1 && rd_inside_q1 && (rd_sub_q1 == gs);
      wire wr_here = wr_valid_q1 && wr_inside_q1 && (wr_sub_q1 == gs);
      a_sub_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sram_ce[gs] && !sram_we[gs]) == rd_here);
      a_sub_write :
      assert property (@(posedge clk) disable iff (!rst_n) sram_we[gs] == wr_here);
    end
  endgenerate

`ifndef FORMAL
  a_rd_fault_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_cm_rd_valid ##1 !rd_inside_q1 |=> cm_ap_rd_valid && cm_ap_rd_fault &&
      cm_ap_rd_data == '0);
  a_wr_fault_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take ##1 !wr_inside_q1 |=> cm_flt_fault && cm_flt_fault_tenant == wr_tenant_q2);
  a_rd_answer_seq :
  assert property (@(posedge clk) disable iff (!rst_n) ap_cm_rd_valid |-> ##2 cm_ap_rd_valid);
`endif

endmodule

bind mtr_cmem mtr_cmem_part_chk #(
    .TEN       (TEN),
    .TEN_W     (TEN_W),
    .CMEM_AW   (CMEM_AW),
    .CMEM_W    (CMEM_W),
    .CMEM_SUBS (CMEM_SUBS),
    .CMEM_SUB_W(CMEM_SUB_W)
) u_mtr_cmem_part_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ap_cm_rd_valid     (ap_cm_rd_valid),
    .ap_cm_rd_tenant    (ap_cm_rd_tenant),
    .ap_cm_rd_addr      (ap_cm_rd_addr),
    .cm_ap_rd_valid     (cm_ap_rd_valid),
    .cm_ap_rd_fault     (cm_ap_rd_fault),
    .cm_ap_rd_data      (cm_ap_rd_data),
    .flt_cm_wr_valid    (flt_cm_wr_valid),
    .wr_take            (wr_take),
    .flt_cm_wr_tenant   (flt_cm_wr_tenant),
    .flt_cm_wr_addr     (flt_cm_wr_addr),
    .cm_flt_fault       (cm_flt_fault),
    .cm_flt_fault_tenant(cm_flt_fault_tenant),
    .cm_csr_cnt_rdfault (cm_csr_cnt_rdfault),
    .cm_csr_cnt_wrfault (cm_csr_cnt_wrfault),
    .csr_host_cmem_base (csr_host_cmem_base),
    .csr_host_cmem_limit(csr_host_cmem_limit),
    .sram_ce            (sram_ce),
    .sram_we            (sram_we)
);
