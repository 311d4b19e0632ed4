// Scheduler ownership: ADMM batch slots and the bank references it holds in mtr_cmem.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_own_chk #(
    parameter TEN   = 4,
    parameter TEN_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire [  TEN-1:0] csr_ten_rst,
    input wire [  TEN-1:0] csr_ten_in_rst,
    input wire [  TEN-1:0] cand_rdy,
    input wire [  TEN-1:0] cand_drain,
    input wire             sch_adm_start_valid,
    input wire [TEN_W-1:0] sch_adm_start_tenant,
    input wire             sch_adm_start_aslot,
    input wire [2*TEN-1:0] adm_sch_slot_busy,
    input wire             sch_cm_bind_valid,
    input wire [TEN_W-1:0] sch_cm_bind_tenant,
    input wire             cm_sch_bind_ok,
    input wire             cm_sch_bind_bank,
    input wire             sch_cm_rel_valid,
    input wire [TEN_W-1:0] sch_cm_rel_tenant,
    input wire             sch_cm_rel_bank
);

  localparam BANKS = 2 * TEN;
  localparam [3:0] HOLD_MAX = 4'd4;  // two UL and two DL jobs

  // ADMM SLOTS
  a_start_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sch_adm_start_valid || !adm_sch_slot_busy[{sch_adm_start_tenant, sch_adm_start_aslot}]);

  // DRAIN OFFER AFTER A SOFT RESET
  // The drain count read in the cycle after a soft reset cycle can still show the slots of before
  // the pulse, so no drain offer may come from it.
  reg [TEN-1:0] reset_q;
  reg [TEN-1:0] reset_qq;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_q  <= {TEN{1'b0}};
      reset_qq <= {TEN{1'b0}};
    end else begin
      reset_q  <= csr_ten_rst | csr_ten_in_rst;
      reset_qq <= reset_q;
    end
  end
  a_no_drain_offer_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) (cand_rdy & cand_drain & reset_qq) == {TEN{1'b0}});

  // REFERENCES
  // A soft reset clears the references in mtr_cmem. Releases of jobs bound before it are
  // ignored there, and are harmless only until the tenant binds again.
  reg [3:0] held[0:BANKS-1];
  reg [TEN-1:0] stale;
  wire bind_here = sch_cm_bind_valid && cm_sch_bind_ok;
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        held[i] <= 4'd0;
      end
      stale <= {TEN{1'b0}};
    end else begin
      for (i = 0; i < BANKS; i = i + 1) begin
        if (csr_ten_rst[i/2]) begin
          held[i] <= 4'd0;
        end else if (bind_here && ({sch_cm_bind_tenant, cm_sch_bind_bank} == i[TEN_W:0])) begin
          if (!(sch_cm_rel_valid && ({sch_cm_rel_tenant, sch_cm_rel_bank} == i[TEN_W:0]))) begin
            held[i] <= held[i] + 4'd1;
          end
        end else if (sch_cm_rel_valid && ({sch_cm_rel_tenant, sch_cm_rel_bank} == i[TEN_W:0]) &&
                     (held[i] != 4'd0)) begin
          held[i] <= held[i] - 4'd1;
        end
      end
      for (i = 0; i < TEN; i = i + 1) begin
        if (csr_ten_rst[i]) begin
          stale[i] <= 1'b1;
        end else if (bind_here && (sch_cm_bind_tenant == i[TEN_W-1:0])) begin
          stale[i] <= 1'b0;
        end
      end
    end
  end

  wire [3:0] rel_held = held[{sch_cm_rel_tenant, sch_cm_rel_bank}];

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sch_cm_rel_valid || csr_ten_rst[sch_cm_rel_tenant] || (rel_held != 4'd0) ||
      stale[sch_cm_rel_tenant]);

  genvar gt;
  generate
    for (gt = 0; gt < TEN; gt = gt + 1) begin : g_ten
      a_references_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) (held[2*gt] + held[2*gt+1]) <= HOLD_MAX);
    end
  endgenerate

`ifndef FORMAL
  a_start_slot_free_seq :
  assert property (@(posedge clk) disable iff (!rst_n) sch_adm_start_valid |-> !adm_sch_slot_busy[{
    sch_adm_start_tenant, sch_adm_start_aslot
  }]);
`endif

endmodule

bind mtr_sched mtr_sched_own_chk #(
    .TEN  (TEN),
    .TEN_W(TEN_W)
) u_mtr_sched_own_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_ten_rst         (csr_ten_rst),
    .csr_ten_in_rst      (csr_ten_in_rst),
    .cand_rdy            (cand_rdy),
    .cand_drain          (cand_drain),
    .sch_adm_start_valid (sch_adm_start_valid),
    .sch_adm_start_tenant(sch_adm_start_tenant),
    .sch_adm_start_aslot (sch_adm_start_aslot),
    .adm_sch_slot_busy   (adm_sch_slot_busy),
    .sch_cm_bind_valid   (sch_cm_bind_valid),
    .sch_cm_bind_tenant  (sch_cm_bind_tenant),
    .cm_sch_bind_ok      (cm_sch_bind_ok),
    .cm_sch_bind_bank    (cm_sch_bind_bank),
    .sch_cm_rel_valid    (sch_cm_rel_valid),
    .sch_cm_rel_tenant   (sch_cm_rel_tenant),
    .sch_cm_rel_bank     (sch_cm_rel_bank)
);
