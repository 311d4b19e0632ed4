// Two-port RAM wrapper, one read and one write port, with a behavioral model.

module mtr_sram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output reg  [        WIDTH-1:0] rdata
);

  // BEHAVIORAL MODEL
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // A read of the address written in the same cycle returns the old data.
  always @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
