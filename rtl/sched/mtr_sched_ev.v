// Event port: refused pushes first, then aborted jobs round robin over the tenants.

module mtr_sched_ev #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    push_ev_valid,
    push_ev_tenant,
    push_ev_code,
    push_ev_tag,
    push_ev_info,
    cq_ev_req,
    cq_ev_code,
    cq_ev_tag,
    cq_ev_info,
    cq_ev_gnt,
    sch_csr_ev_valid,
    sch_csr_ev_tenant,
    sch_csr_ev_src,
    sch_csr_ev_code,
    sch_csr_ev_tag,
    sch_csr_ev_info
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam JOB_INFO_W = D0_TYPE_W + TAG_JID_W;  // type and job id of an aborted job


  input wire clk;
  input wire rst_n;

  // SOURCES
  input wire push_ev_valid;
  input wire [TEN_W-1:0] push_ev_tenant;
  input wire [LOG_CODE_W-1:0] push_ev_code;
  input wire [LOG_TAG_W-1:0] push_ev_tag;
  input wire [LOG_INFO_W-1:0] push_ev_info;
  input wire [TEN-1:0] cq_ev_req;
  input wire [TEN*ST_CODE_W-1:0] cq_ev_code;
  input wire [TEN*D0_TAG_W-1:0] cq_ev_tag;
  input wire [TEN*JOB_INFO_W-1:0] cq_ev_info;
  output wire [TEN-1:0] cq_ev_gnt;

  // EVENT PORT
  output reg sch_csr_ev_valid;
  output reg [TEN_W-1:0] sch_csr_ev_tenant;
  output reg [LOG_SRC_W-1:0] sch_csr_ev_src;
  output reg [LOG_CODE_W-1:0] sch_csr_ev_code;
  output reg [LOG_TAG_W-1:0] sch_csr_ev_tag;
  output reg [LOG_INFO_W-1:0] sch_csr_ev_info;

  integer i;

  wire [TEN-1:0] ev_pick;
  reg [TEN_W-1:0] ev_ten;

  mtr_sched_rr #(
      .N(TEN)
  ) u_ev_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (push_ev_valid ? {TEN{1'b0}} : cq_ev_req),
      .advance(1'b1),
      .gnt    (ev_pick)
  );

  assign cq_ev_gnt = ev_pick;

  always @* begin
    ev_ten = {TEN_W{1'b0}};
    for (i = 0; i < TEN; i = i + 1) begin
      if (ev_pick[i]) ev_ten = i[TEN_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_csr_ev_valid <= 1'b0;
    end else begin
      sch_csr_ev_valid <= push_ev_valid || (ev_pick != {TEN{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (push_ev_valid) begin
      sch_csr_ev_tenant <= push_ev_tenant;
      sch_csr_ev_src    <= EL_PUSH;
      sch_csr_ev_code   <= push_ev_code;
      sch_csr_ev_tag    <= push_ev_tag;
      sch_csr_ev_info   <= push_ev_info;
    end else begin
      sch_csr_ev_tenant <= ev_ten;
      sch_csr_ev_src <= EL_JOB;
      sch_csr_ev_code <= cq_ev_code[ev_ten*ST_CODE_W+:ST_CODE_W];
      sch_csr_ev_tag <= cq_ev_tag[ev_ten*D0_TAG_W+:D0_TAG_W];
      sch_csr_ev_info <= {
        {(LOG_INFO_W - JOB_INFO_W) {1'b0}}, cq_ev_info[ev_ten*JOB_INFO_W+:JOB_INFO_W]
      };
    end
  end

endmodule
