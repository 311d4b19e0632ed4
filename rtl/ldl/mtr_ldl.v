// LDL^H factorization of the regularized Gram with pivot floor and inversion of L.

module mtr_ldl #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    gr_ldl_valid,
    ldl_gr_ready,
    gr_ldl_gram,
    gr_ldl_exp,
    gr_ldl_rho,
    gr_ldl_floor,
    gr_ldl_tenant,
    gr_ldl_jid,
    gr_ldl_group,
    gr_ldl_lastg,
    gr_ldl_kind,
    gr_ldl_layers,
    gr_ldl_mask,
    gr_ldl_bank,
    gr_ldl_base,
    gr_ldl_hslot,
    gr_ldl_ngroups,
    gr_ldl_zf_power,
    gr_ldl_auto_thr,
    gr_ldl_admm_budget,
    gr_ldl_drop,
    ldl_flt_valid,
    flt_ldl_ready,
    ldl_flt_row,
    ldl_flt_last,
    ldl_flt_linv,
    ldl_flt_dinv_mant,
    ldl_flt_dinv_exp,
    ldl_flt_pivot,
    ldl_flt_delta,
    ldl_flt_exp,
    ldl_flt_rho,
    ldl_flt_minpiv,
    ldl_flt_floor,
    ldl_flt_tenant,
    ldl_flt_jid,
    ldl_flt_group,
    ldl_flt_lastg,
    ldl_flt_kind,
    ldl_flt_layers,
    ldl_flt_mask,
    ldl_flt_bank,
    ldl_flt_base,
    ldl_flt_hslot,
    ldl_flt_ngroups,
    ldl_flt_zf_power,
    ldl_flt_auto_thr,
    ldl_flt_admm_budget,
    ldl_flt_drop,
    csr_ten_rst,
    csr_ten_in_rst,
    ldl_gr_hb_free,
    ldl_gr_hb_free_slot,
    ldl_csr_cnt_floor,
    ldl_csr_ev_valid,
    ldl_csr_ev_tenant,
    ldl_csr_ev_src,
    ldl_csr_ev_code,
    ldl_csr_ev_tag,
    ldl_csr_ev_info
);

  // Each module reads only some of the shared sizes and codes.
  // verilator lint_off UNUSEDPARAM
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // GRAM HAND-OFF
  input wire gr_ldl_valid;
  output wire ldl_gr_ready;
  input wire [GR_TRI_W-1:0] gr_ldl_gram;
  input wire [GR_EXP_W-1:0] gr_ldl_exp;
  input wire [GR_ENT_W-1:0] gr_ldl_rho;
  input wire [GR_ENT_W-1:0] gr_ldl_floor;
  input wire [TEN_W-1:0] gr_ldl_tenant;
  input wire [TAG_JID_W-1:0] gr_ldl_jid;
  input wire [GROUP_W-1:0] gr_ldl_group;
  input wire gr_ldl_lastg;
  input wire [TAG_KIND_W-1:0] gr_ldl_kind;
  input wire [LAY_W-1:0] gr_ldl_layers;
  input wire [TAG_MASK_W-1:0] gr_ldl_mask;
  input wire gr_ldl_bank;
  input wire [CMEM_AW-1:0] gr_ldl_base;
  input wire [TAG_HSLOT_W-1:0] gr_ldl_hslot;
  input wire [GROUP_W-1:0] gr_ldl_ngroups;
  input wire [ZF_CFG_W-1:0] gr_ldl_zf_power;
  input wire [TCFG_W-1:0] gr_ldl_auto_thr;
  input wire [GROUP_W-1:0] gr_ldl_admm_budget;
  input wire gr_ldl_drop;

  // FILTER BOUNDARY
  output wire ldl_flt_valid;
  input wire flt_ldl_ready;
  output wire [LAY_IDX_W-1:0] ldl_flt_row;
  output wire ldl_flt_last;
  output reg [LAY*GR_ENT_C-1:0] ldl_flt_linv;
  output wire [GR_ENT_W-1:0] ldl_flt_dinv_mant;
  output wire [LDL_DEXP_W-1:0] ldl_flt_dinv_exp;
  output wire [GR_ENT_W-1:0] ldl_flt_pivot;
  output wire [GR_ENT_W-1:0] ldl_flt_delta;
  output wire [GR_EXP_W-1:0] ldl_flt_exp;
  output wire [GR_ENT_W-1:0] ldl_flt_rho;
  output wire [GR_ENT_W-1:0] ldl_flt_minpiv;
  output wire ldl_flt_floor;
  output wire [TEN_W-1:0] ldl_flt_tenant;
  output wire [TAG_JID_W-1:0] ldl_flt_jid;
  output wire [GROUP_W-1:0] ldl_flt_group;
  output wire ldl_flt_lastg;
  output wire [TAG_KIND_W-1:0] ldl_flt_kind;
  output wire [LAY_W-1:0] ldl_flt_layers;
  output wire [TAG_MASK_W-1:0] ldl_flt_mask;
  output wire ldl_flt_bank;
  output wire [CMEM_AW-1:0] ldl_flt_base;
  output wire [TAG_HSLOT_W-1:0] ldl_flt_hslot;
  output wire [GROUP_W-1:0] ldl_flt_ngroups;
  output wire [ZF_CFG_W-1:0] ldl_flt_zf_power;
  output wire [TCFG_W-1:0] ldl_flt_auto_thr;
  output wire [GROUP_W-1:0] ldl_flt_admm_budget;
  output wire ldl_flt_drop;

  // SOFT RESET AND H BUFFER RELEASE
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] csr_ten_in_rst;
  output reg ldl_gr_hb_free;
  output reg [TAG_HSLOT_W-1:0] ldl_gr_hb_free_slot;

  // COUNTERS AND EVENTS
  output reg [TEN-1:0] ldl_csr_cnt_floor;
  output reg ldl_csr_ev_valid;
  output reg [TEN_W-1:0] ldl_csr_ev_tenant;
  output wire [LOG_SRC_W-1:0] ldl_csr_ev_src;
  output wire [LOG_CODE_W-1:0] ldl_csr_ev_code;
  output reg [LOG_TAG_W-1:0] ldl_csr_ev_tag;
  output reg [LOG_INFO_W-1:0] ldl_csr_ev_info;

  localparam ENT_W = GR_ENT_W;  // Q1.22 for A, Q5.18 for W and L^-1
  localparam CPX_E = GR_ENT_C;
  localparam GEXP_W = GR_EXP_W;
  localparam DEXP_W = LDL_DEXP_W;
  localparam PROD_W = 2 * ENT_W + 1;  // exact complex product part
  localparam WPROD_W = 2 * ENT_W + 1;  // A times mantissa
  localparam DIFF_W = ENT_W + 8;
  localparam [ENT_W-1:0] ONE_L = 24'd262144;  // 1.0 in Q5.18
  localparam [ENT_W-1:0] ENT_MAX = 24'h7fffff;
  localparam [ENT_W-1:0] ENT_MIN = 24'h800000;
  localparam [31:0] LAST_K32 = LAY - 1;
  localparam [LAY_IDX_W-1:0] LAST_K = LAST_K32[LAY_IDX_W-1:0];
  localparam signed [PROD_W-1:0] HALF18 = 1 <<< 17;
  localparam signed [WPROD_W-1:0] WROUND = 1;

  // SATURATION HELPERS
  function [ENT_W-1:0] sat_ent;
    input signed [DIFF_W-1:0] value;
    begin
      if (value > $signed({{(DIFF_W - ENT_W) {1'b0}}, ENT_MAX})) begin
        sat_ent = ENT_MAX;
      end else if (value < $signed({{(DIFF_W - ENT_W) {1'b1}}, ENT_MIN})) begin
        sat_ent = ENT_MIN;
      end else begin
        sat_ent = value[ENT_W-1:0];
      end
    end
  endfunction

  function [ENT_W-1:0] sat_w;
    input signed [WPROD_W-1:0] value;
    begin
      if (value > $signed({{(WPROD_W - ENT_W) {1'b0}}, ENT_MAX})) begin
        sat_w = ENT_MAX;
      end else if (value < $signed({{(WPROD_W - ENT_W) {1'b1}}, ENT_MIN})) begin
        sat_w = ENT_MIN;
      end else begin
        sat_w = value[ENT_W-1:0];
      end
    end
  endfunction


  // MATRIX STORE READS
  // The store is in mtr_ldl_scale, which also holds its loads and write-backs.
  wire [LAY*LAY*CPX_E-1:0] mat_bus;
  wire [        CPX_E-1:0] mat     [0:LAY*LAY-1];

  genvar entry_g;
  generate
    for (entry_g = 0; entry_g < LAY * LAY; entry_g = entry_g + 1) begin : g_entry
      assign mat[entry_g] = mat_bus[entry_g*CPX_E+:CPX_E];
    end
  endgenerate

  // GROUP STATE
  reg                  busy;
  reg                  out_act;
  reg  [LAY_IDX_W-1:0] out_row;
  reg  [    ENT_W-1:0] floor_eff;
  reg  [    LAY_W-1:0] layers;
  reg  [   GEXP_W-1:0] group_exp;
  reg  [    ENT_W-1:0] rho_norm;
  reg  [    TEN_W-1:0] tag_tenant;
  reg  [          3:0] tag_jid;
  reg  [  GROUP_W-1:0] tag_group;
  reg                  tag_lastg;
  reg  [          1:0] tag_kind;
  reg  [          3:0] tag_mask;
  reg                  tag_bank;
  reg  [  CMEM_AW-1:0] tag_base;
  reg  [          1:0] tag_hslot;
  reg  [  GROUP_W-1:0] tag_ngroups;
  reg  [ ZF_CFG_W-1:0] tag_zf_power;
  reg  [   TCFG_W-1:0] tag_auto_thr;
  reg  [  GROUP_W-1:0] tag_admm_budget;

  // SOFT RESET
  // A group of a tenant in soft reset is discarded at the take, or dropped at
  // the end of its factorization, and its H buffer slot is given back here.
  wire [      TEN-1:0] rst_hit = csr_ten_rst | csr_ten_in_rst;
  wire                 take_drop = gr_ldl_drop || rst_hit[gr_ldl_tenant];
  wire                 take = gr_ldl_valid && !busy;
  wire                 load = take && !take_drop;
  wire                 discard = take && take_drop;
  reg                  group_drop;
  wire                 drop_now = group_drop || rst_hit[tag_tenant];
  wire                 beat_done = out_act && flt_ldl_ready;

  assign ldl_gr_ready = !busy;

  // ISSUE CONTROL
  reg                  iss_act;
  reg  [LAY_IDX_W-1:0] iss_k;
  reg  [LAY_IDX_W-1:0] iss_row;
  reg                  wnext_v;
  reg  [LAY_IDX_W-1:0] wnext_k;
  reg  [    CPX_E-1:0] wnext                                        [0:LAY-1];
  reg  [    CPX_E-1:0] wcur                                         [0:LAY-1];

  wire                 iss_first = !iss_act && wnext_v;
  wire                 iss_v = iss_act || wnext_v;
  wire [LAY_IDX_W-1:0] cur_k = iss_act ? iss_k : wnext_k;
  wire [LAY_IDX_W-1:0] cur_row = iss_act ? iss_row : wnext_k + 1'b1;
  wire                 iss_end = iss_v && (cur_row == LAST_K);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_act <= 1'b0;
      iss_k   <= {LAY_IDX_W{1'b0}};
      iss_row <= {LAY_IDX_W{1'b0}};
    end else if (iss_v) begin
      iss_act <= !iss_end;
      iss_k   <= cur_k;
      iss_row <= cur_row + 1'b1;
    end
  end

  always @(posedge clk) begin : wcur_load
    integer lane;
    if (iss_first) begin
      for (lane = 0; lane < LAY; lane = lane + 1) begin
        wcur[lane] <= wnext[lane];
      end
    end
  end

  // ROW READS
  reg [CPX_E-1:0] row_i[0:LAY-1];  // row under update, or output row
  reg [CPX_E-1:0] row_k[0:LAY-1];  // pivot row
  reg [CPX_E-1:0] w_use[0:LAY-1];
  wire [LAY_IDX_W-1:0] read_i = out_act ? out_row : cur_row;

  always @(*) begin : row_reads
    integer lane;
    for (lane = 0; lane < LAY; lane = lane + 1) begin
      row_i[lane] = mat[read_i*LAY+lane];
      row_k[lane] = mat[cur_k*LAY+lane];
      w_use[lane] = iss_first ? wnext[lane] : wcur[lane];
    end
  end

  // OPERAND STAGE
  reg                 op_v_s1;
  reg                 op_tok_s1;
  reg [LAY_IDX_W-1:0] op_row_s1;
  reg [      LAY-1:0] op_en_s1;
  reg [    CPX_E-1:0] op_a_s1   [0:LAY-1];
  reg [    CPX_E-1:0] op_b_s1   [0:LAY-1];
  reg [    CPX_E-1:0] op_old_s1 [0:LAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_v_s1   <= 1'b0;
      op_tok_s1 <= 1'b0;
    end else begin
      op_v_s1   <= iss_v;
      op_tok_s1 <= iss_first;
    end
  end

  always @(posedge clk) begin : operand_stage
    integer lane;
    op_row_s1 <= cur_row;
    for (lane = 0; lane < LAY; lane = lane + 1) begin
      op_old_s1[lane] <= row_i[lane];
      if (lane > cur_k) begin
        op_a_s1[lane] <= w_use[lane];
      end else if (lane[LAY_IDX_W-1:0] == cur_k) begin
        op_a_s1[lane] <= {{ENT_W{1'b0}}, ONE_L};
      end else begin
        op_a_s1[lane] <= row_k[lane];
      end
      if (lane >= cur_row) begin
        op_b_s1[lane] <= row_k[cur_row];
      end else begin
        op_b_s1[lane] <= w_use[cur_row];
      end
      op_en_s1[lane] <= (lane >= cur_row) || (lane <= cur_k);
    end
  end

  // PRODUCTS
  wire signed [PROD_W-1:0] prod_re_s3[0:LAY-1];
  wire signed [PROD_W-1:0] prod_im_s3[0:LAY-1];

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LAY; lane_g = lane_g + 1) begin : g_lane
      mtr_cmul #(
          .AW(ENT_W),
          .BW(ENT_W)
      ) u_cmul (
          .clk(clk),
          .en(1'b1),
          .conj_b(1'b1),
          .a_re(op_a_s1[lane_g][ENT_W-1:0]),
          .a_im(op_a_s1[lane_g][CPX_E-1:ENT_W]),
          .b_re(op_b_s1[lane_g][ENT_W-1:0]),
          .b_im(op_b_s1[lane_g][CPX_E-1:ENT_W]),
          .p_re(prod_re_s3[lane_g]),
          .p_im(prod_im_s3[lane_g])
      );
    end
  endgenerate

  reg                 op_v_s2;
  reg                 op_tok_s2;
  reg [LAY_IDX_W-1:0] op_row_s2;
  reg [      LAY-1:0] op_en_s2;
  reg [    CPX_E-1:0] op_old_s2 [0:LAY-1];
  reg                 op_v_s3;
  reg                 op_tok_s3;
  reg [LAY_IDX_W-1:0] op_row_s3;
  reg [      LAY-1:0] op_en_s3;
  reg [    CPX_E-1:0] op_old_s3 [0:LAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_v_s2   <= 1'b0;
      op_tok_s2 <= 1'b0;
      op_v_s3   <= 1'b0;
      op_tok_s3 <= 1'b0;
    end else begin
      op_v_s2   <= op_v_s1;
      op_tok_s2 <= op_tok_s1;
      op_v_s3   <= op_v_s2;
      op_tok_s3 <= op_tok_s2;
    end
  end

  always @(posedge clk) begin : operand_delay
    integer lane;
    op_row_s2 <= op_row_s1;
    op_en_s2  <= op_en_s1;
    op_row_s3 <= op_row_s2;
    op_en_s3  <= op_en_s2;
    for (lane = 0; lane < LAY; lane = lane + 1) begin
      op_old_s2[lane] <= op_old_s1[lane];
      op_old_s3[lane] <= op_old_s2[lane];
    end
  end

  // WRITE-BACK VALUES
  reg [CPX_E-1:0] wb_new[0:LAY-1];

  always @(*) begin : writeback_values
    integer lane;
    // The rounded product fits in DIFF_W bits, the top bits are sign copies.
    // verilator lint_off UNUSEDSIGNAL
    reg signed [PROD_W-1:0] rnd_re;
    reg signed [PROD_W-1:0] rnd_im;
    // verilator lint_on UNUSEDSIGNAL
    reg signed [DIFF_W-1:0] diff_re;
    reg signed [DIFF_W-1:0] diff_im;
    for (lane = 0; lane < LAY; lane = lane + 1) begin
      rnd_re = (prod_re_s3[lane] + HALF18) >>> 18;
      rnd_im = (prod_im_s3[lane] + HALF18) >>> 18;
      diff_re = {{(DIFF_W - ENT_W) {op_old_s3[lane][ENT_W-1]}}, op_old_s3[lane][ENT_W-1:0]} - rnd_re[DIFF_W-1:0];
      diff_im = {{(DIFF_W - ENT_W) {op_old_s3[lane][CPX_E-1]}}, op_old_s3[lane][CPX_E-1:ENT_W]} - rnd_im[DIFF_W-1:0];
      wb_new[lane][ENT_W-1:0] = sat_ent(diff_re);
      if (lane[LAY_IDX_W-1:0] == op_row_s3) begin
        wb_new[lane][CPX_E-1:ENT_W] = {ENT_W{1'b0}};
      end else begin
        wb_new[lane][CPX_E-1:ENT_W] = sat_ent(diff_im);
      end
    end
  end

  // MATRIX WRITES
  wire [LAY*CPX_E-1:0] wb_bus;

  generate
    for (lane_g = 0; lane_g < LAY; lane_g = lane_g + 1) begin : g_wb_lane
      assign wb_bus[lane_g*CPX_E+:CPX_E] = wb_new[lane_g];
    end
  endgenerate

  // PIVOT AND RECIPROCAL
  // The token of row k+1 reaches the pivot stage in the cycle its write-back is visible.
  reg                  tok_v_s4;
  reg  [LAY_IDX_W-1:0] tok_k_s4;
  wire [LAY_IDX_W-1:0] piv_k = tok_k_s4;
  wire                 rcp_in_v;
  wire [    ENT_W-1:0] rcp_in_x;
  wire                 rcp_out_v;
  wire [LAY_IDX_W-1:0] rk;
  wire [    ENT_W-1:0] rcp_mant;
  wire [   DEXP_W-1:0] rcp_exp;
  wire                 floored;
  wire [LAY_IDX_W-1:0] floor_first;
  wire [    LAY_W-1:0] floor_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_v_s4 <= 1'b0;
      tok_k_s4 <= {LAY_IDX_W{1'b0}};
    end else if (load) begin
      tok_v_s4 <= 1'b1;
      tok_k_s4 <= {LAY_IDX_W{1'b0}};
    end else begin
      tok_v_s4 <= op_tok_s3;
      tok_k_s4 <= op_row_s3;
    end
  end

  mtr_ldl_pivot #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_pivot (
      .clk(clk),
      .rst_n(rst_n),
      .piv_load(load),
      .piv_floor(floor_eff),
      .piv_layers(layers),
      .piv_valid(tok_v_s4),
      .piv_k(piv_k),
      .piv_diag(mat[{piv_k, piv_k}][ENT_W-1:0]),
      .piv_rcp_in_valid(rcp_in_v),
      .piv_rcp_in_x(rcp_in_x),
      .piv_rcp_valid(rcp_out_v),
      .piv_rcp_k(rk),
      .piv_rcp_mant(rcp_mant),
      .piv_rcp_exp(rcp_exp),
      .piv_out_row(out_row),
      .piv_out_d(ldl_flt_pivot),
      .piv_out_delta(ldl_flt_delta),
      .piv_out_mant(ldl_flt_dinv_mant),
      .piv_out_exp(ldl_flt_dinv_exp),
      .piv_min(ldl_flt_minpiv),
      .piv_floored(floored),
      .piv_floor_first(floor_first),
      .piv_floor_count(floor_count)
  );

  // ROW OF L^H
  wire                          w_v_s1;
  wire        [  LAY_IDX_W-1:0] w_k_s1;
  wire        [       DEXP_W:0] w_shift_s1;
  wire        [LAY*WPROD_W-1:0] w_prod_re_bus;
  wire        [LAY*WPROD_W-1:0] w_prod_im_bus;
  wire signed [    WPROD_W-1:0] w_prod_re_s1  [0:LAY-1];
  wire signed [    WPROD_W-1:0] w_prod_im_s1  [0:LAY-1];
  reg                           w_v_s2;
  reg         [  LAY_IDX_W-1:0] w_k_s2;
  reg signed  [    WPROD_W-1:0] w_half_re_s2  [0:LAY-1];
  reg signed  [    WPROD_W-1:0] w_half_im_s2  [0:LAY-1];

  // The matrix store, the reciprocal and the first product stage form a
  // module of their own, which is laid out alone for the unit. Every input
  // of it faces a register or a short path, so its run keeps the half-period
  // input budget.
  mtr_ldl_scale #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .scale_load(load),
      .scale_gram(gr_ldl_gram),
      .scale_rho(gr_ldl_rho),
      .scale_wb_valid(op_v_s3),
      .scale_wb_row(op_row_s3),
      .scale_wb_en(op_en_s3),
      .scale_wb_data(wb_bus),
      .scale_mat(mat_bus),
      .scale_k(piv_k),
      .scale_rcp_in_valid(rcp_in_v),
      .scale_rcp_in_x(rcp_in_x),
      .scale_rcp_valid(rcp_out_v),
      .scale_rcp_k(rk),
      .scale_rcp_mant(rcp_mant),
      .scale_rcp_exp(rcp_exp),
      .scale_w_valid(w_v_s1),
      .scale_w_k(w_k_s1),
      .scale_w_shift(w_shift_s1),
      .scale_w_prod_re(w_prod_re_bus),
      .scale_w_prod_im(w_prod_im_bus)
  );

  generate
    for (lane_g = 0; lane_g < LAY; lane_g = lane_g + 1) begin : g_w_lane
      assign w_prod_re_s1[lane_g] = w_prod_re_bus[lane_g*WPROD_W+:WPROD_W];
      assign w_prod_im_s1[lane_g] = w_prod_im_bus[lane_g*WPROD_W+:WPROD_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_v_s2  <= 1'b0;
      wnext_v <= 1'b0;
      wnext_k <= {LAY_IDX_W{1'b0}};
    end else begin
      w_v_s2 <= w_v_s1;
      if (w_v_s2) begin
        wnext_v <= 1'b1;
        wnext_k <= w_k_s2;
      end else if (iss_first) begin
        wnext_v <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin : w_pipe
    integer lane;
    w_k_s2 <= w_k_s1;
    for (lane = 0; lane < LAY; lane = lane + 1) begin
      w_half_re_s2[lane] <= w_prod_re_s1[lane] >>> w_shift_s1;
      w_half_im_s2[lane] <= w_prod_im_s1[lane] >>> w_shift_s1;
      if (w_v_s2) begin
        wnext[lane] <= {
          sat_w((w_half_im_s2[lane] + WROUND) >>> 1), sat_w((w_half_re_s2[lane] + WROUND) >>> 1)
        };
      end
    end
  end

  // GROUP LOAD AND OUTPUT
  wire compute_done = rcp_out_v && (rk == LAST_K);
  wire compute_drop = compute_done && drop_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      out_act <= 1'b0;
      out_row <= {LAY_IDX_W{1'b0}};
      group_drop <= 1'b0;
      ldl_gr_hb_free <= 1'b0;
      ldl_gr_hb_free_slot <= {TAG_HSLOT_W{1'b0}};
    end else begin
      if (load) begin
        busy <= 1'b1;
      end else if (compute_drop || (beat_done && ldl_flt_last)) begin
        busy <= 1'b0;
      end
      if (compute_done && !drop_now) begin
        out_act <= 1'b1;
        out_row <= {LAY_IDX_W{1'b0}};
      end else if (beat_done) begin
        out_act <= !ldl_flt_last;
        out_row <= out_row + 1'b1;
      end
      if (load) begin
        group_drop <= 1'b0;
      end else if (busy && rst_hit[tag_tenant]) begin
        group_drop <= 1'b1;
      end
      ldl_gr_hb_free <= discard || compute_drop;
      if (discard) begin
        ldl_gr_hb_free_slot <= gr_ldl_hslot;
      end else if (compute_drop) begin
        ldl_gr_hb_free_slot <= tag_hslot;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      floor_eff <= (gr_ldl_floor == {ENT_W{1'b0}}) ? {{(ENT_W - 1) {1'b0}}, 1'b1} : gr_ldl_floor;
      layers <= gr_ldl_layers;
      group_exp <= gr_ldl_exp;
      rho_norm <= gr_ldl_rho;
      tag_tenant <= gr_ldl_tenant;
      tag_jid <= gr_ldl_jid;
      tag_group <= gr_ldl_group;
      tag_lastg <= gr_ldl_lastg;
      tag_kind <= gr_ldl_kind;
      tag_mask <= gr_ldl_mask;
      tag_bank <= gr_ldl_bank;
      tag_base <= gr_ldl_base;
      tag_hslot <= gr_ldl_hslot;
      tag_ngroups <= gr_ldl_ngroups;
      tag_zf_power <= gr_ldl_zf_power;
      tag_auto_thr <= gr_ldl_auto_thr;
      tag_admm_budget <= gr_ldl_admm_budget;
    end
  end

  always @(*) begin : linv_row
    integer col;
    for (col = 0; col < LAY; col = col + 1) begin
      if (col < out_row) begin
        ldl_flt_linv[col*CPX_E+:CPX_E] = row_i[col];
      end else begin
        ldl_flt_linv[col*CPX_E+:CPX_E] = {CPX_E{1'b0}};
      end
    end
  end

  assign ldl_flt_valid       = out_act;
  assign ldl_flt_row         = out_row;
  assign ldl_flt_last        = (out_row == LAST_K);
  assign ldl_flt_exp         = group_exp;
  assign ldl_flt_rho         = rho_norm;
  assign ldl_flt_floor       = floored;
  assign ldl_flt_tenant      = tag_tenant;
  assign ldl_flt_jid         = tag_jid;
  assign ldl_flt_group       = tag_group;
  assign ldl_flt_lastg       = tag_lastg;
  assign ldl_flt_kind        = tag_kind;
  assign ldl_flt_layers      = layers;
  assign ldl_flt_mask        = tag_mask;
  assign ldl_flt_bank        = tag_bank;
  assign ldl_flt_base        = tag_base;
  assign ldl_flt_hslot       = tag_hslot;
  assign ldl_flt_ngroups     = tag_ngroups;
  assign ldl_flt_zf_power    = tag_zf_power;
  assign ldl_flt_auto_thr    = tag_auto_thr;
  assign ldl_flt_admm_budget = tag_admm_budget;
  assign ldl_flt_drop        = group_drop;

  // FLOOR COUNTER AND EVENT
  // Padded to the event fields, the top bits are zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [LAY_IDX_W+3:0] first_wide = {4'd0, floor_first};
  wire [LAY_W+4:0] count_wide = {5'd0, floor_count};
  // verilator lint_on UNUSEDSIGNAL

  assign ldl_csr_ev_src  = EL_PIVOT;
  assign ldl_csr_ev_code = 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldl_csr_cnt_floor <= {TEN{1'b0}};
      ldl_csr_ev_valid  <= 1'b0;
      ldl_csr_ev_tenant <= {TEN_W{1'b0}};
      ldl_csr_ev_tag    <= 8'd0;
      ldl_csr_ev_info   <= 16'd0;
    end else begin
      ldl_csr_cnt_floor <= {TEN{1'b0}};
      ldl_csr_ev_valid  <= 1'b0;
      if (compute_done && floored && !drop_now) begin
        ldl_csr_cnt_floor[tag_tenant] <= 1'b1;
        ldl_csr_ev_valid  <= 1'b1;
        ldl_csr_ev_tenant <= tag_tenant;
        ldl_csr_ev_tag    <= tag_group;
        ldl_csr_ev_info   <= {1'b0, tag_jid, 2'b00, first_wide[3:0], count_wide[4:0]};
      end
    end
  end

endmodule
