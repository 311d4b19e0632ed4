// Bound assertions of the APB slave, the descriptor push handshake and the tenant enable rule.

module mtr_csr_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic csr_sch_push_valid,
    input logic sch_csr_push_done,
    input logic [1:0] csr_state,
    input logic csr_dlo_rd_valid,
    input logic [TEN-1:0] csr_ten_en,
    input logic [TEN*12-1:0] csr_host_aing_size,
    input logic [TEN*12-1:0] csr_host_ling_size,
    input logic [TEN*8-1:0] host_rate,
    input logic [15:0] host_backlog
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] ST_PUSH = 2'd1;

  // APB RESPONSE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // PUSH HANDSHAKE
  a_push_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sch_push_valid |=> !csr_sch_push_valid);

  a_push_waits :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sch_push_valid |=> (csr_state == ST_PUSH));

  a_done_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) sch_csr_push_done |-> (csr_state == ST_PUSH));

  // DL COUNTER READS, in the first access cycle
  a_dl_read_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dlo_rd_valid |-> psel && penable && (csr_state == 2'd3));

  // TENANT ENABLE
  // Recomputed from the host registers whenever a tenant is newly enabled.
  logic [TEN-1:0] en_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q <= '0;
    end else begin
      en_q <= csr_ten_en;
    end
  end

  logic rule_ok;
  always_comb begin
    int need;
    rule_ok = 1'b1;
    for (int t = 0; t < TEN; t++) begin
      need = 96 + (int'(host_rate[t*8+:8]) * int'(host_backlog) + 255) / 256;
      if (csr_ten_en[t] && !en_q[t] &&
          ((int'(csr_host_aing_size[t*12+:12]) < need) || (int'(csr_host_ling_size[t*12+:12]) < need))) begin
        rule_ok = 1'b0;
      end
    end
  end

  a_enable_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ((csr_ten_en & ~en_q) != '0) |-> rule_ok);

endmodule

bind mtr_csr mtr_csr_chk #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_csr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pready            (pready),
    .pslverr           (pslverr),
    .csr_sch_push_valid(csr_sch_push_valid),
    .sch_csr_push_done (sch_csr_push_done),
    .csr_state         (csr_state),
    .csr_dlo_rd_valid  (csr_dlo_rd_valid),
    .csr_ten_en        (csr_ten_en),
    .csr_host_aing_size(csr_host_aing_size),
    .csr_host_ling_size(csr_host_ling_size),
    .host_rate         (u_host.host_rate),
    .host_backlog      (u_host.host_backlog)
);
