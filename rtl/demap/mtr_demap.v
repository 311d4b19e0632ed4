// Max-log demapper for one layer vector per cycle with a per-job LLR scale.

module mtr_demap #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    ap_dm_hdr_valid,
    ap_dm_hdr,
    ap_dm_hdr_tenant,
    ap_dm_hdr_aslot,
    ap_dm_hdr_job_start,
    ap_dm_hdr_ul,
    ap_dm_valid,
    ap_dm_meta,
    ap_dm_x,
    sch_ap_pf_drop,
    adm_dm_valid,
    adm_dm_meta,
    adm_dm_x,
    csr_cfg_llr_scale,
    dm_io_valid,
    dm_io_meta,
    dm_io_llr
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MANT_W = 16;
  localparam GEXP_W = 10;
  localparam FIELD_W = 16;
  localparam SCALE_W = 16;
  localparam BITS_MAX = 8;  // LLRs per layer at 256-QAM
  localparam LAYER_LLR_W = BITS_MAX * LLR_W;
  localparam LAYER_FIELD_W = 5;
  localparam STAGES = 8;  // ap_dm_valid to dm_io_valid is one more
  localparam NSLOT = TEN * ASLOTS;
  localparam BSLOT_W = $clog2(NSLOT);
  localparam PARAM_W = MANT_W + GEXP_W + FIELD_W;
  localparam SET_W = LAY * PARAM_W;

  input wire clk;
  input wire rst_n;

  // FROM APPLY
  input wire ap_dm_hdr_valid;
  input wire [CMEM_W-1:0] ap_dm_hdr;
  input wire [TEN_W-1:0] ap_dm_hdr_tenant;
  input wire ap_dm_hdr_aslot;
  input wire ap_dm_hdr_job_start;  // the header opens the first batch of a job
  input wire ap_dm_hdr_ul;  // the header belongs to a batch of an UL job
  input wire ap_dm_valid;
  input wire [OPM_W-1:0] ap_dm_meta;
  input wire [LVEC_W-1:0] ap_dm_x;
  input wire sch_ap_pf_drop;  // the prefetched record is abandoned

  // FROM ADMM
  input wire adm_dm_valid;
  input wire [OPM_W-1:0] adm_dm_meta;
  input wire [LVEC_W-1:0] adm_dm_x;

  // CONFIGURATION
  input wire [TEN*SCALE_W-1:0] csr_cfg_llr_scale;

  // TO IO
  output reg dm_io_valid;
  output reg [OPM_W-1:0] dm_io_meta;
  output reg [LLR_VEC_W-1:0] dm_io_llr;

  // OP SOURCE
  // Only MMSE results are demapped from the array. ADMM final vectors use the cycles the array
  // leaves free, so the two never meet.
  wire              mmse_valid = ap_dm_valid && (ap_dm_meta[OPM_PATH_LSB+:2] == PATH_MMSE);
  wire              in_valid = mmse_valid || adm_dm_valid;
  wire [ OPM_W-1:0] in_meta = adm_dm_valid ? adm_dm_meta : ap_dm_meta;
  wire [LVEC_W-1:0] in_x = adm_dm_valid ? adm_dm_x : ap_dm_x;

  // HEADER ROUTING
  // The direction comes from the scheduler, never from the kind, because a faulted DL header
  // reads as kind MMSE.
  wire              hdr_ul = ap_dm_hdr_valid && ap_dm_hdr_ul;
  wire              hdr_admm = hdr_ul && (ap_dm_hdr[HD_KIND_LSB+:2] == KIND_ADMM);
  wire              hdr_mmse = hdr_ul && (ap_dm_hdr[HD_KIND_LSB+:2] == KIND_MMSE);

  // A drop abandons the record of the last header, UL or DL, so a DL header clears the flag.
  reg               last_hdr_mmse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_hdr_mmse <= 1'b0;
    end else if (ap_dm_hdr_valid) begin
      last_hdr_mmse <= hdr_mmse;
    end
  end

  // LLR SCALE PER JOB
  // The header of a job's first batch samples the committed scale, and the later headers of the
  // job reuse it. A tenant's UL headers arrive in job order, so one held scale per tenant serves.
  reg [TEN*SCALE_W-1:0] job_scale;

  wire [SCALE_W-1:0] hdr_scale = ap_dm_hdr_job_start ?
      csr_cfg_llr_scale[ap_dm_hdr_tenant*SCALE_W+:SCALE_W] :
      job_scale[ap_dm_hdr_tenant*SCALE_W+:SCALE_W];
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_scale <= {TEN * SCALE_W{1'b0}};
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        if (hdr_ul && (ap_dm_hdr_tenant == t[TEN_W-1:0])) begin
          job_scale[t*SCALE_W+:SCALE_W] <= hdr_scale;
        end
      end
    end
  end

  // MMSE PARAMETER SETS
  wire                   shadow_full;
  wire                   swap = mmse_valid && ap_dm_meta[OPM_FIRST_BIT] && shadow_full;
  wire [ LAY*MANT_W-1:0] shadow_gain_mant;
  wire [ LAY*GEXP_W-1:0] shadow_gain_exp;
  wire [LAY*FIELD_W-1:0] shadow_mu;
  reg  [ LAY*MANT_W-1:0] active_gain_mant;
  reg  [ LAY*GEXP_W-1:0] active_gain_exp;
  reg  [LAY*FIELD_W-1:0] active_mu;

  mtr_demap_param #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_param (
      .clk(clk),
      .rst_n(rst_n),
      .hdr_valid(hdr_mmse),
      .hdr(ap_dm_hdr),
      .hdr_scale(hdr_scale),
      .swap(swap),
      .drop(sch_ap_pf_drop && last_hdr_mmse),
      .shadow_full(shadow_full),
      .shadow_gain_mant(shadow_gain_mant),
      .shadow_gain_exp(shadow_gain_exp),
      .shadow_mu(shadow_mu)
  );

  always @(posedge clk) begin
    if (swap) begin
      active_gain_mant <= shadow_gain_mant;
      active_gain_exp  <= shadow_gain_exp;
      active_mu        <= shadow_mu;
    end
  end

  // ADMM PARAMETER SETS
  // A second pipeline computes ADMM headers, and its shadow set is copied into the set of the
  // header's tenant and slot in the cycle after it is complete.
  wire                   admm_full;
  wire [ LAY*MANT_W-1:0] admm_gain_mant;
  wire [ LAY*GEXP_W-1:0] admm_gain_exp;
  wire [LAY*FIELD_W-1:0] admm_mu;
  reg  [    BSLOT_W-1:0] admm_hdr_slot;
  reg  [NSLOT*SET_W-1:0] admm_sets;  // set s in bits [s SET_W +: SET_W]
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      NSLOT-1:0] admm_set_ok;  // for the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  mtr_demap_param #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_admm_param (
      .clk(clk),
      .rst_n(rst_n),
      .hdr_valid(hdr_admm),
      .hdr(ap_dm_hdr),
      .hdr_scale(hdr_scale),
      .swap(admm_full),
      .drop(1'b0),
      .shadow_full(admm_full),
      .shadow_gain_mant(admm_gain_mant),
      .shadow_gain_exp(admm_gain_exp),
      .shadow_mu(admm_mu)
  );

  always @(posedge clk) begin
    if (hdr_admm) begin
      admm_hdr_slot <= {ap_dm_hdr_tenant, ap_dm_hdr_aslot};
    end
  end

  // The sets are plain flip-flops, written whole from the second pipeline's shadow set.
  wire [SET_W-1:0] admm_set_next;

  genvar layer;
  generate
    for (layer = 0; layer < LAY; layer = layer + 1) begin : g_set_field
      assign admm_set_next[layer*PARAM_W+:PARAM_W] = {
        admm_mu[layer*FIELD_W+:FIELD_W],
        admm_gain_exp[layer*GEXP_W+:GEXP_W],
        admm_gain_mant[layer*MANT_W+:MANT_W]
      };
    end
  endgenerate

  genvar set;
  generate
    for (set = 0; set < NSLOT; set = set + 1) begin : g_set
      localparam [BSLOT_W-1:0] SET_ID = set;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          admm_set_ok[set] <= 1'b0;
        end else if (hdr_admm && ({ap_dm_hdr_tenant, ap_dm_hdr_aslot} == SET_ID)) begin
          admm_set_ok[set] <= 1'b0;
        end else if (admm_full && (admm_hdr_slot == SET_ID)) begin
          admm_set_ok[set] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (admm_full && (admm_hdr_slot == SET_ID)) begin
          admm_sets[set*SET_W+:SET_W] <= admm_set_next;
        end
      end
    end
  endgenerate

  // Parameters of an ADMM op are picked one stage early, the MMSE active set is already a register.
  wire [BSLOT_W-1:0] adm_slot = {adm_dm_meta[OPM_TEN_LSB+:TEN_W], adm_dm_meta[OPM_ASLOT_BIT]};
  reg  [  SET_W-1:0] adm_param_s1;
  reg                use_admm_s1;

  always @(posedge clk) begin
    adm_param_s1 <= admm_sets[adm_slot*SET_W+:SET_W];
    use_admm_s1  <= adm_dm_valid;
  end

  // OP PIPELINE
  reg     [  STAGES:1] op_valid;
  reg     [ OPM_W-1:0] op_meta  [1:STAGES];
  reg     [LVEC_W-1:0] x_s1;
  integer              stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= {STAGES{1'b0}};
    end else begin
      op_valid <= {op_valid[STAGES-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    op_meta[1] <= in_meta;
    x_s1       <= in_x;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      op_meta[stage] <= op_meta[stage-1];
    end
  end

  // LAYERS
  wire [LAY*LAYER_LLR_W-1:0] layer_llr_s8;

  generate
    for (layer = 0; layer < LAY; layer = layer + 1) begin : g_layer
      wire [PARAM_W-1:0] admm_s1 = adm_param_s1[layer*PARAM_W+:PARAM_W];

      mtr_demap_layer u_layer (
          .clk(clk),
          .mod_s1(op_meta[1][OPM_MOD_LSB+:2]),
          .x_s1(x_s1[layer*CPX_W+:CPX_W]),
          .gain_mant_s1(use_admm_s1 ? admm_s1[MANT_W-1:0] : active_gain_mant[layer*MANT_W+:MANT_W]),
          .gain_exp_s1(use_admm_s1 ? admm_s1[MANT_W+:GEXP_W] :
                       active_gain_exp[layer*GEXP_W+:GEXP_W]),
          .mu_s1(use_admm_s1 ? admm_s1[MANT_W+GEXP_W+:FIELD_W] : active_mu[layer*FIELD_W+:FIELD_W]),
          .llr_s8(layer_llr_s8[layer*LAYER_LLR_W+:LAYER_LLR_W])
      );
    end
  endgenerate

  // PACKING
  // LLR j is bit j mod q of layer j / q, q = 2, 4, 6 or 8 by modulation.
  wire [              1:0] mod_s8 = op_meta[STAGES][OPM_MOD_LSB+:2];
  wire [LAYER_FIELD_W-1:0] layers_s8 = op_meta[STAGES][OPM_LAY_LSB+:LAYER_FIELD_W];

  genvar llr;
  genvar mod;
  generate
    for (llr = 0; llr < LAY * BITS_MAX; llr = llr + 1) begin : g_llr
      wire [4*LLR_W-1:0] choice;

      for (mod = 0; mod < 4; mod = mod + 1) begin : g_mod
        localparam BITS = 2 * mod + 2;
        localparam LAYER = llr / BITS;
        localparam BIT = llr % BITS;

        if (LAYER < LAY) begin : g_some
          localparam [LAYER_FIELD_W-1:0] LAYER_ID = LAYER[LAYER_FIELD_W-1:0];

          assign choice[mod*LLR_W+:LLR_W] = (LAYER_ID < layers_s8) ?
              layer_llr_s8[LAYER*LAYER_LLR_W+BIT*LLR_W+:LLR_W] : {LLR_W{1'b0}};
        end else begin : g_none
          assign choice[mod*LLR_W+:LLR_W] = {LLR_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        dm_io_llr[llr*LLR_W+:LLR_W] <= choice[mod_s8*LLR_W+:LLR_W];
      end
    end
  endgenerate

  // OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_io_valid <= 1'b0;
    end else begin
      dm_io_valid <= op_valid[STAGES];
    end
  end

  always @(posedge clk) begin
    dm_io_meta <= op_meta[STAGES];
  end

endmodule
