// Bound assertions for the apply array prefetch, swap and throughput.

module mtr_apply_chk #(
    parameter REC_WORDS = 25,
    parameter OPM_W = 16,
    parameter FIRST_BIT = 13
) (
    input wire             clk,
    input wire             rst_n,
    input wire             sch_ap_pf_valid,
    input wire             ap_sch_pf_ready,
    input wire             ap_sch_pf_done,
    input wire             ap_cm_rd_valid,
    input wire             cm_ap_rd_valid,
    input wire             ap_dm_hdr_valid,
    input wire             sch_ap_op_valid,
    input wire [OPM_W-1:0] sch_ap_op_meta,
    input wire             ap_dm_valid,
    input wire             pf_busy,
    input wire             shadow_full
);

  localparam LATENCY = 9;

  // $past reaches back before reset in the first cycles, so those checks wait for a full history.
  int settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < LATENCY) begin
      settled <= settled + 1;
    end
  end

  wire pf_accept = sch_ap_pf_valid && ap_sch_pf_ready;
  int  reads;
  int  returns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads   <= 0;
      returns <= 0;
    end else begin
      if (pf_accept) begin
        reads   <= 0;
        returns <= 0;
      end else begin
        reads   <= reads + int'(ap_cm_rd_valid);
        returns <= returns + int'(cm_ap_rd_valid);
      end
    end
  end

  // PREFETCH WORD COUNT
  a_accept_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) pf_accept |-> !pf_busy && !shadow_full);
  a_reads_in_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) ap_cm_rd_valid |-> pf_busy);
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n) ap_cm_rd_valid |-> reads < REC_WORDS);
  a_reads_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      ap_cm_rd_valid
  ) |-> reads == REC_WORDS);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled >= 2 |-> cm_ap_rd_valid == $past(
      ap_cm_rd_valid, 2
  ));
  a_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_sch_pf_done |-> returns == REC_WORDS && reads == REC_WORDS);
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) ap_dm_hdr_valid |-> returns == 1);

  // SWAP ONLY AFTER A COMPLETE PREFETCH
  a_first_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid && sch_ap_op_meta[FIRST_BIT] |-> shadow_full);

  // ONE VECTOR PER CYCLE
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled == LATENCY |-> ap_dm_valid == $past(
      sch_ap_op_valid, LATENCY
  ));

endmodule

bind mtr_apply mtr_apply_chk #(
    .REC_WORDS(REC_WORDS),
    .OPM_W(OPM_W),
    .FIRST_BIT(OPM_FIRST_BIT)
) u_mtr_apply_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_ap_pf_valid(sch_ap_pf_valid),
    .ap_sch_pf_ready(ap_sch_pf_ready),
    .ap_sch_pf_done(ap_sch_pf_done),
    .ap_cm_rd_valid(ap_cm_rd_valid),
    .cm_ap_rd_valid(cm_ap_rd_valid),
    .ap_dm_hdr_valid(ap_dm_hdr_valid),
    .sch_ap_op_valid(sch_ap_op_valid),
    .sch_ap_op_meta(sch_ap_op_meta),
    .ap_dm_valid(ap_dm_valid),
    .pf_busy(pf_busy),
    .shadow_full(shadow_full)
);
