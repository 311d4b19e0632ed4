// Bound assertions for close reports: every report ends its job with the reported status.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_close_chk #(
    parameter TEN  = 4,
    parameter ID_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire [  TEN-1:0] csr_ten_rst,
    input wire [  TEN-1:0] csr_ten_in_rst,
    input wire             io_sch_closed_valid,
    input wire [ ID_W-1:0] io_sch_closed_tenant,
    input wire [      3:0] io_sch_closed_jid,
    input wire [      3:0] io_sch_closed_status,
    input wire             io_sch_dclosed_valid,
    input wire [ ID_W-1:0] io_sch_dclosed_tenant,
    input wire [      3:0] io_sch_dclosed_jid,
    input wire [      3:0] io_sch_dclosed_status,
    input wire [  TEN-1:0] upost_valid,
    input wire [TEN*4-1:0] upost_jid,
    input wire [TEN*4-1:0] upost_status,
    input wire [  TEN-1:0] dpost_valid,
    input wire [TEN*4-1:0] dpost_jid,
    input wire [TEN*4-1:0] dpost_status
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire  [ TEN-1:0] in_reset = csr_ten_rst | csr_ten_in_rst;

  // REPORTS OF THE CYCLE BEFORE
  logic            closed_q;
  logic [ID_W-1:0] closed_tenant_q;
  logic [     3:0] closed_jid_q;
  logic [     3:0] closed_status_q;
  logic            dclosed_q;
  logic [ID_W-1:0] dclosed_tenant_q;
  logic [     3:0] dclosed_jid_q;
  logic [     3:0] dclosed_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q  <= 1'b0;
      dclosed_q <= 1'b0;
    end else begin
      closed_q  <= io_sch_closed_valid;
      dclosed_q <= io_sch_dclosed_valid;
    end
  end

  always_ff @(posedge clk) begin
    closed_tenant_q  <= io_sch_closed_tenant;
    closed_jid_q     <= io_sch_closed_jid;
    closed_status_q  <= io_sch_closed_status;
    dclosed_tenant_q <= io_sch_dclosed_tenant;
    dclosed_jid_q    <= io_sch_dclosed_jid;
    dclosed_status_q <= io_sch_dclosed_status;
  end

  wire [TEN-1:0] closed_hot = closed_q ? (TEN'(1) << closed_tenant_q) : '0;
  wire [TEN-1:0] dclosed_hot = dclosed_q ? (TEN'(1) << dclosed_tenant_q) : '0;

  // UL
  // An UL packet is complete when its close is reported, so mtr_io reports no close of a tenant
  // in soft reset, and every report posts the job's completion entry in the next cycle.
  a_ul_close_outside_reset :
  assert property (io_sch_closed_valid |-> !in_reset[io_sch_closed_tenant]);
  a_ul_post_matches_report :
  assert property (upost_valid == closed_hot);
  a_ul_post_fields :
  assert property (closed_q |-> (upost_jid[4*closed_tenant_q+:4] == closed_jid_q) &&
                   (upost_status[4*closed_tenant_q+:4] == closed_status_q));

  // DL
  // A DL close is reported after its TLAST entry is in the DL FIFO, also when a soft reset of the
  // tenant begins in between, and the entry takes the reported status.
  a_dl_post_matches_report :
  assert property (dpost_valid == dclosed_hot);
  a_dl_post_fields :
  assert property (dclosed_q |-> (dpost_jid[4*dclosed_tenant_q+:4] == dclosed_jid_q) &&
                   (dpost_status[4*dclosed_tenant_q+:4] == dclosed_status_q));

endmodule

bind mtr_sched_jobs mtr_sched_close_chk #(
    .TEN (TEN),
    .ID_W(ID_W)
) u_mtr_sched_close_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .csr_ten_rst          (csr_ten_rst),
    .csr_ten_in_rst       (csr_ten_in_rst),
    .io_sch_closed_valid  (io_sch_closed_valid),
    .io_sch_closed_tenant (io_sch_closed_tenant),
    .io_sch_closed_jid    (io_sch_closed_jid),
    .io_sch_closed_status (io_sch_closed_status),
    .io_sch_dclosed_valid (io_sch_dclosed_valid),
    .io_sch_dclosed_tenant(io_sch_dclosed_tenant),
    .io_sch_dclosed_jid   (io_sch_dclosed_jid),
    .io_sch_dclosed_status(io_sch_dclosed_status),
    .upost_valid          (upost_valid),
    .upost_jid            (upost_jid),
    .upost_status         (upost_status),
    .dpost_valid          (dpost_valid),
    .dpost_jid            (dpost_jid),
    .dpost_status         (dpost_status)
);
