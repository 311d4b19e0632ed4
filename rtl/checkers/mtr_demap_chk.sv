// Bound assertions for the demapper parameter swap, LLR packing and throughput.

module mtr_demap_chk #(
    parameter OPM_W = 16,
    parameter LLR_VEC_W = 768,
    parameter FIRST_BIT = 13,
    parameter MOD_LSB = 6,
    parameter LAY_LSB = 8,
    parameter PATH_LSB = 16,
    parameter TEN_LSB = 0,
    parameter TEN_W = 2,
    parameter ASLOT_BIT = 18,
    parameter NSLOT = 8,
    parameter SCALES_W = 64
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 ap_dm_hdr_valid,
    input wire                 any_hdr_valid,
    input wire                 any_hdr_ul,
    input wire [ SCALES_W-1:0] job_scale,
    input wire                 admm_pend_valid,
    input wire                 ap_dm_valid,
    input wire [    OPM_W-1:0] ap_dm_meta,
    input wire                 adm_dm_valid,
    input wire [    OPM_W-1:0] adm_dm_meta,
    input wire [    NSLOT-1:0] admm_set_ok,
    input wire                 dm_io_valid,
    input wire [    OPM_W-1:0] dm_io_meta,
    input wire [LLR_VEC_W-1:0] dm_io_llr,
    input wire                 shadow_full,
    input wire                 pend_valid,
    input wire                 issue_last,
    input wire                 busy
);

  localparam LATENCY = 9;

  // $past reaches back before reset in the first cycles, so those checks wait for a full history.
  int settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < LATENCY) begin
      settled <= settled + 1;
    end
  end

  wire [4:0] out_layers = dm_io_meta[LAY_LSB+:5];
  wire [1:0] out_mod = dm_io_meta[MOD_LSB+:2];
  int        llr_bits;

  assign llr_bits = 6 * int'(out_layers) * (2 * int'(out_mod) + 2);

  // HEADER HAND-OFF
  a_header_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_dm_hdr_valid |-> !pend_valid || issue_last);
  a_busy_needs_free_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !shadow_full);

  // DL HEADERS
  logic                dl_hdr_q;
  logic [SCALES_W-1:0] scale_q;
  logic [   NSLOT-1:0] set_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_hdr_q <= 1'b0;
    end else begin
      dl_hdr_q <= any_hdr_valid && !any_hdr_ul;
    end
  end

  always_ff @(posedge clk) begin
    scale_q  <= job_scale;
    set_ok_q <= admm_set_ok;
  end

  a_dl_header_keeps_scale :
  assert property (@(posedge clk) disable iff (!rst_n) dl_hdr_q |-> job_scale == scale_q);
  a_dl_header_keeps_admm_sets :
  assert property (@(posedge clk) disable iff (!rst_n) dl_hdr_q |-> (set_ok_q & ~admm_set_ok) == '0);
  a_dl_header_no_mmse_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_hdr_valid && !any_hdr_ul && !pend_valid |=> !pend_valid);
  a_dl_header_no_admm_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_hdr_valid && !any_hdr_ul && !admm_pend_valid |=> !admm_pend_valid);

  // SWAP ONLY AFTER A COMPLETE SET
  wire mmse_valid = ap_dm_valid && ap_dm_meta[PATH_LSB+:2] == 2'd0;

  a_swap_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_valid && ap_dm_meta[FIRST_BIT] |-> shadow_full);

  // ADMM OPS
  a_never_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(mmse_valid && adm_dm_valid));
  a_admm_set_ready :
  assert property (@(posedge clk) disable iff (!rst_n) adm_dm_valid |-> admm_set_ok[{
    adm_dm_meta[TEN_LSB+:TEN_W], adm_dm_meta[ASLOT_BIT]
  }]);

  // ONE VECTOR PER CYCLE
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled == LATENCY |-> dm_io_valid == $past(
      mmse_valid || adm_dm_valid, LATENCY
  ));

  // NO LLRS PAST THE LAYER COUNT
  a_llr_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_io_valid && llr_bits < LLR_VEC_W |-> (dm_io_llr >> llr_bits) == '0);

endmodule

bind mtr_demap mtr_demap_chk #(
    .OPM_W(OPM_W),
    .LLR_VEC_W(LLR_VEC_W),
    .FIRST_BIT(OPM_FIRST_BIT),
    .MOD_LSB(OPM_MOD_LSB),
    .LAY_LSB(OPM_LAY_LSB),
    .PATH_LSB(OPM_PATH_LSB),
    .TEN_LSB(OPM_TEN_LSB),
    .TEN_W(TEN_W),
    .ASLOT_BIT(OPM_ASLOT_BIT),
    .NSLOT(NSLOT),
    .SCALES_W(TEN * SCALE_W)
) u_mtr_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ap_dm_hdr_valid(hdr_mmse),
    .any_hdr_valid(ap_dm_hdr_valid),
    .any_hdr_ul(ap_dm_hdr_ul),
    .job_scale(job_scale),
    .admm_pend_valid(u_admm_param.pend_valid),
    .ap_dm_valid(ap_dm_valid),
    .ap_dm_meta(ap_dm_meta),
    .adm_dm_valid(adm_dm_valid),
    .adm_dm_meta(adm_dm_meta),
    .admm_set_ok(admm_set_ok),
    .dm_io_valid(dm_io_valid),
    .dm_io_meta(dm_io_meta),
    .dm_io_llr(dm_io_llr),
    .shadow_full(shadow_full),
    .pend_valid(u_param.pend_valid),
    .issue_last(u_param.issue_last),
    .busy(u_param.busy)
);
