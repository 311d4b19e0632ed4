// Drop the low bits of a value that already carries its rounding half, and saturate.

module mtr_dlout_round #(
    parameter IN_W  = 34,
    parameter SHIFT = 14,
    parameter OUT_W = 16
) (
    biased,
    rounded,
    clipped
);

  localparam RND_W = IN_W - SHIFT;
  localparam [RND_W-1:0] MAX = (1 << (OUT_W - 1)) - 1;
  localparam [RND_W-1:0] MIN = ~MAX;

  // The bits below the shift only carried the rounding.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [IN_W-1:0] biased;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [OUT_W-1:0] rounded;
  output reg clipped;

  wire signed [RND_W-1:0] shifted = biased[IN_W-1:SHIFT];

  always @(*) begin
    clipped = 1'b1;
    if (shifted > $signed(MAX)) begin
      rounded = MAX[OUT_W-1:0];
    end else if (shifted < $signed(MIN)) begin
      rounded = MIN[OUT_W-1:0];
    end else begin
      rounded = shifted[OUT_W-1:0];
      clipped = 1'b0;
    end
  end

endmodule
