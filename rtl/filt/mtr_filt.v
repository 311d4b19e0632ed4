// Filter build from L^-1, D^-1 and H into cmem records, MMSE equalizer or ZF precoder.

module mtr_filt #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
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
    ldl_flt_drop,
    ldl_flt_ngroups,
    ldl_flt_zf_power,
    ldl_flt_auto_thr,
    ldl_flt_admm_budget,
    csr_ten_rst_next,
    csr_ten_in_rst_next,
    flt_csr_auto_valid,
    flt_csr_auto_tenant,
    flt_csr_auto_bank,
    flt_csr_auto_admm,
    flt_gr_hb_re,
    flt_gr_hb_raddr,
    gr_flt_hb_rdata,
    flt_gr_hb_free,
    flt_gr_hb_free_slot,
    flt_cm_wr_valid,
    ap_cm_rd_valid,
    ap_cm_rd_addr,
    flt_cm_wr_tenant,
    flt_cm_wr_addr,
    flt_cm_wr_data,
    cm_flt_fault,
    cm_flt_fault_tenant,
    flt_sch_est_done,
    flt_sch_est_tenant,
    flt_sch_est_jid,
    flt_sch_est_nfloor,
    flt_sch_est_fault
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;
  localparam ENT_C = 2 * ENT_W;
  localparam DEXP_W = 5;
  localparam GEXP_W = 6;
  localparam EXP_W = 8;
  localparam FLEN_W = 6;
  localparam MASK_W = LANES;
  localparam IDX_W = LAY_IDX_W;
  localparam QUADS = ANT / 4;
  localparam PROD_W = ENT_W + SMP_W + 1;
  localparam F_W = PROD_W + 4;
  localparam FWORD_W = 4 * 2 * F_W;
  localparam FBUF_DEPTH = 2 * LAY * QUADS;
  localparam FBUF_AW = $clog2(FBUF_DEPTH);
  // group context {tenant, jid, group, lastg, layers, base, hslot, floor}
  localparam TAG_W = TEN_W + 4 + GROUP_W + 1 + LAY_W + CMEM_AW + 2 + 1;
  localparam ISUM_W = 57;
  localparam T_W = 33;  // T_k of the gain step
  localparam SCALE_W = GEXP_W + ENT_W;  // {E, rho}
  // context {tag, c, E, rho, mu, interference exponents, interference sums}
  localparam IEXP_LSB = LAY * ISUM_W;
  localparam MU_LSB = IEXP_LSB + LAY * EXP_W;
  localparam RHO_LSB = MU_LSB + LAY * 16;
  localparam GEXP_LSB = RHO_LSB + ENT_W;
  localparam CEXP_LSB = GEXP_LSB + GEXP_W;
  localparam CTX_W = CEXP_LSB + EXP_W + TAG_W;
  localparam ZCTX_W = 1 + ZF_CFG_W;  // {zf, P}
  localparam ACTX_W = 3 + CMEM_AW;  // {admm, auto, bank, side slot address}
  localparam PIV_W = ENT_W + 64;  // minimum pivot times 2^E
  localparam NSH_W = 6;
  localparam NF_W = 54;
  localparam GM_W = 25;
  localparam SIDE_IDX_W = (TREC_WORDS > 1) ? $clog2(TREC_WORDS) : 1;

  input wire clk;
  input wire rst_n;

  // LDL BOUNDARY
  input wire ldl_flt_valid;
  output wire flt_ldl_ready;
  input wire [IDX_W-1:0] ldl_flt_row;
  // verilator lint_off UNUSEDSIGNAL
  // Rows come in order and the mask is already applied in the H buffer, so the
  // last flag, the pivots and the mask are not needed.
  input wire ldl_flt_last;
  input wire [ENT_W-1:0] ldl_flt_pivot;
  input wire [MASK_W-1:0] ldl_flt_mask;
  // verilator lint_on UNUSEDSIGNAL
  input wire [1:0] ldl_flt_kind;
  input wire [ENT_W-1:0] ldl_flt_minpiv;
  input wire ldl_flt_bank;
  input wire [LAY*ENT_C-1:0] ldl_flt_linv;
  input wire [ENT_W-1:0] ldl_flt_dinv_mant;
  input wire [DEXP_W-1:0] ldl_flt_dinv_exp;
  input wire [ENT_W-1:0] ldl_flt_delta;
  input wire [GEXP_W-1:0] ldl_flt_exp;
  input wire [ENT_W-1:0] ldl_flt_rho;
  input wire ldl_flt_floor;
  input wire [TEN_W-1:0] ldl_flt_tenant;
  input wire [3:0] ldl_flt_jid;
  input wire [GROUP_W-1:0] ldl_flt_group;
  input wire ldl_flt_lastg;
  input wire [LAY_W-1:0] ldl_flt_layers;
  input wire [CMEM_AW-1:0] ldl_flt_base;
  input wire [1:0] ldl_flt_hslot;

  input wire ldl_flt_drop;
  input wire [GROUP_W-1:0] ldl_flt_ngroups;
  input wire [ZF_CFG_W-1:0] ldl_flt_zf_power;
  input wire [TCFG_W-1:0] ldl_flt_auto_thr;
  input wire [GROUP_W-1:0] ldl_flt_admm_budget;

  // TENANT CONFIGURATION AND SOFT RESET

  // AUTO CHOICE
  output wire flt_csr_auto_valid;
  output wire [TEN_W-1:0] flt_csr_auto_tenant;
  output wire flt_csr_auto_bank;
  output wire flt_csr_auto_admm;
  input wire [TEN-1:0] csr_ten_rst_next;
  input wire [TEN-1:0] csr_ten_in_rst_next;

  // H BUFFER
  output wire flt_gr_hb_re;
  output wire [HBUF_AW-1:0] flt_gr_hb_raddr;
  input wire [LVEC_W-1:0] gr_flt_hb_rdata;
  output wire flt_gr_hb_free;
  output wire [1:0] flt_gr_hb_free_slot;

  // CMEM WRITE
  output wire flt_cm_wr_valid;
  input wire ap_cm_rd_valid;  // reads of mtr_apply, which a write gives way to
  input wire [CMEM_AW-1:0] ap_cm_rd_addr;
  output wire [TEN_W-1:0] flt_cm_wr_tenant;
  output wire [CMEM_AW-1:0] flt_cm_wr_addr;
  output wire [CMEM_W-1:0] flt_cm_wr_data;
  input wire cm_flt_fault;
  input wire [TEN_W-1:0] cm_flt_fault_tenant;

  // EST JOB DONE
  output wire flt_sch_est_done;
  output wire [TEN_W-1:0] flt_sch_est_tenant;
  output wire [3:0] flt_sch_est_jid;
  output wire [7:0] flt_sch_est_nfloor;
  output wire flt_sch_est_fault;

  genvar gb;
  genvar gi;
  genvar gj;

  // GROUP TAG
  reg [TAG_W-1:0] tag_in;
  reg [SCALE_W-1:0] scale_in;
  reg [ZCTX_W-1:0] zctx_in;
  wire capture = ldl_flt_valid && flt_ldl_ready;

  always @(posedge clk) begin
    if (capture && (ldl_flt_row == {IDX_W{1'b0}})) begin
      tag_in <= {
        ldl_flt_tenant,
        ldl_flt_jid,
        ldl_flt_group,
        ldl_flt_lastg,
        ldl_flt_layers,
        ldl_flt_base,
        ldl_flt_hslot,
        ldl_flt_floor
      };
      scale_in <= {ldl_flt_exp, ldl_flt_rho};
      zctx_in <= {ldl_flt_kind == KIND_ZF, ldl_flt_zf_power};
    end
  end

  // ADMM AND AUTO CHOICE
  // AUTO groups of a tenant take ADMM in group order while the minimum pivot is
  // under the threshold and the bank's budget lasts. The count restarts at group 0.
  reg [7:0] admm_used[0:TEN-1];
  reg [ACTX_W-1:0] actx_in;
  wire row0 = capture && (ldl_flt_row == {IDX_W{1'b0}});
  wire [7:0] used_base = (ldl_flt_group == {GROUP_W{1'b0}}) ? 8'd0 : admm_used[ldl_flt_tenant];
  wire [PIV_W-1:0] piv_scaled = {{(PIV_W - ENT_W) {1'b0}}, ldl_flt_minpiv} << ldl_flt_exp;
  wire [PIV_W-1:0] thr_scaled = {{(PIV_W - TCFG_W) {1'b0}}, ldl_flt_auto_thr} << 22;
  wire auto_pick = (piv_scaled < thr_scaled) && (used_base < ldl_flt_admm_budget);
  wire is_auto = (ldl_flt_kind == KIND_AUTO);
  wire admm_pick = (ldl_flt_kind == KIND_ADMM) || (is_auto && auto_pick);
  wire [GROUP_W-1:0] side_index = (ldl_flt_kind == KIND_ADMM) ? ldl_flt_group : used_base;
  // verilator lint_off UNUSEDSIGNAL
  // Addresses wrap at CMEM_AW bits like the record address.
  wire [31:0] side_offset = {{(32 - GROUP_W) {1'b0}}, ldl_flt_ngroups} * REC_WORDS +
      {{(32 - GROUP_W) {1'b0}}, side_index} * TREC_WORDS;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin : auto_choice
    integer t;
    if (!rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        admm_used[t] <= 8'd0;
      end
    end else if (row0 && is_auto) begin
      admm_used[ldl_flt_tenant] <= used_base + {7'd0, auto_pick};
    end
  end

  always @(posedge clk) begin
    if (row0) begin
      actx_in <= {admm_pick, is_auto, ldl_flt_bank, ldl_flt_base + side_offset[CMEM_AW-1:0]};
    end
  end

  // SOFT RESET
  // A group of a tenant in soft reset still runs through the stages, so that
  // its H buffer slot is freed in order, but nothing of it is written. The unit takes the soft
  // reset a cycle ahead and registers it, as mtr_filt_out does for the coefficient writes.
  reg [TEN-1:0] rst_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_hit <= {TEN{1'b0}};
    end else begin
      rst_hit <= csr_ten_rst_next | csr_ten_in_rst_next;
    end
  end

  wire [TEN_W-1:0] tenant_in = tag_in[TAG_W-1-:TEN_W];
  reg drop_in;
  reg [1:0] u_drop;
  reg [1:0] w_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_in <= 1'b0;
    end else if (capture && (ldl_flt_row == {IDX_W{1'b0}})) begin
      drop_in <= ldl_flt_drop || rst_hit[ldl_flt_tenant];
    end else if ((capture && ldl_flt_drop) || rst_hit[tenant_in]) begin
      drop_in <= 1'b1;
    end
  end

  // INVERSE STAGE
  wire inv_buf_free;
  wire inv_u_we;
  wire [IDX_W-1:0] inv_u_row;
  wire [IDX_W-1:0] inv_u_col;
  wire [ENT_C-1:0] inv_u_data;
  wire [IDX_W-1:0] inv_u_rd_row;
  wire [LAY*ENT_C-1:0] inv_u_rowdata;
  wire inv_done;
  wire [EXP_W-1:0] inv_coef_exp;
  wire [LAY*16-1:0] inv_mu;
  wire [LAY*EXP_W-1:0] inv_intf_exp;
  wire [LAY*ISUM_W-1:0] inv_intf_sum;
  wire [LAY*T_W-1:0] inv_gain_t;

  mtr_filt_inv #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .ldl_flt_valid(ldl_flt_valid),
      .flt_ldl_ready(flt_ldl_ready),
      .ldl_flt_row(ldl_flt_row),
      .ldl_flt_linv(ldl_flt_linv),
      .ldl_flt_dinv_mant(ldl_flt_dinv_mant),
      .ldl_flt_dinv_exp(ldl_flt_dinv_exp),
      .ldl_flt_delta(ldl_flt_delta),
      .ldl_flt_exp(ldl_flt_exp),
      .ldl_flt_rho(ldl_flt_rho),
      .ldl_flt_layers(ldl_flt_layers),
      .inv_buf_free(inv_buf_free),
      .inv_u_we(inv_u_we),
      .inv_u_row(inv_u_row),
      .inv_u_col(inv_u_col),
      .inv_u_data(inv_u_data),
      .inv_u_rd_row(inv_u_rd_row),
      .inv_u_rowdata(inv_u_rowdata),
      .inv_done(inv_done),
      .inv_coef_exp(inv_coef_exp),
      .inv_mu(inv_mu),
      .inv_intf_exp(inv_intf_exp),
      .inv_intf_sum(inv_intf_sum),
      .inv_gain_t(inv_gain_t)
  );

  // INVERSE BUFFERS, upper triangle of U, two groups
  reg [1:0] u_full;
  reg u_wsel;
  reg u_rsel;
  reg [CTX_W-1:0] u_ctx[0:1];
  reg [ZCTX_W-1:0] u_zctx[0:1];
  reg [ACTX_W-1:0] u_actx[0:1];
  reg [LAY*T_W-1:0] u_gain_t[0:1];
  wire [LAY*LAY*ENT_C-1:0] u_flat[0:1];
  wire [IDX_W-1:0] prod_u_row;
  wire [LAY*ENT_C-1:0] prod_u_rowdata;

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_ubuf
      for (gi = 0; gi < LAY; gi = gi + 1) begin : g_row
        for (gj = 0; gj < LAY; gj = gj + 1) begin : g_col
          if (gj >= gi) begin : g_upper
            reg [ENT_C-1:0] entry;
            always @(posedge clk) begin
              if (inv_u_we && (u_wsel == gb) && (inv_u_row == gi) && (inv_u_col == gj)) begin
                entry <= inv_u_data;
              end
            end
            assign u_flat[gb][(gi*LAY+gj)*ENT_C+:ENT_C] = entry;
          end else begin : g_lower
            assign u_flat[gb][(gi*LAY+gj)*ENT_C+:ENT_C] = {ENT_C{1'b0}};
          end
        end
      end
    end
  endgenerate

  // Row k of A^-1 reads the upper triangle and conjugates below the diagonal.
  function [LAY*ENT_C-1:0] u_row;
    input [LAY*LAY*ENT_C-1:0] flat;
    input [IDX_W-1:0] k;
    integer j;
    integer row;
    reg [ENT_C-1:0] entry;
    begin
      row = {{(32 - IDX_W) {1'b0}}, k};
      for (j = 0; j < LAY; j = j + 1) begin
        if (j >= row) begin
          entry = flat[(row*LAY+j)*ENT_C+:ENT_C];
        end else begin
          entry = flat[(j*LAY+row)*ENT_C+:ENT_C];
          entry = {-entry[ENT_C-1:ENT_W], entry[ENT_W-1:0]};
        end
        u_row[j*ENT_C+:ENT_C] = entry;
      end
    end
  endfunction

  assign inv_u_rowdata  = u_row(u_flat[u_wsel], inv_u_rd_row);
  assign inv_buf_free   = !u_full[u_wsel];

  // PRODUCT STAGE
  wire prod_busy;
  wire prod_u_free;
  wire prod_done;
  wire [FLEN_W-1:0] prod_flen;
  wire prod_wr_en;
  wire [FBUF_AW-1:0] prod_wr_addr;
  wire [FWORD_W-1:0] prod_wr_data;
  reg [1:0] w_full;
  reg w_wsel;
  reg w_rsel;
  reg w_cur;
  reg [CTX_W-1:0] w_ctx[0:1];
  reg [FLEN_W-1:0] w_flen[0:1];
  reg [ZCTX_W-1:0] w_zctx[0:1];
  reg [ACTX_W-1:0] w_actx[0:1];
  reg [LAY*T_W-1:0] w_gain_t[0:1];
  reg [NSH_W-1:0] w_nsh[0:1];
  wire [CTX_W-1:0] ctx_head = u_ctx[u_rsel];
  wire [ZCTX_W-1:0] zctx_head = u_zctx[u_rsel];
  wire [ACTX_W-1:0] actx_head = u_actx[u_rsel];
  wire prod_start = !prod_busy && u_full[u_rsel] && !w_full[w_wsel];
  wire [NF_W-1:0] prod_norm;
  wire prod_u_read;

  // ZF norm shift sN = max(floor((36 - c) / 2) - 20, 0), since E - b = 12 - c.
  wire signed [EXP_W+1:0] head_cexp = $signed({{2{ctx_head[CEXP_LSB+EXP_W-1]}}, ctx_head[CEXP_LSB+:EXP_W]});
  wire signed [EXP_W+1:0] head_half = (10'sd36 - head_cexp) >>> 1;
  wire [NSH_W-1:0] head_nsh = (head_half > 10'sd20) ? (head_half[NSH_W-1:0] - 6'd20) : {NSH_W{1'b0}};

  // An ADMM group multiplies the identity, so the product is the matched filter conj(H).
  wire [LAY*ENT_C-1:0] prod_u_raw = u_row(u_flat[u_rsel], prod_u_row);
  wire [LAY_W-1:0] head_layers = ctx_head[CTX_W-TAG_W+CMEM_AW+3+:LAY_W];
  reg [LAY*ENT_C-1:0] identity_row;

  always @(*) begin : identity
    integer j;
    identity_row = {(LAY * ENT_C) {1'b0}};
    for (j = 0; j < LAY; j = j + 1) begin
      if ((j == {{(32 - IDX_W) {1'b0}}, prod_u_row}) && ({1'b0, prod_u_row} < head_layers)) begin
        identity_row[j*ENT_C+:ENT_W] = {{(ENT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign prod_u_rowdata = actx_head[ACTX_W-1] ? identity_row : prod_u_raw;

  mtr_filt_prod #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_prod (
      .clk(clk),
      .rst_n(rst_n),
      .prod_start(prod_start),
      .prod_hslot(ctx_head[CTX_W-TAG_W+1+:2]),
      .prod_half(w_wsel),
      .prod_busy(prod_busy),
      .prod_u_row(prod_u_row),
      .prod_u_rowdata(prod_u_rowdata),
      .prod_u_read(prod_u_read),
      .prod_u_free(prod_u_free),
      .prod_done(prod_done),
      .prod_flen(prod_flen),
      .prod_zf(zctx_head[ZCTX_W-1]),
      .prod_norm_shift(head_nsh),
      .prod_norm(prod_norm),
      .flt_gr_hb_re(flt_gr_hb_re),
      .flt_gr_hb_raddr(flt_gr_hb_raddr),
      .gr_flt_hb_rdata(gr_flt_hb_rdata),
      .flt_gr_hb_free(flt_gr_hb_free),
      .flt_gr_hb_free_slot(flt_gr_hb_free_slot),
      .prod_wr_en(prod_wr_en),
      .prod_wr_addr(prod_wr_addr),
      .prod_wr_data(prod_wr_data)
  );

  // ZF GAIN
  wire gain_done;
  wire gain_done_tag;
  wire [GM_W-1:0] gain_mant;
  wire [5:0] gain_shift;
  wire signed [6:0] gain_z;
  wire [FLEN_W-1:0] gain_fshift;
  reg [GM_W-1:0] w_gain[0:1];
  reg [5:0] w_gshift[0:1];
  reg [6:0] w_gz[0:1];
  reg [FLEN_W-1:0] w_gfshift[0:1];
  wire [ZF_CFG_W-1:0] power_cur = w_zctx[w_cur][ZF_CFG_W-1:0];

  mtr_filt_gain #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .gain_start(prod_done),
      .gain_tag(w_cur),
      .gain_norm(prod_norm),
      .gain_norm_shift(w_nsh[w_cur]),
      .gain_power(power_cur),
      .gain_flen(prod_flen),
      .gain_done(gain_done),
      .gain_done_tag(gain_done_tag),
      .gain_mant(gain_mant),
      .gain_shift(gain_shift),
      .gain_z(gain_z),
      .gain_fshift(gain_fshift)
  );

  // ADMM SIDE SLOT
  // b = c + E - 12 of the group at the head of the inverse buffers.
  wire signed [EXP_W-1:0] head_b = ctx_head[CEXP_LSB+:EXP_W] + {2'b00, ctx_head[GEXP_LSB+:GEXP_W]} - 8'd12;
  wire [SIDE_IDX_W-1:0] out_side_word;
  wire [CMEM_W-1:0] out_side_data;
  wire [5:0] out_side_tshift;

  mtr_filt_side #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_side (
      .clk(clk),
      .rst_n(rst_n),
      .side_start(prod_start),
      .side_half(w_wsel),
      .side_b(head_b),
      .side_read(prod_u_read),
      .side_row(prod_u_row),
      .side_rowdata(prod_u_raw),
      .side_rd_half(w_rsel),
      .side_rd_word(out_side_word),
      .side_rd_data(out_side_data),
      .side_rd_tshift(out_side_tshift)
  );

  // PRODUCT BUFFER
  wire out_rd_en;
  wire [FBUF_AW-1:0] out_rd_addr;
  wire signed [6:0] quant_mmse_z;
  wire quant_zf;
  wire [FLEN_W-1:0] quant_zf_fshift;
  wire [GM_W-1:0] quant_zf_gain;
  wire signed [6:0] quant_zf_z;
  wire [4*COEF_CPX_W-1:0] quant_chunk;
  wire [FWORD_W-1:0] out_rd_data;

  mtr_sram_1r1w #(
      .DEPTH(FBUF_DEPTH),
      .WIDTH(FWORD_W)
  ) u_fbuf (
      .clk(clk),
      .we(prod_wr_en),
      .waddr(prod_wr_addr),
      .wdata(prod_wr_data),
      .re(out_rd_en),
      .raddr(out_rd_addr),
      .rdata(out_rd_data)
  );

  // OUTPUT STAGE
  wire out_busy;
  wire out_free;
  wire [CTX_W-1:0] ctx_out = w_ctx[w_rsel];
  wire out_start = !out_busy && w_full[w_rsel];
  wire [TAG_W-1:0] tag_out = ctx_out[CTX_W-1-:TAG_W];
  wire [ZCTX_W-1:0] zctx_out = w_zctx[w_rsel];
  wire [ACTX_W-1:0] actx_out = w_actx[w_rsel];
  // ADMM coefficients take c' = 12 - E in place of c.
  wire [EXP_W-1:0] coef_exp_out = actx_out[ACTX_W-1] ? 8'd12 - {2'b00, ctx_out[GEXP_LSB+:GEXP_W]} :
      ctx_out[CEXP_LSB+:EXP_W];

  mtr_filt_out #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .out_start(out_start),
      .out_busy(out_busy),
      .out_half(w_rsel),
      .out_flen(w_flen[w_rsel]),
      .out_tenant(tag_out[TAG_W-1-:TEN_W]),
      .out_jid(tag_out[TAG_W-TEN_W-1-:4]),
      .out_group(tag_out[TAG_W-TEN_W-5-:GROUP_W]),
      .out_lastg(tag_out[LAY_W+CMEM_AW+3]),
      .out_layers(tag_out[CMEM_AW+3+:LAY_W]),
      .out_base(tag_out[3+:CMEM_AW]),
      .out_floor(tag_out[0]),
      .out_coef_exp(coef_exp_out),
      .out_group_exp(ctx_out[GEXP_LSB+:GEXP_W]),
      .out_rho(ctx_out[RHO_LSB+:ENT_W]),
      .out_mu(ctx_out[MU_LSB+:LAY*16]),
      .out_intf_exp(ctx_out[IEXP_LSB+:LAY*EXP_W]),
      .out_intf_sum(ctx_out[0+:LAY*ISUM_W]),
      .out_drop(w_drop[w_rsel]),
      .out_admm(actx_out[ACTX_W-1]),
      .out_auto(actx_out[CMEM_AW+1]),
      .out_bank(actx_out[CMEM_AW]),
      .out_gain_t(w_gain_t[w_rsel]),
      .out_side_addr(actx_out[CMEM_AW-1:0]),
      .out_side_word(out_side_word),
      .out_side_data(out_side_data),
      .out_side_tshift(out_side_tshift),
      .csr_ten_rst_next(csr_ten_rst_next),
      .csr_ten_in_rst_next(csr_ten_in_rst_next),
      .out_zf(zctx_out[ZCTX_W-1]),
      .out_zf_gain(w_gain[w_rsel]),
      .out_zf_shift(w_gshift[w_rsel]),
      .out_zf_z(w_gz[w_rsel]),
      .out_zf_fshift(w_gfshift[w_rsel]),
      .out_free(out_free),
      .out_rd_en(out_rd_en),
      .out_rd_addr(out_rd_addr),
      .quant_mmse_z(quant_mmse_z),
      .quant_zf(quant_zf),
      .quant_zf_fshift(quant_zf_fshift),
      .quant_zf_gain(quant_zf_gain),
      .quant_zf_z(quant_zf_z),
      .quant_chunk(quant_chunk),
      .flt_cm_wr_valid(flt_cm_wr_valid),
      .ap_cm_rd_valid(ap_cm_rd_valid),
      .ap_cm_rd_addr(ap_cm_rd_addr),
      .flt_cm_wr_tenant(flt_cm_wr_tenant),
      .flt_cm_wr_addr(flt_cm_wr_addr),
      .flt_cm_wr_data(flt_cm_wr_data),
      .cm_flt_fault(cm_flt_fault),
      .cm_flt_fault_tenant(cm_flt_fault_tenant),
      .flt_sch_est_done(flt_sch_est_done),
      .flt_sch_est_tenant(flt_sch_est_tenant),
      .flt_sch_est_jid(flt_sch_est_jid),
      .flt_sch_est_nfloor(flt_sch_est_nfloor),
      .flt_sch_est_fault(flt_sch_est_fault),
      .flt_csr_auto_valid(flt_csr_auto_valid),
      .flt_csr_auto_tenant(flt_csr_auto_tenant),
      .flt_csr_auto_bank(flt_csr_auto_bank),
      .flt_csr_auto_admm(flt_csr_auto_admm)
  );

  // QUANTIZER
  mtr_filt_quant #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_quant (
      .clk(clk),
      .quant_in(out_rd_data),
      .quant_mmse_z(quant_mmse_z),
      .quant_zf(quant_zf),
      .quant_zf_fshift(quant_zf_fshift),
      .quant_zf_gain(quant_zf_gain),
      .quant_zf_z(quant_zf_z),
      .quant_chunk(quant_chunk)
  );

  // DROP FLAGS OF THE BUFFERS
  always @(posedge clk or negedge rst_n) begin : drop_flags
    integer h;
    if (!rst_n) begin
      u_drop <= 2'b00;
      w_drop <= 2'b00;
    end else begin
      for (h = 0; h < 2; h = h + 1) begin
        if (inv_done && (u_wsel == h[0])) begin
          u_drop[h] <= drop_in || rst_hit[tenant_in];
        end else if (rst_hit[u_ctx[h][CTX_W-1-:TEN_W]]) begin
          u_drop[h] <= 1'b1;
        end
        if (prod_start && (w_wsel == h[0])) begin
          w_drop[h] <= u_drop[u_rsel] || rst_hit[ctx_head[CTX_W-1-:TEN_W]];
        end else if (rst_hit[w_ctx[h][CTX_W-1-:TEN_W]]) begin
          w_drop[h] <= 1'b1;
        end
      end
    end
  end

  // BUFFER HAND-OFFS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_full <= 2'b00;
      u_wsel <= 1'b0;
      u_rsel <= 1'b0;
      w_full <= 2'b00;
      w_wsel <= 1'b0;
      w_rsel <= 1'b0;
      w_cur  <= 1'b0;
    end else begin
      if (inv_done) begin
        u_full[u_wsel] <= 1'b1;
        u_wsel <= !u_wsel;
      end
      if (prod_u_free) begin
        u_full[u_rsel] <= 1'b0;
        u_rsel <= !u_rsel;
      end
      if (prod_start) begin
        w_wsel <= !w_wsel;
        w_cur  <= w_wsel;
      end
      if (gain_done) begin
        w_full[gain_done_tag] <= 1'b1;
      end
      if (out_free) begin
        w_full[w_rsel] <= 1'b0;
        w_rsel <= !w_rsel;
      end
    end
  end

  always @(posedge clk) begin
    if (inv_done) begin
      u_ctx[u_wsel]  <= {tag_in, inv_coef_exp, scale_in, inv_mu, inv_intf_exp, inv_intf_sum};
      u_zctx[u_wsel] <= zctx_in;
      u_actx[u_wsel] <= actx_in;
      u_gain_t[u_wsel] <= inv_gain_t;
    end
    if (prod_start) begin
      w_ctx[w_wsel]  <= ctx_head;
      w_zctx[w_wsel] <= zctx_head;
      w_actx[w_wsel] <= actx_head;
      w_gain_t[w_wsel] <= u_gain_t[u_rsel];
      w_nsh[w_wsel]  <= head_nsh;
    end
    if (prod_done) begin
      w_flen[w_cur] <= prod_flen;
    end
    if (gain_done) begin
      w_gain[gain_done_tag] <= gain_mant;
      w_gshift[gain_done_tag] <= gain_shift;
      w_gz[gain_done_tag] <= gain_z;
      w_gfshift[gain_done_tag] <= gain_fshift;
    end
  end

endmodule
