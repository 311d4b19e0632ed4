// Completion queue against a model: every reserved entry retires exactly once, in order.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_sched_cq_order_chk #(
    parameter DEPTH = 16
) (
    input wire         clk,
    input wire         rst_n,
    input wire         ten_rst,
    input wire         alloc,
    input wire [  7:0] alloc_tag,
    input wire [  1:0] alloc_type,
    input wire [  3:0] alloc_jid,
    input wire [  4:0] alloc_count,
    input wire         post_a_valid,
    input wire [  3:0] post_a_jid,
    input wire [  3:0] post_a_status,
    input wire         post_b_valid,
    input wire [  3:0] post_b_jid,
    input wire [  3:0] post_b_status,
    input wire [  7:0] post_b_info,
    input wire         post_c_valid,
    input wire [  3:0] post_c_jid,
    input wire [  3:0] post_c_status,
    input wire         post_d_valid,
    input wire [  3:0] post_d_jid,
    input wire [  3:0] post_d_status,
    input wire         pop,
    input wire [ 31:0] head,
    input wire [  4:0] count,
    input wire         ev_req,
    input wire [  3:0] ev_code,
    input wire [  7:0] ev_tag,
    input wire [  5:0] ev_info,
    input wire         ev_gnt,
    input wire         cnt_done,
    input wire         cnt_abort,
    input wire [  4:0] pending,
    input wire [DEPTH-1:0] entry_done,
    input wire [  3:0] entry_status[0:DEPTH-1],
    input wire [  7:0] entry_tag   [0:DEPTH-1],
    input wire [  1:0] entry_type  [0:DEPTH-1],
    input wire [  7:0] entry_info  [0:DEPTH-1],
    input wire [  3:0] hold_timer
);

  localparam MASK_INT = DEPTH - 1;
  localparam [3:0] INDEX_MASK = MASK_INT[3:0];
  localparam [4:0] DEPTH_MAX = DEPTH[4:0];
  localparam [3:0] ST_OK = 4'd0;
  localparam [3:0] ST_RESET = 4'd6;
  localparam [1:0] TYPE_DL = 2'd2;
  localparam [3:0] HOLD = 4'd8;

  // MODEL
  reg [7:0] model_tag[0:DEPTH-1];
  reg [1:0] model_type[0:DEPTH-1];
  reg [3:0] model_status[0:DEPTH-1];
  reg [7:0] model_info[0:DEPTH-1];
  reg [DEPTH-1:0] model_done;
  reg [4:0] model_alloc;
  reg [4:0] model_retire;
  reg [4:0] model_head;
  reg model_done_pulse;
  reg model_abort_pulse;
  reg [3:0] model_hold;  // cycles left until the DL entries of a soft reset end

  wire model_hold_end = (model_hold == 4'd1);

  wire [4:0] model_pending = model_alloc - model_retire;
  wire [4:0] model_reserved = model_alloc - model_head;
  wire [3:0] retire_index = model_retire[3:0] & INDEX_MASK;
  wire [3:0] head_index = model_head[3:0] & INDEX_MASK;
  wire retire_ready = (model_retire != model_alloc) && model_done[retire_index];
  wire retire_ok = (model_status[retire_index] == ST_OK);
  wire model_retire_now = retire_ready && (retire_ok || ev_gnt);
  wire head_visible = (model_head != model_retire);
  wire [31:0] model_head_word = head_visible ? {1'b1, 7'd0, model_info[head_index], 2'd0,
      model_type[head_index], model_status[head_index], model_tag[head_index]} : 32'd0;

  function automatic is_open(input [3:0] jid, input [4:0] first, input [4:0] last,
                             input [DEPTH-1:0] done);
    reg [3:0] offset;
    begin
      offset  = (jid - first[3:0]) & INDEX_MASK;
      is_open = ((jid & ~INDEX_MASK) == 4'd0) && ({1'b0, offset} < (last - first)) && !done[jid];
    end
  endfunction

  function automatic in_window(input [3:0] index, input [4:0] first, input [4:0] last);
    reg [3:0] offset;
    begin
      offset = (index - first[3:0]) & INDEX_MASK;
      in_window = ({1'b0, offset} < (last - first));
    end
  endfunction

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_alloc       <= 5'd0;
      model_retire      <= 5'd0;
      model_head        <= 5'd0;
      model_done        <= {DEPTH{1'b0}};
      model_done_pulse  <= 1'b0;
      model_abort_pulse <= 1'b0;
      model_hold        <= 4'd0;
      for (i = 0; i < DEPTH; i = i + 1) begin
        model_tag[i]    <= 8'd0;
        model_type[i]   <= 2'd0;
        model_status[i] <= 4'd0;
        model_info[i]   <= 8'd0;
      end
    end else begin
      if (alloc) begin
        model_alloc <= model_alloc + 5'd1;
      end
      if (model_retire_now) begin
        model_retire <= model_retire + 5'd1;
      end
      if (pop && head_visible) begin
        model_head <= model_head + 5'd1;
      end
      model_done_pulse  <= model_retire_now && retire_ok;
      model_abort_pulse <= model_retire_now && !retire_ok;
      if (ten_rst) begin
        model_hold <= HOLD;
      end else if (model_hold != 4'd0) begin
        model_hold <= model_hold - 4'd1;
      end
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (alloc && ((model_alloc[3:0] & INDEX_MASK) == i[3:0])) begin
          model_tag[i]  <= alloc_tag;
          model_type[i] <= alloc_type;
          model_info[i] <= 8'd0;
          model_done[i] <= 1'b0;
        end else if (is_open(i[3:0], model_retire, model_alloc, model_done)) begin
          // A close post wins over the reset. A DL entry ends with the reset only at the end of
          // the hold, unless its close is posted before.
          if (post_c_valid && (post_c_jid == i[3:0])) begin
            model_status[i] <= post_c_status;
            model_done[i]   <= 1'b1;
          end else if (post_d_valid && (post_d_jid == i[3:0])) begin
            model_status[i] <= post_d_status;
            model_done[i]   <= 1'b1;
          end else if (ten_rst) begin
            if (model_type[i] != TYPE_DL) begin
              model_status[i] <= ST_RESET;
              model_done[i]   <= 1'b1;
            end
          end else if (model_hold_end) begin
            model_status[i] <= ST_RESET;
            model_done[i]   <= 1'b1;
          end else if (post_a_valid && (post_a_jid == i[3:0])) begin
            model_status[i] <= post_a_status;
            model_done[i]   <= 1'b1;
          end else if (post_b_valid && (post_b_jid == i[3:0])) begin
            model_status[i] <= post_b_status;
            model_info[i]   <= post_b_info;
            model_done[i]   <= 1'b1;
          end
        end
      end
    end
  end

  // CONTRACT OF THE DRIVERS
  // Assumed when the queue is proved alone, asserted everywhere else.
  a_contract_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc || (model_reserved < DEPTH_MAX));
  a_contract_alloc_not_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc && (ten_rst || (model_hold != 4'd0))));
  a_contract_post_a_open :
  assert property (@(posedge clk) disable iff (!rst_n) !post_a_valid || ten_rst || is_open(
      post_a_jid, model_retire, model_alloc, model_done
  ));
  a_contract_post_b_open :
  assert property (@(posedge clk) disable iff (!rst_n) !post_b_valid || ten_rst || is_open(
      post_b_jid, model_retire, model_alloc, model_done
  ));
  a_contract_post_c_open :
  assert property (@(posedge clk) disable iff (!rst_n) !post_c_valid || is_open(
      post_c_jid, model_retire, model_alloc, model_done
  ));
  a_contract_post_d_open :
  assert property (@(posedge clk) disable iff (!rst_n) !post_d_valid || is_open(
      post_d_jid, model_retire, model_alloc, model_done
  ));
  a_contract_posts_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((post_a_valid && post_b_valid && (post_a_jid == post_b_jid)) ||
        (post_a_valid && post_c_valid && (post_a_jid == post_c_jid)) ||
        (post_a_valid && post_d_valid && (post_a_jid == post_d_jid)) ||
        (post_b_valid && post_c_valid && (post_b_jid == post_c_jid)) ||
        (post_b_valid && post_d_valid && (post_b_jid == post_d_jid)) ||
        (post_c_valid && post_d_valid && (post_c_jid == post_d_jid))));

  // EXACTLY ONCE, IN ORDER
  a_hold_timer :
  assert property (@(posedge clk) disable iff (!rst_n) hold_timer == model_hold);
  a_model_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_retire - model_head <= model_reserved) && (model_reserved <= DEPTH_MAX));
  a_alloc_id :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_jid == (model_alloc[3:0] & INDEX_MASK));
  a_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_count == model_reserved);
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending == model_pending);
  a_visible_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_retire - model_head);
  a_head_entry :
  assert property (@(posedge clk) disable iff (!rst_n) head == model_head_word);
  a_retire_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cnt_done == model_done_pulse) && (cnt_abort == model_abort_pulse));
  a_abort_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_req == (retire_ready && !retire_ok)) && (!ev_req ||
      ((ev_code == model_status[retire_index]) && (ev_tag == model_tag[retire_index]) &&
       (ev_info == {model_type[retire_index], retire_index}))));

  // ENTRIES MATCH THE MODEL
  // Stated for every reserved entry so that the proof closes by induction.
  genvar ge;
  generate
    for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_entry
      wire reserved = in_window(ge, model_head, model_alloc);
      wire retired = in_window(ge, model_head, model_retire);
      a_retired_done :
      assert property (@(posedge clk) disable iff (!rst_n) !retired || model_done[ge]);
      a_entry_done :
      assert property (@(posedge clk) disable iff (!rst_n)
          !reserved || (entry_done[ge] == model_done[ge]));
      a_entry_status :
      assert property (@(posedge clk) disable iff (!rst_n)
          !reserved || !model_done[ge] || (entry_status[ge] == model_status[ge]));
      a_entry_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          !reserved || ((entry_tag[ge] == model_tag[ge]) &&
          (entry_type[ge] == model_type[ge]) && (entry_info[ge] == model_info[ge])));
    end
  endgenerate

`ifndef FORMAL
  a_retire_in_order_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_retire_now |=> (cnt_done || cnt_abort) && pending == model_pending);
  a_post_open_seq :
  assert property (@(posedge clk) disable iff (!rst_n) post_c_valid |-> is_open(
      post_c_jid, model_retire, model_alloc, model_done
  ));
`endif

endmodule

bind mtr_sched_cq mtr_sched_cq_order_chk #(
    .DEPTH(DEPTH)
) u_mtr_sched_cq_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ten_rst      (ten_rst),
    .alloc        (alloc),
    .alloc_tag    (alloc_tag),
    .alloc_type   (alloc_type),
    .alloc_jid    (alloc_jid),
    .alloc_count  (alloc_count),
    .post_a_valid (post_a_valid),
    .post_a_jid   (post_a_jid),
    .post_a_status(post_a_status),
    .post_b_valid (post_b_valid),
    .post_b_jid   (post_b_jid),
    .post_b_status(post_b_status),
    .post_b_info  (post_b_info),
    .post_c_valid (post_c_valid),
    .post_c_jid   (post_c_jid),
    .post_c_status(post_c_status),
    .post_d_valid (post_d_valid),
    .post_d_jid   (post_d_jid),
    .post_d_status(post_d_status),
    .pop          (pop),
    .head         (head),
    .count        (count),
    .ev_req       (ev_req),
    .ev_code      (ev_code),
    .ev_tag       (ev_tag),
    .ev_info      (ev_info),
    .ev_gnt       (ev_gnt),
    .cnt_done     (cnt_done),
    .cnt_abort    (cnt_abort),
    .pending      (pending),
    .entry_done   (entry_done),
    .entry_status (entry_status),
    .entry_tag    (entry_tag),
    .entry_type   (entry_type),
    .entry_info   (entry_info),
    .hold_timer   (hold_timer)
);
