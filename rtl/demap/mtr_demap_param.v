// Per-layer demapper gains from a record header, computed into the shadow set.

module mtr_demap_param #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    hdr_valid,
    hdr,
    hdr_scale,
    swap,
    drop,
    shadow_full,
    shadow_gain_mant,
    shadow_gain_exp,
    shadow_mu
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES_R = 2;  // reciprocal units
  localparam ISSUE = LAY / LANES_R;  // issue cycles per header
  localparam IDX_W = (ISSUE > 1) ? $clog2(ISSUE) : 1;
  localparam FIELD_W = 16;
  localparam VEXP_W = 8;
  localparam SCALE_W = 16;
  localparam LEAD_W = 4;
  localparam REXP_W = 4;  // mtr_recip exponent at a 16-bit input
  localparam RMANT_W = 24;
  localparam PROD_W = 32;  // mu times scale
  localparam HALF_W = 16;
  localparam PART_W = HALF_W + RMANT_W;  // 40
  localparam Q_W = PROD_W + RMANT_W;  // 56
  localparam BITS_W = 6;  // bit length of Q
  localparam MANT_W = 16;
  localparam GEXP_W = 10;
  localparam RECIP_DELAY = 6;  // mtr_recip latency

  // Variance floor at 2^-20 in the scale of x: v = V 2^(E - 16) is floored when p + E < -4.
  localparam signed [VEXP_W+1:0] FLOOR_EXP = -4;
  localparam signed [VEXP_W-1:0] FLOOR_VEXP = -4;
  localparam [FIELD_W-1:0] FLOOR_V = 1;
  localparam signed [GEXP_W-1:0] ZERO_GEXP = -512;
  localparam signed [GEXP_W-1:0] GEXP_BIAS = 45;

  input wire clk;
  input wire rst_n;
  input wire hdr_valid;
  // Only the layer fields and vexp are read, the rest of the word belongs to the array.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CMEM_W-1:0] hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SCALE_W-1:0] hdr_scale;  // LLR scale of the header's job
  input wire swap;
  input wire drop;
  output reg shadow_full;
  output reg [LAY*MANT_W-1:0] shadow_gain_mant;
  output reg [LAY*GEXP_W-1:0] shadow_gain_exp;
  output reg [LAY*FIELD_W-1:0] shadow_mu;

  // PENDING HEADER
  reg                       pend_valid;
  reg  [LAY*HD_LAYER_W-1:0] pend_layers;
  reg  [        VEXP_W-1:0] pend_vexp;
  reg  [       SCALE_W-1:0] pend_scale;
  reg                       issuing;
  reg                       busy;
  reg                       stale;
  reg  [         IDX_W-1:0] issue_idx;

  wire                      start = pend_valid && !busy && !shadow_full;
  wire                      issue_last = issuing && (issue_idx == ISSUE[IDX_W-1:0] - 1'b1);
  wire                      done_h10;

  // The scheduler never prefetches twice before a swap or a drop, so a pending header is never
  // replaced.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid  <= 1'b0;
      issuing     <= 1'b0;
      busy        <= 1'b0;
      stale       <= 1'b0;
      issue_idx   <= {IDX_W{1'b0}};
      shadow_full <= 1'b0;
    end else begin
      if (hdr_valid) begin
        pend_valid <= 1'b1;
      end else if (issue_last) begin
        pend_valid <= 1'b0;
      end

      if (start) begin
        issuing   <= 1'b1;
        busy      <= 1'b1;
        issue_idx <= {IDX_W{1'b0}};
      end else if (issuing) begin
        issue_idx <= issue_idx + 1'b1;
        if (issue_last) begin
          issuing <= 1'b0;
        end
      end

      if (done_h10) begin
        busy        <= 1'b0;
        shadow_full <= 1'b1;
      end else if (swap) begin
        shadow_full <= 1'b0;
      end

      // a dropped record's parameters never become active, even when still in flight
      if (drop) begin
        shadow_full <= 1'b0;
        stale       <= busy && !done_h10;
      end else if (done_h10) begin
        stale <= 1'b0;
      end
      if (done_h10 && (stale || drop)) begin
        shadow_full <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (hdr_valid) begin
      pend_layers <= hdr[HD_LAYER_LSB+:LAY*HD_LAYER_W];
      pend_vexp   <= hdr[HD_VEXP_LSB+:VEXP_W];
      pend_scale  <= hdr_scale;
    end
  end

  // RECIPROCAL LANES
  // Lane j takes layer 2 i + j in issue cycle i.
  wire [LANES_R-1:0] wr_valid_h10;
  wire [LANES_R-1:0] wr_last_h10;
  wire [LANES_R*IDX_W-1:0] wr_idx_h10;
  wire [LANES_R*MANT_W-1:0] wr_mant_h10;
  wire [LANES_R*GEXP_W-1:0] wr_exp_h10;
  wire [LANES_R*FIELD_W-1:0] wr_mu_h10;

  assign done_h10 = wr_valid_h10[0] && (&wr_last_h10);

  genvar lane;
  generate
    for (lane = 0; lane < LANES_R; lane = lane + 1) begin : g_lane

      // STAGE 0 FIELDS AND FLOOR
      wire [HD_LAYER_W-1:0] fields_h0 = pend_layers[(LANES_R*issue_idx+lane)*HD_LAYER_W+:HD_LAYER_W];
      wire [FIELD_W-1:0] mu_h0 = fields_h0[FIELD_W-1:0];
      wire [FIELD_W-1:0] v_h0 = fields_h0[HD_LAYER_W-1:FIELD_W];
      reg [LEAD_W-1:0] lead_h0;
      integer bit_index;

      always @(*) begin
        lead_h0 = {LEAD_W{1'b0}};
        for (bit_index = 0; bit_index < FIELD_W; bit_index = bit_index + 1) begin
          if (v_h0[bit_index]) begin
            lead_h0 = bit_index[LEAD_W-1:0];
          end
        end
      end

      wire signed [VEXP_W+1:0] scale_exp_h0 = $signed(
          {{(VEXP_W - LEAD_W + 2) {1'b0}}, lead_h0}
      ) + $signed(
          {{2{pend_vexp[VEXP_W-1]}}, pend_vexp}
      );
      wire floored_h0 = (v_h0 == {FIELD_W{1'b0}}) || (scale_exp_h0 < FLOOR_EXP);

      reg valid_h1;
      reg last_h1;
      reg [IDX_W-1:0] idx_h1;
      reg [FIELD_W-1:0] v_h1;
      reg [VEXP_W-1:0] vexp_h1;
      reg [FIELD_W-1:0] mu_h1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_h1 <= 1'b0;
        end else begin
          valid_h1 <= issuing;
        end
      end

      always @(posedge clk) begin
        last_h1 <= issue_last;
        idx_h1  <= issue_idx;
        v_h1    <= floored_h0 ? FLOOR_V : v_h0;
        vexp_h1 <= floored_h0 ? FLOOR_VEXP : pend_vexp;
        mu_h1   <= mu_h0;
      end

      // STAGES 1 TO 7 RECIPROCAL, MU TIMES SCALE ALONGSIDE
      wire               recip_valid_h7;
      wire [RMANT_W-1:0] recip_mant_h7;
      wire [ REXP_W-1:0] recip_exp_h7;

      mtr_recip #(
          .IN_W(FIELD_W)
      ) u_recip (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(valid_h1),
          .in_x(v_h1),
          .out_valid(recip_valid_h7),
          .out_mant(recip_mant_h7),
          .out_exp(recip_exp_h7)
      );

      reg [PROD_W-1:0] prod_dly[2:RECIP_DELAY+1];
      reg [VEXP_W-1:0] vexp_dly[2:RECIP_DELAY+1];
      reg [FIELD_W-1:0] mu_dly[2:RECIP_DELAY+1];
      reg [IDX_W-1:0] idx_dly[2:RECIP_DELAY+1];
      reg [RECIP_DELAY+1:2] last_dly;
      integer stage;

      always @(posedge clk) begin
        prod_dly[2] <= mu_h1 * pend_scale;
        vexp_dly[2] <= vexp_h1;
        mu_dly[2]   <= mu_h1;
        idx_dly[2]  <= idx_h1;
        last_dly[2] <= last_h1;
        for (stage = 3; stage <= RECIP_DELAY + 1; stage = stage + 1) begin
          prod_dly[stage] <= prod_dly[stage-1];
          vexp_dly[stage] <= vexp_dly[stage-1];
          mu_dly[stage]   <= mu_dly[stage-1];
          idx_dly[stage]  <= idx_dly[stage-1];
          last_dly[stage] <= last_dly[stage-1];
        end
      end

      // STAGE 8 PARTIAL PRODUCTS
      reg valid_h8;
      reg valid_h9;
      reg valid_h10;
      reg last_h8;
      reg last_h9;
      reg last_h10;
      reg [PART_W-1:0] part_hi_h8;
      reg [PART_W-1:0] part_lo_h8;
      reg [REXP_W-1:0] rexp_h8;
      reg [VEXP_W-1:0] vexp_h8;
      reg [FIELD_W-1:0] mu_h8;
      reg [IDX_W-1:0] idx_h8;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_h8  <= 1'b0;
          valid_h9  <= 1'b0;
          valid_h10 <= 1'b0;
        end else begin
          valid_h8  <= recip_valid_h7;
          valid_h9  <= valid_h8;
          valid_h10 <= valid_h9;
        end
      end

      always @(posedge clk) begin
        part_hi_h8 <= prod_dly[RECIP_DELAY+1][PROD_W-1:HALF_W] * recip_mant_h7;
        part_lo_h8 <= prod_dly[RECIP_DELAY+1][HALF_W-1:0] * recip_mant_h7;
        rexp_h8    <= recip_exp_h7;
        vexp_h8    <= vexp_dly[RECIP_DELAY+1];
        mu_h8      <= mu_dly[RECIP_DELAY+1];
        idx_h8     <= idx_dly[RECIP_DELAY+1];
        last_h8    <= last_dly[RECIP_DELAY+1];
      end

      // STAGE 9 GAIN PRODUCT
      reg [Q_W-1:0] q_h9;
      reg [REXP_W-1:0] rexp_h9;
      reg [VEXP_W-1:0] vexp_h9;
      reg [FIELD_W-1:0] mu_h9;
      reg [IDX_W-1:0] idx_h9;

      always @(posedge clk) begin
        q_h9    <= {part_hi_h8, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, part_lo_h8};
        rexp_h9 <= rexp_h8;
        vexp_h9 <= vexp_h8;
        mu_h9   <= mu_h8;
        idx_h9  <= idx_h8;
        last_h9 <= last_h8;
      end

      // STAGE 10 BIT LENGTH AND EXPONENT
      reg     [BITS_W-1:0] bits_h9;
      integer              q_index;

      always @(*) begin
        bits_h9 = {BITS_W{1'b0}};
        for (q_index = 0; q_index < Q_W; q_index = q_index + 1) begin
          if (q_h9[q_index]) begin
            bits_h9 = q_index[BITS_W-1:0] + 1'b1;
          end
        end
      end

      wire signed [GEXP_W-1:0] gexp_h9 = $signed(
          {{(GEXP_W - BITS_W) {1'b0}}, bits_h9}
      ) - GEXP_BIAS - $signed(
          {{(GEXP_W - REXP_W) {1'b0}}, rexp_h9}
      ) - $signed(
          {{(GEXP_W - VEXP_W) {vexp_h9[VEXP_W-1]}}, vexp_h9}
      );

      reg [Q_W-1:0] q_h10;
      reg [BITS_W-1:0] bits_h10;
      reg [GEXP_W-1:0] gexp_h10;
      reg [FIELD_W-1:0] mu_h10;
      reg [IDX_W-1:0] idx_h10;

      always @(posedge clk) begin
        q_h10    <= q_h9;
        bits_h10 <= bits_h9;
        gexp_h10 <= (bits_h9 == {BITS_W{1'b0}}) ? ZERO_GEXP : gexp_h9;
        mu_h10   <= mu_h9;
        idx_h10  <= idx_h9;
        last_h10 <= last_h9;
      end

      // A non-zero Q has at least 23 bits, so the mantissa is always a right shift.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [Q_W-1:0] mant_full_h10 = q_h10 >> (bits_h10 - MANT_W);
      /* verilator lint_on UNUSEDSIGNAL */

      assign wr_valid_h10[lane] = valid_h10;
      assign wr_last_h10[lane] = last_h10;
      assign wr_idx_h10[lane*IDX_W+:IDX_W] = idx_h10;
      assign wr_mant_h10[lane*MANT_W+:MANT_W] = (bits_h10 == {BITS_W{1'b0}}) ? {MANT_W{1'b0}} :
          mant_full_h10[MANT_W-1:0];
      assign wr_exp_h10[lane*GEXP_W+:GEXP_W] = gexp_h10;
      assign wr_mu_h10[lane*FIELD_W+:FIELD_W] = mu_h10;
    end
  endgenerate

  // SHADOW SET
  genvar layer;
  generate
    for (layer = 0; layer < LAY; layer = layer + 1) begin : g_layer
      localparam LANE = layer % LANES_R;
      localparam SLOT_INT = layer / LANES_R;
      localparam [IDX_W-1:0] SLOT = SLOT_INT[IDX_W-1:0];

      always @(posedge clk) begin
        if (wr_valid_h10[LANE] && (wr_idx_h10[LANE*IDX_W+:IDX_W] == SLOT)) begin
          shadow_gain_mant[layer*MANT_W+:MANT_W] <= wr_mant_h10[LANE*MANT_W+:MANT_W];
          shadow_gain_exp[layer*GEXP_W+:GEXP_W]  <= wr_exp_h10[LANE*GEXP_W+:GEXP_W];
          shadow_mu[layer*FIELD_W+:FIELD_W]      <= wr_mu_h10[LANE*FIELD_W+:FIELD_W];
        end
      end
    end
  endgenerate

endmodule
