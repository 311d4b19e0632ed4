// Bound assertions for the scheduler: ops, prefetch order, push handshake and queue bounds.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_chk #(
    parameter TEN   = 4,
    parameter TEN_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             csr_sch_push_valid,
    input wire             sch_csr_push_done,
    input wire             sch_ap_op_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // tenant and first bit only
    input wire [     15:0] sch_ap_op_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire             sch_io_rd_valid,
    input wire [TEN_W-1:0] sch_io_rd_tenant,
    input wire             sch_ap_pf_valid,
    input wire             ap_sch_pf_done,
    input wire             ap_sch_pf_fault,
    input wire [TEN*5-1:0] queue_count,
    input wire [TEN*5-1:0] cq_alloc_count,
    input wire [TEN*5-1:0] cq_pending,
    input wire [TEN*5-1:0] sch_csr_cq_count,
    input wire [  TEN-1:0] sch_csr_cnt_admit,
    input wire [  TEN-1:0] sch_csr_cnt_done,
    input wire [  TEN-1:0] sch_csr_cnt_abort,
    input wire [  TEN-1:0] sch_io_rx_act,
    input wire [TEN*4-1:0] sch_io_rx_jid,
    input wire [  TEN-1:0] sch_io_rx_next_act,
    input wire [TEN*4-1:0] sch_io_rx_next_jid,
    input wire [  TEN-1:0] io_sch_rx_done
);

  // ONE OP PER CYCLE, POP WITH EVERY OP
  a_op_pop :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ap_op_valid == sch_io_rd_valid);
  a_op_tenant :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_ap_op_valid |-> (sch_ap_op_meta[TEN_W-1:0] == sch_io_rd_tenant));

  // FIRST OP ONLY AFTER ITS PREFETCH
  reg pf_ready_for_first;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_ready_for_first <= 1'b0;
    end else if (ap_sch_pf_done && !ap_sch_pf_fault) begin
      pf_ready_for_first <= 1'b1;
    end else if (sch_ap_op_valid && sch_ap_op_meta[13]) begin
      pf_ready_for_first <= 1'b0;
    end
  end
  a_first_after_pf :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_ap_op_valid && sch_ap_op_meta[13]) |-> pf_ready_for_first);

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
      assert property (@(posedge clk) disable iff (!rst_n) queue_count[t*5+:5] <= 5'd16);
      a_cq_bound :
      assert property (@(posedge clk) disable iff (!rst_n) cq_alloc_count[t*5+:5] <= 5'd16);
      a_queue_in_cq :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_count[t*5+:5] <= cq_pending[t*5+:5]);
      a_visible_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_csr_cq_count[t*5+:5] + cq_pending[t*5+:5] == cq_alloc_count[t*5+:5]);
      a_nothing_lost :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_jobs == {3'd0, cq_pending[t*5+:5]} + {7'd0, sch_csr_cnt_done[t] | sch_csr_cnt_abort[t]});
      a_one_retire :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(sch_csr_cnt_done[t] && sch_csr_cnt_abort[t]));

      // RECEIVING JOBS
      // mtr_io matches the next job in the cycle of the report, so the ended job must be gone after it.
      reg [3:0] rx_jid_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rx_jid_q <= 4'd0;
        end else begin
          rx_jid_q <= sch_io_rx_jid[t*4+:4];
        end
      end
      a_rx_leaves_after_done :
      assert property (@(posedge clk) disable iff (!rst_n)
          io_sch_rx_done[t] && sch_io_rx_act[t] |=>
          !sch_io_rx_act[t] || (sch_io_rx_jid[t*4+:4] != rx_jid_q));
      a_rx_next_other_job :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_io_rx_next_act[t] |-> sch_io_rx_next_jid[t*4+:4] != sch_io_rx_jid[t*4+:4]);
    end
  endgenerate

endmodule

bind mtr_sched mtr_sched_chk #(
    .TEN  (TEN),
    .TEN_W(TEN_W)
) u_mtr_sched_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_sch_push_valid(csr_sch_push_valid),
    .sch_csr_push_done (sch_csr_push_done),
    .sch_ap_op_valid   (sch_ap_op_valid),
    .sch_ap_op_meta    (sch_ap_op_meta),
    .sch_io_rd_valid   (sch_io_rd_valid),
    .sch_io_rd_tenant  (sch_io_rd_tenant),
    .sch_ap_pf_valid   (sch_ap_pf_valid),
    .ap_sch_pf_done    (ap_sch_pf_done),
    .ap_sch_pf_fault   (ap_sch_pf_fault),
    .queue_count       (queue_count),
    .cq_alloc_count    (cq_alloc_count),
    .cq_pending        (cq_pending),
    .sch_csr_cq_count  (sch_csr_cq_count),
    .sch_csr_cnt_admit (sch_csr_cnt_admit),
    .sch_csr_cnt_done  (sch_csr_cnt_done),
    .sch_csr_cnt_abort (sch_csr_cnt_abort),
    .sch_io_rx_act     (sch_io_rx_act),
    .sch_io_rx_jid     (sch_io_rx_jid),
    .sch_io_rx_next_act(sch_io_rx_next_act),
    .sch_io_rx_next_jid(sch_io_rx_next_jid),
    .io_sch_rx_done    (io_sch_rx_done)
);
