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
    input wire             sch_ap_pf_drop,
    input wire             shadow_full,
    input wire             shadow_admm,
    input wire [      1:0] tile_loaded,
    input wire             tile_oldest,
    input wire             tile_load_set
);

  localparam LATENCY = 9;
  localparam WIDE_LATENCY = 7;
  localparam ALL_WORDS = REC_WORDS + TREC_WORDS;
  localparam [1:0] KIND_ADMM = 2'd1;
  localparam [1:0] PATH_MMSE = 2'd0;
  localparam [1:0] PATH_ADMM = 2'd1;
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

  // TILE SHADOW SETS
  // A reference queue of the loaded tile sets in load order, each marked once the batch of its
  // record has started. The design's count leads it by the cycle of ap_sch_pf_done.
  wire tile_push = ap_sch_pf_done && (ap_sch_pf_kind == KIND_ADMM);
  wire tile_take = adm_ap_tile_valid && adm_ap_tile_first;
  wire tile_drop = sch_ap_pf_drop && shadow_admm;
  wire admm_start = sch_ap_op_valid && sch_ap_op_meta[FIRST_BIT] && shadow_full && shadow_admm;
  wire [1:0] start_path = sch_ap_op_meta[PATH_LSB+:2];
  int queued;
  logic [1:0] queued_set;  // entry 0 is the oldest
  logic [1:0] queued_started;
  logic load_set_seen;
  int queued_next;
  logic [1:0] set_next;
  logic [1:0] started_next;

  always_comb begin
    queued_next  = queued;
    set_next     = queued_set;
    started_next = queued_started;
    if (admm_start && queued_next > 0) begin
      started_next[queued_next-1] = 1'b1;
    end
    if (tile_take && queued_next > 0) begin
      set_next[0] = set_next[1];
      started_next[0] = started_next[1];
      started_next[1] = 1'b0;
      queued_next = queued_next - 1;
    end
    if (tile_drop && queued_next > 0) begin
      started_next[queued_next-1] = 1'b0;
      queued_next = queued_next - 1;
    end
    if (tile_push && queued_next < 2) begin
      set_next[queued_next] = load_set_seen;
      started_next[queued_next] = 1'b0;
      queued_next = queued_next + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued         <= 0;
      queued_set     <= '0;
      queued_started <= '0;
      load_set_seen  <= 1'b0;
    end else begin
      queued         <= queued_next;
      queued_set     <= set_next;
      queued_started <= started_next;
      if (cm_ap_rd_valid && returns == REC_WORDS) begin
        load_set_seen <= tile_load_set;
      end
    end
  end

  a_tile_loaded_max :
  assert property (@(posedge clk) disable iff (!rst_n) tile_loaded <= 2'd2);
  a_tile_loaded_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tile_loaded) == queued + int'(tile_push));
  a_tready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_sch_pf_tready == (!pf_busy && tile_loaded != 2'd2));
  a_side_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_cm_rd_valid && reads >= REC_WORDS |-> tile_loaded != 2'd2);
  a_side_into_free_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_ap_rd_valid && returns >= REC_WORDS |-> !(queued >= 1 && queued_set[0] == tile_load_set)
      && !(queued == 2 && queued_set[1] == tile_load_set));
  a_push_into_room :
  assert property (@(posedge clk) disable iff (!rst_n) tile_push |-> queued < 2 || tile_take);
  a_tile_first_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> tile_loaded != 2'd0 && queued > 0);
  a_tile_take_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> tile_oldest == queued_set[0]);
  a_tile_take_started :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> queued_started[0]);
  a_drop_unstarted :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_drop |-> queued > 0 && !queued_started[queued-1]);
  a_admm_start_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      admm_start |-> queued > 0 && !queued_started[queued-1] && start_path == PATH_ADMM);

  // SWAP ONLY AFTER A COMPLETE PREFETCH
  a_first_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid && sch_ap_op_meta[FIRST_BIT] |-> shadow_full);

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
    .sch_ap_pf_drop(sch_ap_pf_drop),
    .pf_busy(u_pf.pf_busy),
    .shadow_full(shadow_full),
    .shadow_admm(u_pf.shadow_admm),
    .tile_loaded(tile_loaded),
    .tile_oldest(tile_oldest),
    .tile_load_set(tile_load_set)
);
