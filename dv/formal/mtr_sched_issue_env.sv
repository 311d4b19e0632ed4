// Formal environment of the batch issue: reset, offers, prefetch timing and batch sizes.

module mtr_sched_issue_env #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    parameter QW  = 3
) (
    input wire             clk,
    input wire             rst_n,
    input wire [ TEN*QW-1:0] quantum,
    input wire [  TEN-1:0] cand_rdy,
    input wire [  TEN-1:0] gate,
    input wire [TEN*3-1:0] cand_n,
    input wire             sch_ap_pf_valid,
    input wire             ap_sch_pf_done,
    input wire             sch_ap_op_valid,
    input wire             sch_io_rd_valid,
    input wire             sch_io_lrd_valid,
    input wire             sch_adm_start_valid,
    input wire             adm_sch_tile_next
);

  localparam REC_WORDS = 3 * ANT / 8 + 1;
  localparam SLOT_WORDS = (3 * LAY + 7) / 8;
  localparam [5:0] P_ADMM = REC_WORDS + 1 + SLOT_WORDS;

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  // QUANTA HELD
  // The host page sets them while the tenants are disabled.
  reg [TEN*QW-1:0] quantum_q;
  always @(posedge clk) quantum_q <= quantum;
  always @* if (!init) assume (quantum == quantum_q);

  // PREFETCH CONTRACT OF MTR_APPLY
  // One done per accepted prefetch, at most P_A cycles after the accept.
  reg       pf_busy;
  reg [5:0] pf_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy <= 1'b0;
      pf_age  <= 6'd0;
    end else if (sch_ap_pf_valid) begin
      pf_busy <= 1'b1;
      pf_age  <= 6'd1;
    end else if (ap_sch_pf_done) begin
      pf_busy <= 1'b0;
    end else if (pf_busy) begin
      pf_age <= pf_age + 6'd1;
    end
  end
  always @* begin
    if (!pf_busy || sch_ap_pf_valid) assume (!ap_sch_pf_done);
    if (pf_busy && (pf_age >= P_ADMM)) assume (ap_sch_pf_done);
  end

  // NO OFFER FROM A TENANT IN SOFT RESET
  // The offer of cycle c is made in cycle c - 1, so the gate of that cycle rules it out.
  reg [TEN-1:0] gate_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= {TEN{1'b0}};
    end else begin
      gate_q <= gate;
    end
  end
  always @* assume ((cand_rdy & gate_q) == {TEN{1'b0}});

  // BATCHES OF ONE TO FOUR PRBS
  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_ten
      always @* assume ((cand_n[gt*3+:3] >= 3'd1) && (cand_n[gt*3+:3] <= 3'd4));
    end
  endgenerate

  // REACHABILITY
  // UL and DL ops, and a tile op that takes a cycle from a running batch after an ADMM start.
  reg admm_started;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admm_started <= 1'b0;
    end else if (sch_adm_start_valid) begin
      admm_started <= 1'b1;
    end
  end
  c_ul_op :
  cover property (@(posedge clk) disable iff (!rst_n) sch_io_rd_valid);
  c_dl_op :
  cover property (@(posedge clk) disable iff (!rst_n) sch_io_lrd_valid);
  c_admm_tile :
  cover property (@(posedge clk) disable iff (!rst_n)
      admm_started && adm_sch_tile_next && sch_ap_op_valid);

endmodule

bind mtr_sched_issue mtr_sched_issue_env #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN),
    .QW (QUANTUM_W)
) u_mtr_sched_issue_env (
    .clk            (clk),
    .rst_n          (rst_n),
    .quantum        (quantum),
    .cand_rdy       (cand_rdy),
    .gate           (gate),
    .cand_n         (cand_n),
    .sch_ap_pf_valid(sch_ap_pf_valid),
    .ap_sch_pf_done (ap_sch_pf_done),
    .sch_ap_op_valid(sch_ap_op_valid),
    .sch_io_rd_valid(sch_io_rd_valid),
    .sch_io_lrd_valid(sch_io_lrd_valid),
    .sch_adm_start_valid(sch_adm_start_valid),
    .adm_sch_tile_next(adm_sch_tile_next)
);
