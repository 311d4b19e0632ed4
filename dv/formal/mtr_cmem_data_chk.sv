// Read-after-write data of the coefficient memory for the latest write.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_cmem_data_chk #(
    parameter TEN = 4,
    parameter TEN_W = 2,
    parameter CMEM_AW = 13,
    parameter CMEM_W = 1024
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
    input wire [TEN*(CMEM_AW+1)-1:0] csr_host_cmem_limit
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

  // SRAM STAGE OF EACH ACCESS
  reg               rd_valid_q1;
  reg [  TEN_W-1:0] rd_tenant_q1;
  reg [CMEM_AW-1:0] rd_addr_q1;
  reg               wr_valid_q1;
  reg [  TEN_W-1:0] wr_tenant_q1;
  reg [CMEM_AW-1:0] wr_addr_q1;
  reg [ CMEM_W-1:0] wr_data_q1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q1 <= 1'b0;
      wr_valid_q1 <= 1'b0;
    end else begin
      rd_valid_q1 <= ap_cm_rd_valid;
      wr_valid_q1 <= wr_take;
    end
  end

  always @(posedge clk) begin
    rd_tenant_q1 <= ap_cm_rd_tenant;
    rd_addr_q1   <= ap_cm_rd_addr;
    wr_tenant_q1 <= flt_cm_wr_tenant;
    wr_addr_q1   <= flt_cm_wr_addr;
    wr_data_q1   <= flt_cm_wr_data;
  end

  wire rd_go_q1 = rd_valid_q1 && inside_partition(
      csr_host_cmem_base, csr_host_cmem_limit, rd_tenant_q1, rd_addr_q1
  );
  wire wr_go_q1 = wr_valid_q1 && inside_partition(
      csr_host_cmem_base, csr_host_cmem_limit, wr_tenant_q1, wr_addr_q1
  );

  // LAST WRITE
  // The word of the latest write is tracked, so every write is checked until the next one.
  reg watch_valid;
  reg [CMEM_AW-1:0] watch_addr;
  reg [CMEM_W-1:0] watch_data;
  reg check_q2;
  reg [CMEM_W-1:0] expect_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid <= 1'b0;
      watch_addr  <= {CMEM_AW{1'b0}};
      watch_data  <= {CMEM_W{1'b0}};
      check_q2    <= 1'b0;
      expect_q2   <= {CMEM_W{1'b0}};
    end else begin
      if (wr_go_q1) begin
        watch_valid <= 1'b1;
        watch_addr  <= wr_addr_q1;
        watch_data  <= wr_data_q1;
      end
      check_q2  <= rd_go_q1 && watch_valid && (rd_addr_q1 == watch_addr);
      expect_q2 <= watch_data;
    end
  end

  // READ RETURNS THE LAST WRITE
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check_q2 || (cm_ap_rd_valid && !cm_ap_rd_fault && (cm_ap_rd_data == expect_q2)));

`ifndef FORMAL
  a_read_data_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_q2 |-> cm_ap_rd_valid && !cm_ap_rd_fault && cm_ap_rd_data == expect_q2);
`endif

endmodule

bind mtr_cmem mtr_cmem_data_chk #(
    .TEN    (TEN),
    .TEN_W  (TEN_W),
    .CMEM_AW(CMEM_AW),
    .CMEM_W (CMEM_W)
) u_mtr_cmem_data_chk (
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
    .flt_cm_wr_data     (flt_cm_wr_data),
    .csr_host_cmem_base (csr_host_cmem_base),
    .csr_host_cmem_limit(csr_host_cmem_limit)
);
