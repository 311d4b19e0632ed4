// Box projection and multiplier update of one real value of an ADMM vector.

module mtr_admm_box #(
    parameter VAL_W = 16
) (
    input  wire [VAL_W-1:0] x,            // tile op result
    input  wire [VAL_W-1:0] lambda,       // multiplier of the previous iteration
    input  wire [VAL_W-2:0] box,          // half-width, positive
    output wire [VAL_W-1:0] lambda_next,
    output wire [  VAL_W:0] diff,         // z - lambda_next
    output wire [VAL_W-1:0] final_x       // clip(x)
);

  localparam signed [VAL_W:0] VAL_MAX = (1 <<< (VAL_W - 1)) - 1;
  localparam signed [VAL_W:0] VAL_MIN = -(1 <<< (VAL_W - 1));

  wire signed [VAL_W:0] box_pos = $signed({2'b00, box});
  wire signed [VAL_W:0] box_neg = -box_pos;

  // BOX
  wire signed [VAL_W:0] sum = $signed({x[VAL_W-1], x}) + $signed({lambda[VAL_W-1], lambda});
  wire signed [VAL_W:0] z = (sum > box_pos) ? box_pos : (sum < box_neg) ? box_neg : sum;
  wire signed [VAL_W:0] excess = (sum > box_pos) ? sum - box_pos :
      (sum < box_neg) ? sum - box_neg : {(VAL_W + 1) {1'b0}};

  // MULTIPLIER
  wire signed [VAL_W:0] lambda_sat = (excess > VAL_MAX) ? VAL_MAX :
      (excess < VAL_MIN) ? VAL_MIN : excess;

  assign lambda_next = lambda_sat[VAL_W-1:0];
  assign diff = z - lambda_sat;

  // OUTPUT
  wire signed [VAL_W:0] x_ext = $signed({x[VAL_W-1], x});

  assign final_x = (x_ext > box_pos) ? box_pos[VAL_W-1:0] :
      (x_ext < box_neg) ? box_neg[VAL_W-1:0] : x;

endmodule
