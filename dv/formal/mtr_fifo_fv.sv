// Formal harness of the FIFO with free handshakes and data.

module mtr_fifo_fv #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready
);

  wire                       in_ready;
  wire                       out_valid;
  wire [          WIDTH-1:0] out_data;
  wire [$clog2(DEPTH+1)-1:0] count;

  // RESET IN THE FIRST CYCLE
  reg                        init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  mtr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

  // REACHABILITY
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == DEPTH);

endmodule
