// Bound assertions for the apply array prefetch, swaps, op mix and fixed latencies.

module mtr_apply_chk #(
    parameter REC_WORDS = 25,
    parameter TREC_WORDS = 6,
    parameter OPM_W = 19,
    parameter FIRST_BIT = 13,
    parameter PATH_LSB = 16,
    parameter TAG_W = 16
) (
    input wire             clk,
    input wire             rst_n,
    input wire             sch_ap_pf_valid,
    input wire             sch_ap_pf_job_start,
    input wire             sch_ap_pf_ul,
    input wire             ap_sch_pf_ready,
    input wire             ap_sch_pf_tready,
    input wire             ap_sch_pf_done,
    input wire [      1:0] ap_sch_pf_kind,
    input wire             ap_cm_rd_valid,
    input wire             cm_ap_rd_valid,
    input wire             ap_dm_hdr_valid,
    input wire             ap_dm_hdr_job_start,
    input wire             ap_dm_hdr_ul,
    input wire             sch_ap_op_valid,
    input wire [OPM_W-1:0] sch_ap_op_meta,
    input wire             adm_ap_tile_valid,
    input wire             adm_ap_tile_first,
    input wire [TAG_W-1:0] adm_ap_tile_tag,
    input wire             ap_dm_valid,
    input wire [OPM_W-1:0] ap_dm_meta,
    input wire             ap_dm_busy_next,
    input wire             ap_dl_valid,
    input wire [OPM_W-1:0] ap_dl_meta,
    input wire             ap_dl_job_start,
    input wire             ap_adm_valid,
    input wire [TAG_W-1:0] ap_adm_tag,
    input wire             pf_busy,
    input wire             shadow_full,
    input wire             tshadow_full
);

  localparam LATENCY = 9;
  localparam WIDE_LATENCY = 7;
  localparam ALL_WORDS = REC_WORDS + TREC_WORDS;
  localparam [1:0] KIND_ADMM = 2'd1;
  localparam [1:0] PATH_MMSE = 2'd0;
  localparam [1:0] PATH_DL = 2'd2;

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
  wire [1:0] issue_path = sch_ap_op_meta[PATH_LSB+:2];
  wire [1:0] dm_path = ap_dm_meta[PATH_LSB+:2];
  int reads;
  int returns;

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
  assert property (@(posedge clk) disable iff (!rst_n) ap_cm_rd_valid |-> reads < ALL_WORDS);
  a_reads_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      ap_cm_rd_valid
  ) |-> reads == REC_WORDS || reads == ALL_WORDS);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled >= 2 |-> cm_ap_rd_valid == $past(
      ap_cm_rd_valid, 2
  ));
  a_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_sch_pf_done |-> returns == reads
      && reads == ((ap_sch_pf_kind == KIND_ADMM) ? ALL_WORDS : REC_WORDS));
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) ap_dm_hdr_valid |-> returns == 1);

  // SIDE SLOT ONLY INTO A FREE TILE SHADOW SET
  a_side_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_cm_rd_valid && reads >= REC_WORDS |-> !tshadow_full);

  // SWAP ONLY AFTER A COMPLETE PREFETCH
  a_first_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid && sch_ap_op_meta[FIRST_BIT] |-> shadow_full);
  a_tile_first_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_ap_tile_valid && adm_ap_tile_first |-> tshadow_full);

  // ONE OP PER CYCLE
  a_full_or_tile :
  assert property (@(posedge clk) disable iff (!rst_n) !(sch_ap_op_valid && adm_ap_tile_valid));

  // FIXED LATENCIES
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled == LATENCY |-> ap_dm_valid == $past(
      sch_ap_op_valid && issue_path != PATH_DL, LATENCY
  ));
  a_dl_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled >= WIDE_LATENCY |-> ap_dl_valid == $past(
      sch_ap_op_valid && issue_path == PATH_DL, WIDE_LATENCY
  ));
  a_dl_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled >= WIDE_LATENCY && ap_dl_valid |-> ap_dl_meta == $past(
      sch_ap_op_meta, WIDE_LATENCY
  ));
  a_tile_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled >= WIDE_LATENCY |-> ap_adm_valid == $past(
      adm_ap_tile_valid, WIDE_LATENCY
  ));
  a_tile_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled >= WIDE_LATENCY && ap_adm_valid |-> ap_adm_tag == $past(
      adm_ap_tile_tag, WIDE_LATENCY
  ));

  // JOB START
  // The flag of the last accepted prefetch belongs to the record in the shadow set, which the
  // next first op swaps in, so it reaches the header and the batch's first DL vector.
  logic record_start;
  logic record_ul;
  logic [WIDE_LATENCY:1] dl_start_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_start  <= 1'b0;
      record_ul     <= 1'b0;
      dl_start_pipe <= '0;
    end else begin
      if (pf_accept) begin
        record_start <= sch_ap_pf_job_start;
        record_ul    <= sch_ap_pf_ul;
      end
      dl_start_pipe <= {
        dl_start_pipe[WIDE_LATENCY-1:1],
        sch_ap_op_valid && sch_ap_op_meta[FIRST_BIT] && issue_path == PATH_DL && record_start
      };
    end
  end

  a_header_job_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_dm_hdr_valid |-> ap_dm_hdr_job_start == record_start);
  a_header_ul :
  assert property (@(posedge clk) disable iff (!rst_n) ap_dm_hdr_valid |-> ap_dm_hdr_ul == record_ul);
  a_dl_job_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled >= WIDE_LATENCY |-> ap_dl_job_start == dl_start_pipe[WIDE_LATENCY]);
  a_dl_job_start_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_dl_job_start |-> ap_dl_valid && ap_dl_meta[FIRST_BIT]);

  // DEMAPPER DRAIN
  a_busy_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_dm_busy_next |=> ap_dm_valid && dm_path == PATH_MMSE);
  a_busy_always :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled >= 1 && ap_dm_valid && dm_path == PATH_MMSE |-> $past(
      ap_dm_busy_next
  ));

endmodule

bind mtr_apply mtr_apply_chk #(
    .REC_WORDS(REC_WORDS),
    .TREC_WORDS(TREC_WORDS),
    .OPM_W(OPM_W),
    .FIRST_BIT(OPM_FIRST_BIT),
    .PATH_LSB(OPM_PATH_LSB),
    .TAG_W(ADM_TAG_W)
) u_mtr_apply_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_ap_pf_valid(sch_ap_pf_valid),
    .sch_ap_pf_job_start(sch_ap_pf_job_start),
    .sch_ap_pf_ul(sch_ap_pf_ul),
    .ap_sch_pf_ready(ap_sch_pf_ready),
    .ap_sch_pf_tready(ap_sch_pf_tready),
    .ap_sch_pf_done(ap_sch_pf_done),
    .ap_sch_pf_kind(ap_sch_pf_kind),
    .ap_cm_rd_valid(ap_cm_rd_valid),
    .cm_ap_rd_valid(cm_ap_rd_valid),
    .ap_dm_hdr_valid(ap_dm_hdr_valid),
    .ap_dm_hdr_job_start(ap_dm_hdr_job_start),
    .ap_dm_hdr_ul(ap_dm_hdr_ul),
    .sch_ap_op_valid(sch_ap_op_valid),
    .sch_ap_op_meta(sch_ap_op_meta),
    .adm_ap_tile_valid(adm_ap_tile_valid),
    .adm_ap_tile_first(adm_ap_tile_first),
    .adm_ap_tile_tag(adm_ap_tile_tag),
    .ap_dm_valid(ap_dm_valid),
    .ap_dm_meta(ap_dm_meta),
    .ap_dm_busy_next(ap_dm_busy_next),
    .ap_dl_valid(ap_dl_valid),
    .ap_dl_meta(ap_dl_meta),
    .ap_dl_job_start(ap_dl_job_start),
    .ap_adm_valid(ap_adm_valid),
    .ap_adm_tag(ap_adm_tag),
    .pf_busy(u_pf.pf_busy),
    .shadow_full(shadow_full),
    .tshadow_full(tshadow_full)
);
