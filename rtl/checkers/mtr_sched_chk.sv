// Bound assertions for the scheduler: ops, prefetch order, push handshake, queues, completions and the wait bound.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    csr_sch_push_valid,
    sch_csr_push_done,
    sch_ap_op_valid,
    sch_ap_op_meta,
    sch_io_rd_valid,
    sch_io_rd_tenant,
    sch_io_lrd_valid,
    sch_io_lrd_tenant,
    sch_io_skip_valid,
    sch_io_skip_tenant,
    sch_io_lskip_valid,
    sch_io_lskip_tenant,
    sch_ap_pf_valid,
    ap_sch_pf_done,
    ap_sch_pf_fault,
    ap_sch_pf_ready,
    sch_ap_pf_drop,
    queue_count,
    cq_alloc_count,
    cq_pending,
    sch_csr_cq_count,
    sch_csr_cnt_admit,
    sch_csr_cnt_done,
    sch_csr_cnt_abort,
    sch_io_rx_act,
    sch_io_rx_jid,
    sch_io_rx_next_act,
    sch_io_rx_next_jid,
    io_sch_rx_done,
    sym_stb,
    gate,
    cand_rdy,
    cand_rsv,
    choose_gnt,
    choose_rsv,
    tile_next
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  `include "mtr_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire csr_sch_push_valid;
  input wire sch_csr_push_done;
  input wire sch_ap_op_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // tenant and first bit only
  input wire [OPM_W-1:0] sch_ap_op_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sch_io_rd_valid;
  input wire [TEN_W-1:0] sch_io_rd_tenant;
  input wire sch_io_lrd_valid;
  input wire [TEN_W-1:0] sch_io_lrd_tenant;
  input wire sch_io_skip_valid;
  input wire [TEN_W-1:0] sch_io_skip_tenant;
  input wire sch_io_lskip_valid;
  input wire [TEN_W-1:0] sch_io_lskip_tenant;
  input wire sch_ap_pf_valid;
  input wire ap_sch_pf_done;
  input wire ap_sch_pf_fault;
  input wire ap_sch_pf_ready;
  input wire sch_ap_pf_drop;
  input wire [TEN*DESCQ_CNT_W-1:0] queue_count;
  input wire [TEN*CPLQ_CNT_W-1:0] cq_alloc_count;
  input wire [TEN*CPLQ_CNT_W-1:0] cq_pending;
  input wire [TEN*CPLQ_CNT_W-1:0] sch_csr_cq_count;
  input wire [TEN-1:0] sch_csr_cnt_admit;
  input wire [TEN-1:0] sch_csr_cnt_done;
  input wire [TEN-1:0] sch_csr_cnt_abort;
  input wire [TEN-1:0] sch_io_rx_act;
  input wire [TEN*TAG_JID_W-1:0] sch_io_rx_jid;
  input wire [TEN-1:0] sch_io_rx_next_act;
  input wire [TEN*TAG_JID_W-1:0] sch_io_rx_next_jid;
  input wire [TEN-1:0] io_sch_rx_done;
  input wire sym_stb;
  input wire [TEN-1:0] gate;
  input wire [TEN-1:0] cand_rdy;
  input wire [TEN-1:0] cand_rsv;
  input wire [TEN-1:0] choose_gnt;
  input wire choose_rsv;
  input wire tile_next;

  localparam SLOT_WORDS = TREC_WORDS;
  localparam P_ADMM = REC_WORDS + 1 + SLOT_WORDS;
  localparam TURN = (P_ADMM + 8 > BATCH_MAX) ? P_ADMM + 8 : BATCH_MAX;
  localparam WAIT_FULL_INT = (TEN + 1) * TURN;
  localparam WAIT_ALL_INT = WAIT_FULL_INT + 96 * (3 * TEN - 1);
  localparam [15:0] WAIT_FULL = WAIT_FULL_INT[15:0];
  localparam [15:0] WAIT_ALL = WAIT_ALL_INT[15:0];
  localparam [15:0] CQ_AGE = 64;  // strobes from admission to a visible entry

  // ONE OP PER CYCLE, POP WITH EVERY OP
  a_op_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid == (sch_io_rd_valid || sch_io_lrd_valid));
  a_one_ring :
  assert property (@(posedge clk) disable iff (!rst_n) !(sch_io_rd_valid && sch_io_lrd_valid));
  a_dl_pop_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid |-> (sch_io_lrd_valid == (sch_ap_op_meta[OPM_PATH_LSB+:OPM_PATH_W] == PATH_DL)));
  a_op_tenant :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid |-> (sch_ap_op_meta[TEN_W-1:0] ==
      (sch_io_lrd_valid ? sch_io_lrd_tenant : sch_io_rd_tenant)));

  // NO SKIP WITH A POP OF ITS TENANT
  a_skip_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_io_skip_valid && sch_io_rd_valid) |-> (sch_io_skip_tenant != sch_io_rd_tenant));
  a_lskip_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_io_lskip_valid && sch_io_lrd_valid) |-> (sch_io_lskip_tenant != sch_io_lrd_tenant));

  // FIRST OP ONLY AFTER ITS PREFETCH
  reg pf_ready_for_first;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_ready_for_first <= 1'b0;
    end else if (ap_sch_pf_done && !ap_sch_pf_fault) begin
      pf_ready_for_first <= 1'b1;
    end else if (sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]) begin
      pf_ready_for_first <= 1'b0;
    end
  end
  a_first_after_pf :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]) |-> pf_ready_for_first);

  // ONE PREFETCH IN FLIGHT
  reg pf_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy <= 1'b0;
    end else if (sch_ap_pf_valid) begin
      pf_busy <= 1'b1;
    end else if (ap_sch_pf_done) begin
      pf_busy <= 1'b0;
    end
  end
  a_one_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ap_pf_valid |-> !pf_busy);

  // PUSH HANDSHAKE
  reg push_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_busy <= 1'b0;
    end else if (csr_sch_push_valid) begin
      push_busy <= 1'b1;
    end else if (sch_csr_push_done) begin
      push_busy <= 1'b0;
    end
  end
  a_push_single :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sch_push_valid |-> !push_busy);
  a_done_after_push :
  assert property (@(posedge clk) disable iff (!rst_n) sch_csr_push_done |-> push_busy);

  // CLASSES
  wire [TEN-1:0] work = cand_rdy & cand_rsv & ~gate;
  a_slack_without_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((choose_gnt != {TEN{1'b0}}) && !choose_rsv) |-> (work == {TEN{1'b0}}));
  a_one_choice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(choose_gnt));
  // Offers are registered, so a tenant may be chosen in the first cycle of its soft reset.
  reg [TEN-1:0] gate_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= {TEN{1'b0}};
    end else begin
      gate_q <= gate;
    end
  end
  a_choice_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((choose_gnt & ~(cand_rdy & ~gate_q)) == {TEN{1'b0}}));

  reg tile_now;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_now <= 1'b0;
    end else begin
      tile_now <= tile_next;
    end
  end

  // The bound holds while mtr_apply frees its shadow set as its contract says. A cycle in which
  // the shadow set is held with no prefetch, no waiting record and no swap just before is not counted.
  reg rec_wait;
  reg swap_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wait <= 1'b0;
      swap_q   <= 1'b0;
    end else begin
      swap_q <= sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT];
      if (ap_sch_pf_done && !ap_sch_pf_fault) begin
        rec_wait <= 1'b1;
      end else if ((sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]) || sch_ap_pf_drop) begin
        rec_wait <= 1'b0;
      end
    end
  end
  wire apply_held = !ap_sch_pf_ready && !pf_busy && !rec_wait && !swap_q &&
      !(sch_ap_op_valid && sch_ap_op_meta[OPM_FIRST_BIT]);

  // STROBE COUNT FOR COMPLETION AGES
  reg [15:0] strobes;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobes <= 16'd0;
    end else if (sym_stb) begin
      strobes <= strobes + 1'b1;
    end
  end

  // QUEUE BOUNDS AND COMPLETION ACCOUNTING PER TENANT
  genvar t;
  generate
    for (t = 0; t < TEN; t = t + 1) begin : g_ten
      // The retire pulses come one cycle after the retire pointer moves.
      reg [7:0] open_jobs;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_jobs <= 8'd0;
        end else begin
          open_jobs <= open_jobs + {7'd0, sch_csr_cnt_admit[t]} -
              {7'd0, sch_csr_cnt_done[t] | sch_csr_cnt_abort[t]};
        end
      end
      a_queue_bound :
      assert property (@(posedge clk) disable iff (!rst_n) queue_count[t*DESCQ_CNT_W+:DESCQ_CNT_W] <= DESCQ_DEPTH);
      a_cq_bound :
      assert property (@(posedge clk) disable iff (!rst_n) cq_alloc_count[t*CPLQ_CNT_W+:CPLQ_CNT_W] <= CPLQ_DEPTH);
      a_queue_in_cq :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_count[t*DESCQ_CNT_W+:DESCQ_CNT_W] <= cq_pending[t*CPLQ_CNT_W+:CPLQ_CNT_W]);
      a_visible_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_csr_cq_count[t*CPLQ_CNT_W+:CPLQ_CNT_W] + cq_pending[t*CPLQ_CNT_W+:CPLQ_CNT_W] == cq_alloc_count[t*CPLQ_CNT_W+:CPLQ_CNT_W]);
      a_nothing_lost :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_jobs == {{(8 - CPLQ_CNT_W) {1'b0}}, cq_pending[t*CPLQ_CNT_W+:CPLQ_CNT_W]} + {7'd0, sch_csr_cnt_done[t] | sch_csr_cnt_abort[t]});
      a_one_retire :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(sch_csr_cnt_done[t] && sch_csr_cnt_abort[t]));

      // COMPLETION AGE
      // Entries retire in admission order, so the oldest open entry carries the largest age.
      reg [15:0] admitted_at[0:CPLQ_DEPTH-1];
      reg [TAG_JID_W-1:0] adm_ptr;
      reg [TAG_JID_W-1:0] ret_ptr;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adm_ptr <= {TAG_JID_W{1'b0}};
          ret_ptr <= {TAG_JID_W{1'b0}};
        end else begin
          if (sch_csr_cnt_admit[t]) begin
            adm_ptr <= adm_ptr + 1'b1;
          end
          if (sch_csr_cnt_done[t] || sch_csr_cnt_abort[t]) begin
            ret_ptr <= ret_ptr + 1'b1;
          end
        end
      end
      always @(posedge clk) begin
        if (sch_csr_cnt_admit[t]) begin
          admitted_at[adm_ptr] <= strobes;
        end
      end
      a_completion_age :
      assert property (@(posedge clk) disable iff (!rst_n)
          (open_jobs != 8'd0) |-> ((strobes - admitted_at[ret_ptr]) <= CQ_AGE));

      // WAIT BOUND
      reg [15:0] wait_ops;
      reg [15:0] wait_all;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_ops <= 16'd0;
          wait_all <= 16'd0;
        end else if (work[t] && !choose_gnt[t]) begin
          wait_ops <= wait_ops + {15'd0, !tile_now && !apply_held};
          wait_all <= wait_all + {15'd0, !apply_held};
        end else begin
          wait_ops <= 16'd0;
          wait_all <= 16'd0;
        end
      end
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_ops <= WAIT_FULL);
      a_wait_bound_tiles :
      assert property (@(posedge clk) disable iff (!rst_n) wait_all <= WAIT_ALL);

      // RECEIVING JOBS
      // mtr_io matches the next job in the cycle of the report, so the ended job must be gone after it.
      reg [TAG_JID_W-1:0] rx_jid_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rx_jid_q <= {TAG_JID_W{1'b0}};
        end else begin
          rx_jid_q <= sch_io_rx_jid[t*TAG_JID_W+:TAG_JID_W];
        end
      end
      a_rx_leaves_after_done :
      assert property (@(posedge clk) disable iff (!rst_n)
          io_sch_rx_done[t] && sch_io_rx_act[t] |=>
          !sch_io_rx_act[t] || (sch_io_rx_jid[t*TAG_JID_W+:TAG_JID_W] != rx_jid_q));
      a_rx_next_other_job :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_io_rx_next_act[t] |-> sch_io_rx_next_jid[t*TAG_JID_W+:TAG_JID_W] != sch_io_rx_jid[t*TAG_JID_W+:TAG_JID_W]);
    end
  endgenerate

endmodule

bind mtr_sched mtr_sched_chk #(
    .ANT(ANT),
    .LAY(LAY),
    .TEN(TEN)
) u_mtr_sched_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_sch_push_valid (csr_sch_push_valid),
    .sch_csr_push_done  (sch_csr_push_done),
    .sch_ap_op_valid    (sch_ap_op_valid),
    .sch_ap_op_meta     (sch_ap_op_meta),
    .sch_io_rd_valid    (sch_io_rd_valid),
    .sch_io_rd_tenant   (sch_io_rd_tenant),
    .sch_io_lrd_valid   (sch_io_lrd_valid),
    .sch_io_lrd_tenant  (sch_io_lrd_tenant),
    .sch_io_skip_valid  (sch_io_skip_valid),
    .sch_io_skip_tenant (sch_io_skip_tenant),
    .sch_io_lskip_valid (sch_io_lskip_valid),
    .sch_io_lskip_tenant(sch_io_lskip_tenant),
    .sch_ap_pf_valid    (sch_ap_pf_valid),
    .ap_sch_pf_done     (ap_sch_pf_done),
    .ap_sch_pf_fault    (ap_sch_pf_fault),
    .ap_sch_pf_ready    (ap_sch_pf_ready),
    .sch_ap_pf_drop     (sch_ap_pf_drop),
    .queue_count        (queue_count),
    .cq_alloc_count     (cq_alloc_count),
    .cq_pending         (cq_pending),
    .sch_csr_cq_count   (sch_csr_cq_count),
    .sch_csr_cnt_admit  (sch_csr_cnt_admit),
    .sch_csr_cnt_done   (sch_csr_cnt_done),
    .sch_csr_cnt_abort  (sch_csr_cnt_abort),
    .sch_io_rx_act      (sch_io_rx_act),
    .sch_io_rx_jid      (sch_io_rx_jid),
    .sch_io_rx_next_act (sch_io_rx_next_act),
    .sch_io_rx_next_jid (sch_io_rx_next_jid),
    .io_sch_rx_done     (io_sch_rx_done),
    .sym_stb            (sym_stb),
    .gate               (gate),
    .cand_rdy           (cand_rdy),
    .cand_rsv           (cand_rsv),
    .choose_gnt         (choose_gnt),
    .choose_rsv         (choose_rsv),
    .tile_next          (adm_sch_tile_next)
);
