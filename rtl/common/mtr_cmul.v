// Two-stage pipelined complex multiplier with an exact result and optional conjugate of b.

module mtr_cmul #(
    parameter AW = 16,
    parameter BW = 16
) (
    input  wire                    clk,
    input  wire                    en,
    input  wire                    conj_b,
    input  wire signed [   AW-1:0] a_re,
    input  wire signed [   AW-1:0] a_im,
    input  wire signed [   BW-1:0] b_re,
    input  wire signed [   BW-1:0] b_im,
    output reg signed  [AW+BW : 0] p_re,
    output reg signed  [AW+BW : 0] p_im
);

  localparam PROD_W = AW + BW;
  localparam SUM_W = AW + BW + 1;
  localparam LATENCY = 2;  // inputs to p_re and p_im

  reg signed  [PROD_W-1:0] re_re_s1;
  reg signed  [PROD_W-1:0] im_im_s1;
  reg signed  [PROD_W-1:0] re_im_s1;
  reg signed  [PROD_W-1:0] im_re_s1;
  reg                      conj_s1;

  wire signed [ SUM_W-1:0] re_re_ext_s1;
  wire signed [ SUM_W-1:0] im_im_ext_s1;
  wire signed [ SUM_W-1:0] re_im_ext_s1;
  wire signed [ SUM_W-1:0] im_re_ext_s1;

  // STAGE 1 PRODUCTS
  always @(posedge clk) begin
    if (en) begin
      re_re_s1 <= a_re * b_re;
      im_im_s1 <= a_im * b_im;
      re_im_s1 <= a_re * b_im;
      im_re_s1 <= a_im * b_re;
      conj_s1  <= conj_b;
    end
  end

  assign re_re_ext_s1 = {re_re_s1[PROD_W-1], re_re_s1};
  assign im_im_ext_s1 = {im_im_s1[PROD_W-1], im_im_s1};
  assign re_im_ext_s1 = {re_im_s1[PROD_W-1], re_im_s1};
  assign im_re_ext_s1 = {im_re_s1[PROD_W-1], im_re_s1};

  // STAGE 2 SUMS
  always @(posedge clk) begin
    if (en) begin
      if (conj_s1) begin
        p_re <= re_re_ext_s1 + im_im_ext_s1;
        p_im <= im_re_ext_s1 - re_im_ext_s1;
      end else begin
        p_re <= re_re_ext_s1 - im_im_ext_s1;
        p_im <= im_re_ext_s1 + re_im_ext_s1;
      end
    end
  end

endmodule
