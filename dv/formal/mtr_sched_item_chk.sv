// Items of the issue stage: slots ahead of the next choice, the current hold and the hold behind it.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_item_chk #(
    parameter BATCH_W = 6,
    parameter AHEAD_W = 7,
    parameter AHEAD_LEAD = 11
) (
    input wire               clk,
    input wire               rst_n,
    input wire               cur_valid,
    input wire               cur_hold,
    input wire [BATCH_W-1:0] cur_left,
    input wire               tail_valid,
    input wire [BATCH_W-1:0] tail_len,
    input wire [AHEAD_W-1:0] ahead,
    input wire               nxt_valid
);

  localparam [AHEAD_W-1:0] LEAD = AHEAD_LEAD[AHEAD_W-1:0];
  localparam [BATCH_W-1:0] LEN_MAX = 48;  // BATCH_MAX
  wire [AHEAD_W-1:0] cur_slots = cur_valid ? {{(AHEAD_W - BATCH_W) {1'b0}}, cur_left} : {AHEAD_W{1'b0}};
  wire [AHEAD_W-1:0] tail_slots = tail_valid ? {{(AHEAD_W - BATCH_W) {1'b0}}, tail_len} : {AHEAD_W{1'b0}};

  // The registered slot count is the current item's slots left plus the hold behind it, and a
  // committed item was chosen with at most PF_LEAD of them, which only fall until it moves on.
  a_item_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) ahead == cur_slots + tail_slots);
  a_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cur_hold || (cur_valid && (cur_left != {BATCH_W{1'b0}})));
  a_item_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tail_valid || ((tail_len != {BATCH_W{1'b0}}) && (tail_len <= LEN_MAX)));
  a_item_lead :
  assert property (@(posedge clk) disable iff (!rst_n) !nxt_valid || (ahead <= LEAD));

`ifndef FORMAL
  a_item_hold_seq :
  assert property (@(posedge clk) disable iff (!rst_n) cur_hold |-> cur_valid && cur_left != '0);
  a_item_tail_seq :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> tail_len != '0 && tail_len <= LEN_MAX);
  a_item_lead_seq :
  assert property (@(posedge clk) disable iff (!rst_n) nxt_valid |-> ahead <= LEAD);
`endif

endmodule

bind mtr_sched_issue mtr_sched_item_chk #(
    .BATCH_W   (BATCH_W),
    .AHEAD_W   (AHEAD_W),
    .AHEAD_LEAD(PF_LEAD_INT)
) u_mtr_sched_item_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cur_valid (cur_valid),
    .cur_hold  (cur_hold),
    .cur_left  (cur_left),
    .tail_valid(tail_valid),
    .tail_len  (tail_len),
    .ahead     (ahead),
    .nxt_valid (nxt_valid)
);
