// Bound assertions for the flop-based FIFO.

module mtr_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       clear,
    input wire                       in_valid,
    input wire                       in_ready,
    input wire                       out_valid,
    input wire                       out_ready,
    input wire [          WIDTH-1:0] out_data,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [CNT_W-1:0] FULL = CNT_W'(DEPTH);

  wire             push = in_valid && in_ready;
  wire             pop = out_valid && out_ready;
  wire [CNT_W-1:0] next_count = count + CNT_W'(push) - CNT_W'(pop);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COUNT RANGE
  a_count_range :
  assert property (count <= FULL);

  // NO PUSH WHEN FULL, NO POP WHEN EMPTY
  a_no_push_full :
  assert property (push |-> count != FULL);
  a_no_pop_empty :
  assert property (pop |-> count != '0);

  // FLAGS FOLLOW COUNT
  a_ready_flag :
  assert property (in_ready == (count != FULL));
  a_valid_flag :
  assert property (out_valid == (count != '0));

  // COUNT TRACKS HANDSHAKES
  a_count_step :
  assert property (rst_n && !clear |=> count == $past(next_count));
  a_clear_empties :
  assert property (rst_n && clear |=> count == '0);

  // HEAD HELD UNDER BACKPRESSURE
  a_head_stable :
  assert property (rst_n && out_valid && !out_ready && !clear |=> out_valid && $stable(out_data));

endmodule

bind mtr_fifo mtr_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mtr_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
