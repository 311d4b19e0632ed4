// Box projection and multiplier update of one real value of an ADMM vector, in two stages.

module mtr_admm_box #(
    parameter VAL_W = 16
) (
    input  wire             clk,
    input  wire [VAL_W-1:0] x,            // tile op result
    input  wire [VAL_W-1:0] lambda,       // multiplier of the previous iteration
    input  wire [VAL_W-2:0] box,          // half-width, positive
    output wire [VAL_W-1:0] lambda_next,  // one cycle after the inputs
    output wire [  VAL_W:0] diff,         // z - lambda_next
    output wire [VAL_W-1:0] final_x       // clip(x)
);

  localparam EDGE_W = VAL_W + 2;
  localparam signed [EDGE_W-1:0] VAL_MAX = (1 <<< (VAL_W - 1)) - 1;
  localparam signed [EDGE_W-1:0] VAL_MIN = -(1 <<< (VAL_W - 1));

  // STAGE 1 SUM AND BOX EDGES
  // The distances to both edges are formed next to the sum, so the second stage only selects.
  wire signed [EDGE_W-1:0] x_ext = {{2{x[VAL_W-1]}}, x};
  wire signed [EDGE_W-1:0] lambda_ext = {{2{lambda[VAL_W-1]}}, lambda};
  wire signed [EDGE_W-1:0] box_ext = {3'b000, box};
  wire signed [EDGE_W-1:0] sum = x_ext + lambda_ext;
  wire signed [EDGE_W-1:0] above = x_ext + lambda_ext - box_ext;  // sum - B
  wire signed [EDGE_W-1:0] below = x_ext + lambda_ext + box_ext;  // sum + B

  reg signed [EDGE_W-1:0] sum_s2;
  reg signed [EDGE_W-1:0] above_s2;
  reg signed [EDGE_W-1:0] below_s2;
  reg signed [EDGE_W-1:0] box_s2;
  reg [VAL_W-1:0] final_s2;

  always @(posedge clk) begin
    sum_s2 <= sum;
    above_s2 <= above;
    below_s2 <= below;
    box_s2 <= box_ext;
    final_s2 <= (x_ext > box_ext) ? box_ext[VAL_W-1:0] :
        (x_ext < -box_ext) ? -box_ext[VAL_W-1:0] : x;
  end

  // STAGE 2 CLIP AND MULTIPLIER
  wire over = !above_s2[EDGE_W-1] && (above_s2 != {EDGE_W{1'b0}});
  wire under = below_s2[EDGE_W-1];
  wire signed [EDGE_W-1:0] z = over ? box_s2 : under ? -box_s2 : sum_s2;
  wire signed [EDGE_W-1:0] lambda_sat = over ? ((above_s2 > VAL_MAX) ? VAL_MAX : above_s2) :
      under ? ((below_s2 < VAL_MIN) ? VAL_MIN : below_s2) : {EDGE_W{1'b0}};

  // z and the saturated multiplier both fit VAL_W + 1 bits, and so does their difference.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EDGE_W-1:0] diff_full = z - lambda_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lambda_next = lambda_sat[VAL_W-1:0];
  assign diff = diff_full[VAL_W:0];
  assign final_x = final_s2;

endmodule
