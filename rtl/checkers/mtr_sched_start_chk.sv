// Bound assertions for the first-batch flag of one tenant's UL or DL job table.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_start_chk #(
    parameter JID_W = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             alloc,
    input wire [JID_W-1:0] alloc_jid,
    input wire             choose_gnt,
    input wire [JID_W-1:0] cand_jid,
    input wire             cand_start
);

  localparam JOBS = 1 << JID_W;

  // BATCHES CHOSEN PER JOB ID
  // A job id is a completion-queue position, so a push clears what an earlier job with the same
  // id left behind.
  reg [JOBS-1:0] begun;
  reg chosen;
  reg [JID_W-1:0] chosen_jid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      begun      <= '0;
      chosen     <= 1'b0;
      chosen_jid <= '0;
    end else begin
      if (alloc) begin
        begun[alloc_jid] <= 1'b0;
      end
      if (choose_gnt) begin
        begun[cand_jid] <= 1'b1;
        chosen          <= 1'b1;
        chosen_jid      <= cand_jid;
      end
    end
  end

  a_push_not_chosen :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc && choose_gnt && alloc_jid == cand_jid));
  a_start_is_first_batch :
  assert property (@(posedge clk) disable iff (!rst_n) choose_gnt |-> cand_start == !begun[cand_jid]);
  a_later_batch_same_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      choose_gnt && !cand_start |-> chosen && chosen_jid == cand_jid);

endmodule

bind mtr_sched_ul mtr_sched_start_chk #(
    .JID_W(TAG_JID_W)
) u_mtr_sched_start_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .alloc     (alloc),
    .alloc_jid (alloc_jid),
    .choose_gnt(choose_gnt),
    .cand_jid  (cand_jid),
    .cand_start(cand_start)
);
