// One tile of the apply array: LAY rows of LANE_ANT complex multipliers, each row summed.

module mtr_apply_tile #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    swap_next,
    swap_dl_next,
    shadow_ul,
    shadow_dl,
    tcoef,
    pre_valid,
    pre_mode,
    in_valid,
    vec,
    lvec,
    uvec,
    sum
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROWS = LAY;
  localparam COLS = LANE_ANT;
  localparam ROW_GROUP = LAY / LANE_ANT;  // rows that share one downlink antenna
  localparam SET_W = ROWS * COLS * COEF_CPX_W;
  localparam ROW_SET_W = COLS * COEF_CPX_W;
  localparam PROD_W = COEF_W + SMP_W + 1;  // one part of a complex product
  localparam PART_W = PROD_W + 2;  // after the first tree stage
  localparam SUM_W = PROD_W + 4;  // after the second tree stage
  localparam GROUPS = (COLS + 3) / 4;  // at most four, so COLS is at most 16

  input wire clk;
  input wire rst_n;

  // COEFFICIENTS
  input wire swap_next;  // the op in stage 0 swaps the full shadow set in
  input wire swap_dl_next;  // and lays it out for a downlink op
  input wire [SET_W-1:0] shadow_ul;  // row r, column c at index r * COLS + c
  input wire [SET_W-1:0] shadow_dl;
  input wire [SET_W-1:0] tcoef;  // active tile set, same order

  // OPERANDS
  input wire pre_valid;  // op in stage 1
  input wire [AP_MODE_W-1:0] pre_mode;
  input wire in_valid;  // op in stage 2, with its operands
  input wire [LANE_W-1:0] vec;
  input wire [LVEC_W-1:0] lvec;
  input wire [LANE_W-1:0] uvec;
  output reg [ROWS*2*SUM_W-1:0] sum;  // row r as {Q, I}, four cycles after the operands

  // STAGE VALIDS
  reg valid_s1;
  reg valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  genvar row;
  genvar col;
  genvar group;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row

      // ROW CONTROL
      // Every row has its own copy of the swap, operand selects and stage enables, and keep
      // stops synthesis from merging the copies. One shared enable would load 175,000 flops.
      reg swap;
      reg swap_dl;
      reg sel_ul;
      reg sel_dl;
      reg sel_tile;
      reg mul_en;
      reg tree_one_en;
      reg tree_two_en;

      (* keep *) always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          swap        <= 1'b0;
          swap_dl     <= 1'b0;
          sel_ul      <= 1'b0;
          sel_dl      <= 1'b0;
          sel_tile    <= 1'b0;
          mul_en      <= 1'b0;
          tree_one_en <= 1'b0;
          tree_two_en <= 1'b0;
        end else begin
          swap        <= swap_next;
          swap_dl     <= swap_dl_next;
          sel_ul      <= pre_valid && (pre_mode == AP_MODE_UL);
          sel_dl      <= pre_valid && (pre_mode == AP_MODE_DL);
          sel_tile    <= pre_valid && (pre_mode == AP_MODE_TILE);
          mul_en      <= pre_valid | in_valid;
          tree_one_en <= valid_s1;
          tree_two_en <= valid_s2;
        end
      end

      // ACTIVE FULL SET
      reg [ROW_SET_W-1:0] coef;

      always @(posedge clk) begin
        if (swap) begin
          coef <= swap_dl ? shadow_dl[row*ROW_SET_W+:ROW_SET_W] : shadow_ul[row*ROW_SET_W+:ROW_SET_W];
        end
      end

      // PRODUCTS
      // Column c multiplies antenna c of the lane for W y, layer (row mod ROW_GROUP) COLS + c for
      // P s and entry c of the lane's part of u for A^-1 u.
      wire [4*GROUPS*PROD_W-1:0] prod_re_s2;
      wire [4*GROUPS*PROD_W-1:0] prod_im_s2;

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam LAYER = (row % ROW_GROUP) * COLS + col;

        wire [COEF_CPX_W-1:0] a = sel_tile ? tcoef[(row*COLS+col)*COEF_CPX_W+:COEF_CPX_W]
            : coef[col*COEF_CPX_W+:COEF_CPX_W];
        wire [     CPX_W-1:0] b = ({CPX_W{sel_ul}} & vec[col*CPX_W+:CPX_W])
            | ({CPX_W{sel_dl}} & lvec[LAYER*CPX_W+:CPX_W]) | ({CPX_W{sel_tile}} & uvec[col*CPX_W+:CPX_W]);

        mtr_cmul #(
            .AW(COEF_W),
            .BW(SMP_W)
        ) u_cmul (
            .clk(clk),
            .en(mul_en),
            .conj_b(1'b0),
            .a_re(a[0+:COEF_W]),
            .a_im(a[COEF_W+:COEF_W]),
            .b_re(b[0+:SMP_W]),
            .b_im(b[SMP_W+:SMP_W]),
            .p_re(prod_re_s2[col*PROD_W+:PROD_W]),
            .p_im(prod_im_s2[col*PROD_W+:PROD_W])
        );
      end

      if (4 * GROUPS > COLS) begin : g_pad
        assign prod_re_s2[4*GROUPS*PROD_W-1:COLS*PROD_W] = {(4 * GROUPS - COLS) * PROD_W{1'b0}};
        assign prod_im_s2[4*GROUPS*PROD_W-1:COLS*PROD_W] = {(4 * GROUPS - COLS) * PROD_W{1'b0}};
      end

      // TREE STAGE ONE
      wire [4*GROUPS*PART_W-1:0] ext_re_s2;
      wire [4*GROUPS*PART_W-1:0] ext_im_s2;
      wire [        4*SUM_W-1:0] part_re_s3;
      wire [        4*SUM_W-1:0] part_im_s3;

      for (col = 0; col < 4 * GROUPS; col = col + 1) begin : g_ext
        wire [PROD_W-1:0] re = prod_re_s2[col*PROD_W+:PROD_W];
        wire [PROD_W-1:0] im = prod_im_s2[col*PROD_W+:PROD_W];

        assign ext_re_s2[col*PART_W+:PART_W] = {{2{re[PROD_W-1]}}, re};
        assign ext_im_s2[col*PART_W+:PART_W] = {{2{im[PROD_W-1]}}, im};
      end

      for (group = 0; group < 4; group = group + 1) begin : g_group
        if (group < GROUPS) begin : g_used
          reg [PART_W-1:0] re_s3;
          reg [PART_W-1:0] im_s3;

          always @(posedge clk) begin
            if (tree_one_en) begin
              re_s3 <= (ext_re_s2[(4*group+0)*PART_W+:PART_W] + ext_re_s2[(4*group+1)*PART_W+:PART_W])
                  + (ext_re_s2[(4*group+2)*PART_W+:PART_W] + ext_re_s2[(4*group+3)*PART_W+:PART_W]);
              im_s3 <= (ext_im_s2[(4*group+0)*PART_W+:PART_W] + ext_im_s2[(4*group+1)*PART_W+:PART_W])
                  + (ext_im_s2[(4*group+2)*PART_W+:PART_W] + ext_im_s2[(4*group+3)*PART_W+:PART_W]);
            end
          end

          assign part_re_s3[group*SUM_W+:SUM_W] = {{2{re_s3[PART_W-1]}}, re_s3};
          assign part_im_s3[group*SUM_W+:SUM_W] = {{2{im_s3[PART_W-1]}}, im_s3};
        end else begin : g_unused
          assign part_re_s3[group*SUM_W+:SUM_W] = {SUM_W{1'b0}};
          assign part_im_s3[group*SUM_W+:SUM_W] = {SUM_W{1'b0}};
        end
      end

      // TREE STAGE TWO
      always @(posedge clk) begin
        if (tree_two_en) begin
          sum[row*2*SUM_W+:SUM_W] <= (part_re_s3[0+:SUM_W] + part_re_s3[SUM_W+:SUM_W])
              + (part_re_s3[2*SUM_W+:SUM_W] + part_re_s3[3*SUM_W+:SUM_W]);
          sum[row*2*SUM_W+SUM_W+:SUM_W] <= (part_im_s3[0+:SUM_W] + part_im_s3[SUM_W+:SUM_W])
              + (part_im_s3[2*SUM_W+:SUM_W] + part_im_s3[3*SUM_W+:SUM_W]);
        end
      end
    end
  endgenerate

endmodule
