// Bound assertions for one completion queue: one post per reserved entry, retire in order.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_cq_chk #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4,
    parameter DEPTH = 16
) (
    clk,
    rst_n,
    ten_rst,
    alloc,
    post_a_valid,
    post_a_jid,
    post_b_valid,
    post_b_jid,
    post_c_valid,
    post_c_jid,
    post_c_status,
    post_d_valid,
    post_d_jid,
    post_d_status,
    hold_end,
    entry_done,
    entry_type,
    entry_status,
    ptr_alloc,
    ptr_retire,
    ptr_head
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ten_rst;
  input wire alloc;
  input wire post_a_valid;
  input wire [TAG_JID_W-1:0] post_a_jid;
  input wire post_b_valid;
  input wire [TAG_JID_W-1:0] post_b_jid;
  input wire post_c_valid;
  input wire [TAG_JID_W-1:0] post_c_jid;
  input wire [3:0] post_c_status;
  input wire post_d_valid;
  input wire [TAG_JID_W-1:0] post_d_jid;
  input wire [3:0] post_d_status;
  input wire hold_end;
  input wire [DEPTH-1:0] entry_done;
  input wire [1:0] entry_type[DEPTH];
  input wire [3:0] entry_status[DEPTH];
  input wire [TAG_JID_W:0] ptr_alloc;
  input wire [TAG_JID_W:0] ptr_retire;
  input wire [TAG_JID_W:0] ptr_head;

  localparam MASK_INT = DEPTH - 1;
  localparam [TAG_JID_W-1:0] INDEX_MASK = MASK_INT[TAG_JID_W-1:0];
  localparam [TAG_JID_W:0] DEPTH_MAX = DEPTH[TAG_JID_W:0];

  // An entry is open from its reservation until its post.
  function automatic open_entry(input [TAG_JID_W-1:0] jid, input [TAG_JID_W:0] alloc_ptr,
                                input [TAG_JID_W:0] retire_ptr, input [DEPTH-1:0] done);
    reg [TAG_JID_W-1:0] offset;
    begin
      offset = (jid - retire_ptr[TAG_JID_W-1:0]) & INDEX_MASK;
      open_entry = ({1'b0, offset} < (alloc_ptr - retire_ptr)) && !done[jid];
    end
  endfunction

  // ONE POST PER JOB
  a_post_a_open :
  assert property (@(posedge clk) disable iff (!rst_n || ten_rst) post_a_valid |-> open_entry(
      post_a_jid, ptr_alloc, ptr_retire, entry_done
  ));
  a_post_b_open :
  assert property (@(posedge clk) disable iff (!rst_n || ten_rst) post_b_valid |-> open_entry(
      post_b_jid, ptr_alloc, ptr_retire, entry_done
  ));
  // Close posts also land in the first cycle of a soft reset and, for DL, while it lasts.
  a_post_c_open :
  assert property (@(posedge clk) disable iff (!rst_n) post_c_valid |-> open_entry(
      post_c_jid, ptr_alloc, ptr_retire, entry_done
  ));
  a_post_d_open :
  assert property (@(posedge clk) disable iff (!rst_n) post_d_valid |-> open_entry(
      post_d_jid, ptr_alloc, ptr_retire, entry_done
  ));
  a_post_c_status :
  assert property (@(posedge clk) disable iff (!rst_n) post_c_valid |=>
      entry_done[$past(post_c_jid)] && (entry_status[$past(post_c_jid)] == $past(post_c_status)));
  a_post_d_status :
  assert property (@(posedge clk) disable iff (!rst_n) post_d_valid |=>
      entry_done[$past(post_d_jid)] && (entry_status[$past(post_d_jid)] == $past(post_d_status)));

  // SOFT RESET
  // Every entry open at the reset ends in its first cycle, except DL entries, which end by the
  // end of the hold.
  logic [DEPTH-1:0] open_now;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      open_now[i] = open_entry(TAG_JID_W'(i), ptr_alloc, ptr_retire, entry_done);
    end
  end

  for (genvar g = 0; g < DEPTH; g++) begin : g_entry
    a_reset_ends_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        ten_rst && open_now[g] && (entry_type[g] != 2'd2) |=> entry_done[g]);
  end
  a_hold_ends_all :
  assert property (@(posedge clk) disable iff (!rst_n) hold_end |=> (open_now == '0));
  a_posts_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((post_a_valid && post_b_valid && (post_a_jid == post_b_jid)) ||
        (post_a_valid && post_c_valid && (post_a_jid == post_c_jid)) ||
        (post_b_valid && post_c_valid && (post_b_jid == post_c_jid)) ||
        (post_d_valid && post_a_valid && (post_d_jid == post_a_jid)) ||
        (post_d_valid && post_b_valid && (post_d_jid == post_b_jid)) ||
        (post_d_valid && post_c_valid && (post_d_jid == post_c_jid))));

  // ORDER
  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ptr_retire - ptr_head) <= (ptr_alloc - ptr_head)) && ((ptr_alloc - ptr_head) <= DEPTH_MAX));
  a_retire_one :
  assert property (@(posedge clk) disable iff (!rst_n) (ptr_retire != $past(
      ptr_retire
  )) |-> (ptr_retire == $past(
      ptr_retire
  ) + 1'b1));
  a_no_alloc_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> ((ptr_alloc - ptr_head) < DEPTH_MAX));

endmodule

bind mtr_sched_cq mtr_sched_cq_chk #(
    .ANT  (ANT),
    .LAY  (LAY),
    .TEN  (TEN),
    .DEPTH(DEPTH)
) u_mtr_sched_cq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ten_rst     (ten_rst),
    .alloc       (alloc),
    .post_a_valid(post_a_valid),
    .post_a_jid  (post_a_jid),
    .post_b_valid(post_b_valid),
    .post_b_jid  (post_b_jid),
    .post_c_valid(post_c_valid),
    .post_c_jid  (post_c_jid),
    .post_c_status(post_c_status),
    .post_d_valid(post_d_valid),
    .post_d_jid  (post_d_jid),
    .post_d_status(post_d_status),
    .hold_end    (hold_end),
    .entry_done  (entry_done),
    .entry_type  (entry_type),
    .entry_status(entry_status),
    .ptr_alloc   (ptr_alloc),
    .ptr_retire  (ptr_retire),
    .ptr_head    (ptr_head)
);
