// Reference queue for the flop-based FIFO: no overflow, no loss, no duplicate, order.

// The disable conditions sample rst_n on the clock while the design uses it asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mtr_fifo_order_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       clear,
    input wire                       in_valid,
    input wire                       in_ready,
    input wire [          WIDTH-1:0] in_data,
    input wire                       out_valid,
    input wire                       out_ready,
    input wire [          WIDTH-1:0] out_data,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [CNT_W:0] FULL = DEPTH[CNT_W:0];

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // REFERENCE QUEUE
  reg [WIDTH-1:0] ref_mem[0:DEPTH-1];
  reg [PTR_W-1:0] ref_wr;
  reg [PTR_W-1:0] ref_rd;
  reg [CNT_W:0] ref_count;  // one bit wider, so an overflow shows

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr    <= {PTR_W{1'b0}};
      ref_rd    <= {PTR_W{1'b0}};
      ref_count <= {(CNT_W + 1) {1'b0}};
    end else if (clear) begin
      ref_wr    <= {PTR_W{1'b0}};
      ref_rd    <= {PTR_W{1'b0}};
      ref_count <= {(CNT_W + 1) {1'b0}};
    end else begin
      if (push) begin
        ref_wr <= ref_wr + 1'b1;
      end
      if (pop) begin
        ref_rd <= ref_rd + 1'b1;
      end
      ref_count <= ref_count + {{CNT_W{1'b0}}, push} - {{CNT_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push && !clear) begin
      ref_mem[ref_wr] <= in_data;
    end
  end

  wire [WIDTH-1:0] ref_head = ref_mem[ref_rd];

  // NO OVERFLOW, NO UNDERFLOW
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !push || (ref_count < FULL));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || (ref_count != '0));

  // NOTHING LOST OR DUPLICATED
  a_count_match :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, count} == ref_count);
  a_valid_match :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (ref_count != '0));
  a_ready_match :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (ref_count != FULL));

  // ORDER
  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || (out_data == ref_head));

`ifndef FORMAL
  a_head_order_seq :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == ref_head);
  a_no_overflow_seq :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ref_count < FULL);
`endif

endmodule

bind mtr_fifo mtr_fifo_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mtr_fifo_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
