// Inverse stage of the filter: upper triangle of A^-1, gain and interference per layer.

module mtr_filt_inv #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ldl_flt_valid,
    flt_ldl_ready,
    ldl_flt_row,
    ldl_flt_linv,
    ldl_flt_dinv_mant,
    ldl_flt_dinv_exp,
    ldl_flt_delta,
    ldl_flt_exp,
    ldl_flt_rho,
    ldl_flt_layers,
    inv_buf_free,
    inv_u_we,
    inv_u_row,
    inv_u_col,
    inv_u_data,
    inv_u_rd_row,
    inv_u_rowdata,
    inv_done,
    inv_coef_exp,
    inv_mu,
    inv_intf_exp,
    inv_intf_sum,
    inv_gain_t
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;  // M, P and U parts
  localparam ENT_C = 2 * ENT_W;
  localparam OPB_W = ENT_W + 1;  // second multiplier operand
  localparam PROD_W = ENT_W + OPB_W + 1;
  localparam SUM_W = PROD_W + 4;  // sum of 16 products
  localparam DEXP_W = 5;
  localparam GEXP_W = 6;
  localparam SCL_W = 40;  // Q.32 values
  localparam T_W = 33;
  localparam EXP_W = 8;  // signed block exponents
  localparam IDX_W = LAY_IDX_W;
  localparam X_W = 48;  // parts of X = U g
  localparam ISUM_W = 57;

  localparam [PROD_W-1:0] HALF_P = 1 << 22;
  localparam [PROD_W-1:0] MAX_P = {{(PROD_W - 23) {1'b0}}, {23{1'b1}}};
  localparam [PROD_W-1:0] MIN_P = {{(PROD_W - 23) {1'b1}}, 23'd0};
  localparam [SUM_W:0] ONE_S = 1;
  localparam [SUM_W:0] MAX_S = {{(SUM_W - 22) {1'b0}}, {23{1'b1}}};
  localparam [SUM_W:0] MIN_S = {{(SUM_W - 22) {1'b1}}, 23'd0};
  localparam [OPB_W-1:0] MAX_SC = {1'b0, {(OPB_W - 1) {1'b1}}};
  localparam integer LAY_LAST_I = LAY - 1;
  localparam [IDX_W:0] LAY_LAST = LAY_LAST_I[IDX_W:0];

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_ALIGN = 4'd1;
  localparam [3:0] ST_SCALE = 4'd2;
  localparam [3:0] ST_WAIT = 4'd3;
  localparam [3:0] ST_PROW = 4'd4;
  localparam [3:0] ST_DIAG = 4'd5;
  localparam [3:0] ST_EXP = 4'd6;
  localparam [3:0] ST_TRI = 4'd7;
  localparam [3:0] ST_VAR = 4'd8;
  localparam [3:0] ST_VNORM = 4'd9;
  localparam [3:0] ST_DONE = 4'd10;

  localparam [1:0] OP_PROW = 2'd0;
  localparam [1:0] OP_TRI = 2'd1;
  localparam [1:0] OP_VAR = 2'd2;

  input wire clk;
  input wire rst_n;

  // LDL BOUNDARY
  input wire ldl_flt_valid;
  output wire flt_ldl_ready;
  input wire [IDX_W-1:0] ldl_flt_row;
  // verilator lint_off UNUSEDSIGNAL
  // The last entry of the last row is above the diagonal and always zero.
  input wire [LAY*ENT_C-1:0] ldl_flt_linv;
  // verilator lint_on UNUSEDSIGNAL
  input wire [ENT_W-1:0] ldl_flt_dinv_mant;
  input wire [DEXP_W-1:0] ldl_flt_dinv_exp;
  input wire [ENT_W-1:0] ldl_flt_delta;
  input wire [GEXP_W-1:0] ldl_flt_exp;
  input wire [ENT_W-1:0] ldl_flt_rho;
  input wire [LAY_W-1:0] ldl_flt_layers;

  // INVERSE BUFFER
  input wire inv_buf_free;
  output reg inv_u_we;
  output reg [IDX_W-1:0] inv_u_row;
  output reg [IDX_W-1:0] inv_u_col;
  output reg [ENT_C-1:0] inv_u_data;
  output wire [IDX_W-1:0] inv_u_rd_row;
  input wire [LAY*ENT_C-1:0] inv_u_rowdata;  // row inv_u_rd_row of the buffer being written

  // GROUP RESULT
  output reg inv_done;
  output reg [EXP_W-1:0] inv_coef_exp;  // c of the coefficient step
  output wire [LAY*16-1:0] inv_mu;
  output wire [LAY*EXP_W-1:0] inv_intf_exp;  // 2 sX + 2b + 20
  output wire [LAY*ISUM_W-1:0] inv_intf_sum;  // Q
  output wire [LAY*T_W-1:0] inv_gain_t;  // T_k, (rho + delta_k) B[k][k] in Q.32

  integer n;
  genvar gk;
  genvar gc;

  // LEADING ONE
  function [6:0] bit_length;
    input [SUM_W+SCL_W-1:0] value;
    integer p;
    begin
      bit_length = 7'd0;
      for (p = 0; p < SUM_W + SCL_W; p = p + 1) begin
        if (value[p]) begin
          bit_length = p[6:0] + 7'd1;
        end
      end
    end
  endfunction

  // STATE
  reg [3:0] state;
  reg [IDX_W:0] count_k;
  reg [IDX_W:0] count_j;
  reg [LAY_W-1:0] layers;
  reg [GEXP_W-1:0] group_exp;
  reg [DEXP_W-1:0] exp_min;
  reg [6:0] shift_b;
  reg signed [EXP_W-1:0] inv_exp;  // b, A^-1 = U * 2^b
  reg [SUM_W-1:0] diag_or;

  // ROW STORES
  wire [ENT_C-1:0] m_ent[0:LAY*LAY-1];
  wire [ENT_C-1:0] p_ent[0:LAY*LAY-1];
  reg [ENT_W-1:0] recip_mant[0:LAY-1];
  reg [DEXP_W-1:0] recip_exp[0:LAY-1];
  reg [OPB_W-1:0] sum_rd[0:LAY-1];  // rho + delta
  reg [OPB_W-1:0] q_val[0:LAY-1];

  // ARRAY PIPE
  reg issue_valid;
  reg [1:0] issue_op;
  reg [IDX_W-1:0] issue_i;
  reg [IDX_W-1:0] issue_j;
  reg issue_diag;
  reg [ENT_W-1:0] issue_ukk;
  reg [ENT_W-1:0] op_a_re[0:LAY-1];
  reg [ENT_W-1:0] op_a_im[0:LAY-1];
  reg [OPB_W-1:0] op_b_re[0:LAY-1];
  reg [OPB_W-1:0] op_b_im[0:LAY-1];
  reg op_conj;
  wire [PROD_W-1:0] prod_re[0:LAY-1];
  wire [PROD_W-1:0] prod_im[0:LAY-1];
  reg [3:0] pipe_valid;  // stage 1 meets the products, stage 3 the tree sums
  reg [1:0] pipe_op[0:3];
  reg [IDX_W-1:0] pipe_i[0:3];
  reg [IDX_W-1:0] pipe_j[0:3];
  reg [3:0] pipe_diag;
  reg [ENT_W-1:0] pipe_ukk[0:3];
  reg [5:0] var_valid;  // stage 5 holds the half sums of the interference
  reg [IDX_W-1:0] var_k[0:5];

  assign flt_ldl_ready = (state == ST_IDLE);

  // M AND P STORES
  wire capture = ldl_flt_valid && flt_ldl_ready;
  reg prow_we;
  reg [IDX_W-1:0] prow_k;
  reg [ENT_C-1:0] prow_data[0:LAY-1];

  generate
    for (gk = 0; gk < LAY; gk = gk + 1) begin : g_row
      for (gc = 0; gc < LAY; gc = gc + 1) begin : g_col
        if (gc < gk) begin : g_lower
          reg [ENT_C-1:0] m_reg;
          reg [ENT_C-1:0] p_reg;
          always @(posedge clk) begin
            if (capture && (ldl_flt_row == gk)) begin
              m_reg <= ldl_flt_linv[gc*ENT_C+:ENT_C];
            end
            if (prow_we && (prow_k == gk)) begin
              p_reg <= prow_data[gc];
            end
          end
          assign m_ent[gk*LAY+gc] = m_reg;
          assign p_ent[gk*LAY+gc] = p_reg;
        end else if (gc == gk) begin : g_diag
          reg [ENT_C-1:0] p_reg;
          always @(posedge clk) begin
            if (prow_we && (prow_k == gk)) begin
              p_reg <= prow_data[gc];
            end
          end
          assign m_ent[gk*LAY+gc] = {{ENT_W{1'b0}}, 24'h040000};
          assign p_ent[gk*LAY+gc] = p_reg;
        end else begin : g_upper
          assign m_ent[gk*LAY+gc] = {ENT_C{1'b0}};
          assign p_ent[gk*LAY+gc] = {ENT_C{1'b0}};
        end
      end
    end
  endgenerate

  // ROW CAPTURE
  always @(posedge clk) begin
    if (capture) begin
      recip_mant[ldl_flt_row] <= ldl_flt_dinv_mant;
      recip_exp[ldl_flt_row] <= ldl_flt_dinv_exp;
      sum_rd[ldl_flt_row] <= {1'b0, ldl_flt_rho} + {1'b0, ldl_flt_delta};
      if (ldl_flt_row == {IDX_W{1'b0}}) begin
        group_exp <= ldl_flt_exp;
        layers <= ldl_flt_layers;
      end
    end
  end

  // ALIGNMENT
  reg [DEXP_W-1:0] exp_min_next;
  always @(*) begin
    exp_min_next = {DEXP_W{1'b1}};
    for (n = 0; n < LAY; n = n + 1) begin
      if ((n < layers) && (recip_exp[n] < exp_min_next)) begin
        exp_min_next = recip_exp[n];
      end
    end
  end

  // ISSUE OPERANDS
  wire [IDX_W-1:0] k_idx = count_k[IDX_W-1:0];
  wire [IDX_W-1:0] j_idx = count_j[IDX_W-1:0];
  wire [IDX_W-1:0] col_idx = (state == ST_DIAG) ? k_idx : j_idx;
  wire [31:0] k_int = {{(32 - IDX_W) {1'b0}}, k_idx};
  wire [31:0] col_int = {{(32 - IDX_W) {1'b0}}, col_idx};
  wire [ENT_W-1:0] u_diag_re = inv_u_rowdata[k_int*ENT_C+:ENT_W];

  assign inv_u_rd_row = k_idx;

  always @(posedge clk) begin
    for (n = 0; n < LAY; n = n + 1) begin
      case (state)
        ST_PROW: begin
          op_a_re[n] <= m_ent[k_int*LAY+n][ENT_W-1:0];
          op_a_im[n] <= m_ent[k_int*LAY+n][ENT_C-1:ENT_W];
          op_b_re[n] <= q_val[k_idx];
          op_b_im[n] <= {OPB_W{1'b0}};
        end
        ST_VAR: begin
          op_a_re[n] <= inv_u_rowdata[n*ENT_C+:ENT_W];
          op_a_im[n] <= inv_u_rowdata[n*ENT_C+ENT_W+:ENT_W];
          op_b_re[n] <= sum_rd[n][OPB_W-1] ? MAX_SC : sum_rd[n];
          op_b_im[n] <= {OPB_W{1'b0}};
        end
        default: begin
          op_a_re[n] <= p_ent[n*LAY+col_int][ENT_W-1:0];
          op_a_im[n] <= p_ent[n*LAY+col_int][ENT_C-1:ENT_W];
          op_b_re[n] <= {m_ent[n*LAY+k_int][ENT_W-1], m_ent[n*LAY+k_int][ENT_W-1:0]};
          op_b_im[n] <= {m_ent[n*LAY+k_int][ENT_C-1], m_ent[n*LAY+k_int][ENT_C-1:ENT_W]};
        end
      endcase
    end
    op_conj <= (state != ST_PROW);
  end

  // MULTIPLIERS
  generate
    for (gk = 0; gk < LAY; gk = gk + 1) begin : g_mul
      mtr_cmul #(
          .AW(ENT_W),
          .BW(OPB_W)
      ) u_cmul (
          .clk(clk),
          .en(1'b1),
          .conj_b(op_conj),
          .a_re(op_a_re[gk]),
          .a_im(op_a_im[gk]),
          .b_re(op_b_re[gk]),
          .b_im(op_b_im[gk]),
          .p_re(prod_re[gk]),
          .p_im(prod_im[gk])
      );
    end
  endgenerate

  // P ROWS
  function [ENT_W-1:0] round_sat24;
    input [PROD_W-1:0] value;
    reg signed [PROD_W-1:0] r;
    begin
      r = ($signed(value) + $signed(HALF_P)) >>> 23;
      if (r > $signed(MAX_P)) begin
        round_sat24 = 24'h7fffff;
      end else if (r < $signed(MIN_P)) begin
        round_sat24 = 24'h800000;
      end else begin
        round_sat24 = r[ENT_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prow_we <= 1'b0;
    end else begin
      prow_we <= pipe_valid[1] && (pipe_op[1] == OP_PROW);
    end
  end

  always @(posedge clk) begin
    prow_k <= pipe_i[1];
    for (n = 0; n < LAY; n = n + 1) begin
      prow_data[n] <= {round_sat24(prod_im[n]), round_sat24(prod_re[n])};
    end
  end

  // TREE
  reg [SUM_W-1:0] tree_re_a[0:3];
  reg [SUM_W-1:0] tree_im_a[0:3];
  reg [SUM_W-1:0] tree_re;
  reg [SUM_W-1:0] tree_im;

  function [SUM_W-1:0] sext_prod;
    input [PROD_W-1:0] value;
    begin
      sext_prod = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  integer m;
  reg [SUM_W-1:0] tree_re_c[0:3];
  reg [SUM_W-1:0] tree_im_c[0:3];

  // Quarter sums, products beyond LAY count as zero in the small build.
  always @(*) begin
    for (n = 0; n < 4; n = n + 1) begin
      tree_re_c[n] = {SUM_W{1'b0}};
      tree_im_c[n] = {SUM_W{1'b0}};
      for (m = 0; m < 4; m = m + 1) begin
        if (4 * n + m < LAY) begin
          tree_re_c[n] = tree_re_c[n] + sext_prod(prod_re[4*n+m]);
          tree_im_c[n] = tree_im_c[n] + sext_prod(prod_im[4*n+m]);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 4; n = n + 1) begin
      tree_re_a[n] <= tree_re_c[n];
      tree_im_a[n] <= tree_im_c[n];
    end
    tree_re <= tree_re_a[0] + tree_re_a[1] + tree_re_a[2] + tree_re_a[3];
    tree_im <= tree_im_a[0] + tree_im_a[1] + tree_im_a[2] + tree_im_a[3];
  end

  // PIPE TAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= 4'd0;
      var_valid  <= 6'd0;
    end else begin
      pipe_valid <= {pipe_valid[2:0], issue_valid};
      var_valid  <= {var_valid[4:0], pipe_valid[1] && (pipe_op[1] == OP_VAR)};
    end
  end

  always @(posedge clk) begin
    pipe_op[0] <= issue_op;
    pipe_i[0] <= issue_i;
    pipe_j[0] <= issue_j;
    pipe_diag[0] <= issue_diag;
    pipe_ukk[0] <= issue_ukk;
    for (n = 1; n < 4; n = n + 1) begin
      pipe_op[n] <= pipe_op[n-1];
      pipe_i[n] <= pipe_i[n-1];
      pipe_j[n] <= pipe_j[n-1];
      pipe_diag[n] <= pipe_diag[n-1];
      pipe_ukk[n] <= pipe_ukk[n-1];
    end
    var_k[0] <= pipe_i[1];
    for (n = 1; n < 6; n = n + 1) begin
      var_k[n] <= var_k[n-1];
    end
  end

  // MANTISSAS OF A^-1
  wire tri_out = pipe_valid[3] && (pipe_op[3] == OP_TRI);

  function [ENT_W-1:0] norm24;
    input [SUM_W-1:0] value;
    input [6:0] sh;
    reg signed [SUM_W:0] r;
    begin
      if (sh == 7'd0) begin
        r = $signed({value[SUM_W-1], value});
      end else begin
        r = ($signed({value[SUM_W-1], value}) + $signed(ONE_S <<< (sh - 7'd1))) >>> sh;
      end
      if (r > $signed(MAX_S)) begin
        norm24 = 24'h7fffff;
      end else if (r < $signed(MIN_S)) begin
        norm24 = 24'h800000;
      end else begin
        norm24 = r[ENT_W-1:0];
      end
    end
  endfunction

  wire tri_inside = ({1'b0, pipe_i[3]} < layers) && ({1'b0, pipe_j[3]} < layers);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_u_we <= 1'b0;
    end else begin
      inv_u_we <= tri_out && !pipe_diag[3];
    end
  end

  always @(posedge clk) begin
    inv_u_row <= pipe_i[3];
    inv_u_col <= pipe_j[3];
    if (tri_inside) begin
      inv_u_data <= {
        (pipe_i[3] == pipe_j[3]) ? {ENT_W{1'b0}} : norm24(tree_im, shift_b),
        norm24(tree_re, shift_b)
      };
    end else begin
      inv_u_data <= {ENT_C{1'b0}};
    end
  end

  // GAIN AND INTERFERENCE
  reg [LAY*X_W-1:0] var_x_re;
  reg [LAY*X_W-1:0] var_x_im;

  always @(*) begin
    for (n = 0; n < LAY; n = n + 1) begin
      var_x_re[n*X_W+:X_W] = prod_re[n][X_W-1:0];
      var_x_im[n*X_W+:X_W] = prod_im[n][X_W-1:0];
    end
  end

  mtr_filt_intf #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_intf (
      .clk(clk),
      .intf_x_re(var_x_re),
      .intf_x_im(var_x_im),
      .intf_row(pipe_i[1]),
      .intf_rd(sum_rd[pipe_i[1]]),
      .intf_ukk(pipe_ukk[1]),
      .intf_exp_b(inv_exp),
      .intf_valid(var_valid[5]),
      .intf_k(var_k[5]),
      .intf_layers(layers),
      .inv_mu(inv_mu),
      .inv_intf_exp(inv_intf_exp),
      .inv_intf_sum(inv_intf_sum),
      .inv_gain_t(inv_gain_t)
  );

  // CONTROL
  wire pipe_busy = issue_valid || (pipe_valid != 4'd0) || (var_valid != 6'd0) || prow_we ||
      inv_u_we;
  wire [IDX_W:0] lay_last = LAY_LAST;
  wire [6:0] diag_len = bit_length({{SCL_W{1'b0}}, diag_or});
  wire [6:0] shift_next = (diag_len > 7'd23) ? diag_len - 7'd23 : 7'd0;
  wire [EXP_W-1:0] inv_exp_next = {1'b0, shift_next} - 8'd14 - {3'b000, exp_min};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      count_k <= {(IDX_W + 1) {1'b0}};
      count_j <= {(IDX_W + 1) {1'b0}};
      issue_valid <= 1'b0;
      issue_op <= OP_PROW;
      issue_i <= {IDX_W{1'b0}};
      issue_j <= {IDX_W{1'b0}};
      issue_diag <= 1'b0;
      issue_ukk <= {ENT_W{1'b0}};
      exp_min <= {DEXP_W{1'b0}};
      shift_b <= 7'd0;
      inv_exp <= {EXP_W{1'b0}};
      diag_or <= {SUM_W{1'b0}};
      inv_done <= 1'b0;
      inv_coef_exp <= {EXP_W{1'b0}};
    end else begin
      inv_done <= 1'b0;
      issue_valid <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (capture && (ldl_flt_row == lay_last[IDX_W-1:0])) begin
            state <= ST_ALIGN;
          end
        end
        ST_ALIGN: begin
          exp_min <= exp_min_next;
          state   <= ST_SCALE;
        end
        ST_SCALE: begin
          state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (inv_buf_free) begin
            state   <= ST_PROW;
            count_k <= {(IDX_W + 1) {1'b0}};
            diag_or <= {SUM_W{1'b0}};
          end
        end
        ST_PROW: begin
          issue_valid <= 1'b1;
          issue_op <= OP_PROW;
          issue_i <= k_idx;
          if (count_k == lay_last) begin
            count_k <= {(IDX_W + 1) {1'b0}};
            state   <= ST_DIAG;
          end else begin
            count_k <= count_k + 1'b1;
          end
        end
        ST_DIAG: begin
          // P rows must be written before the products read them.
          if (!pipe_busy || count_k != 0) begin
            issue_valid <= 1'b1;
            issue_op <= OP_TRI;
            issue_i <= k_idx;
            issue_j <= k_idx;
            issue_diag <= 1'b1;
            if (count_k == lay_last) begin
              state <= ST_EXP;
            end else begin
              count_k <= count_k + 1'b1;
            end
          end
        end
        ST_EXP: begin
          if (!pipe_busy) begin
            shift_b <= shift_next;
            inv_exp <= inv_exp_next;
            count_k <= {(IDX_W + 1) {1'b0}};
            count_j <= {(IDX_W + 1) {1'b0}};
            state   <= ST_TRI;
          end
        end
        ST_TRI: begin
          issue_valid <= 1'b1;
          issue_op <= OP_TRI;
          issue_i <= k_idx;
          issue_j <= j_idx;
          issue_diag <= 1'b0;
          if (count_j == lay_last) begin
            if (count_k == lay_last) begin
              count_k <= {(IDX_W + 1) {1'b0}};
              state   <= ST_VAR;
            end else begin
              count_k <= count_k + 1'b1;
              count_j <= count_k + 1'b1;
            end
          end else begin
            count_j <= count_j + 1'b1;
          end
        end
        ST_VAR: begin
          // Rows of U are read back once every mantissa is written.
          if (!pipe_busy || count_k != 0) begin
            issue_valid <= 1'b1;
            issue_op <= OP_VAR;
            issue_i <= k_idx;
            issue_ukk <= u_diag_re;
            if (count_k == lay_last) begin
              state <= ST_VNORM;
            end else begin
              count_k <= count_k + 1'b1;
            end
          end
        end
        ST_VNORM: begin
          if (!pipe_busy) begin
            state <= ST_DONE;
          end
        end
        default: begin
          inv_done <= 1'b1;
          inv_coef_exp <= inv_exp - {2'b00, group_exp} + 8'sd12;
          state <= ST_IDLE;
        end
      endcase

      if (pipe_valid[3] && pipe_diag[3] && ({1'b0, pipe_i[3]} < layers)) begin
        diag_or <= diag_or | tree_re;
      end
    end
  end

  // ALIGNED RECIPROCALS
  always @(posedge clk) begin
    if (state == ST_SCALE) begin
      for (n = 0; n < LAY; n = n + 1) begin
        if (n < layers) begin
          if (recip_exp[n] == exp_min) begin
            q_val[n] <= {1'b0, recip_mant[n]};
          end else begin
            q_val[n] <= ({1'b0, recip_mant[n]} +
                         ({{(OPB_W - 1) {1'b0}}, 1'b1} << (recip_exp[n] - exp_min - 1'b1))) >>
                (recip_exp[n] - exp_min);
          end
        end else begin
          q_val[n] <= {OPB_W{1'b0}};
        end
      end
    end
  end

endmodule
