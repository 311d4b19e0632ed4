// Round half up by a fixed shift and saturate, flagging a saturated result.

module mtr_dlout_round #(
    parameter IN_W  = 33,
    parameter SHIFT = 14,
    parameter OUT_W = 16
) (
    value,
    rounded,
    clipped
);

  localparam RND_W = IN_W + 1 - SHIFT;
  localparam [IN_W:0] HALF = 1 << (SHIFT - 1);
  localparam [RND_W-1:0] MAX = (1 << (OUT_W - 1)) - 1;
  localparam [RND_W-1:0] MIN = ~MAX;

  input wire [IN_W-1:0] value;
  output reg [OUT_W-1:0] rounded;
  output reg clipped;

  // The bits below the shift only carry the rounding.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W:0] biased = {value[IN_W-1], value} + HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RND_W-1:0] shifted = biased[IN_W:SHIFT];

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
