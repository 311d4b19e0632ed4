// Per-antenna DL gain with rounding and saturation, clip counters and power reports.

module mtr_dlout #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    csr_ten_rst,
    csr_ten_in_rst,
    csr_cfg_dl_gain,
    csr_cfg_dl_gain_shadow,
    csr_cfg_dl_gain_pending,
    dlo_csr_gain_take,
    ap_dl_valid,
    ap_dl_meta,
    ap_dl_job_start,
    ap_dl_y,
    dlo_io_valid,
    dlo_io_meta,
    dlo_io_vec,
    csr_dlo_rd_valid,
    csr_dlo_rd_tenant,
    csr_dlo_rd_sel,
    csr_dlo_rd_ant,
    dlo_csr_rd_data,
    dlo_csr_report,
    dlo_csr_report_jid,
    dlo_csr_clip
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GAIN_W = 2 * SMP_W;
  localparam GAIN_FRAC = 14;
  localparam PROD_W = 2 * SMP_W;  // one real product
  localparam SUM_W = PROD_W + 2;  // two products and the rounding half
  localparam POW_W = 2 * SMP_W;  // zI^2 + zQ^2, at most 2^31
  localparam ACC_W = 44;  // 4,095 vectors of 2^31
  localparam REPORT_SHIFT = 12;
  localparam CLIP_W = 16;
  localparam JID_W = 4;

  input wire clk;
  input wire rst_n;

  // TENANT CONTROL AND GAINS
  input wire [TEN-1:0] csr_ten_rst;
  input wire [TEN-1:0] csr_ten_in_rst;
  input wire [TEN*ANT*GAIN_W-1:0] csr_cfg_dl_gain;
  input wire [TEN*ANT*GAIN_W-1:0] csr_cfg_dl_gain_shadow;
  input wire [TEN-1:0] csr_cfg_dl_gain_pending;
  output reg [TEN-1:0] dlo_csr_gain_take;  // copy the shadow gains into the committed ones

  // FROM THE ARRAY
  input wire ap_dl_valid;
  input wire [OPM_W-1:0] ap_dl_meta;
  input wire ap_dl_job_start;  // first vector of the first batch of a job
  input wire [AVEC_W-1:0] ap_dl_y;

  // TO THE DL FIFO
  output wire dlo_io_valid;
  output wire [OPM_W-1:0] dlo_io_meta;
  output wire [AVEC_W-1:0] dlo_io_vec;

  // REGISTER READ PORT AND EVENTS
  input wire csr_dlo_rd_valid;
  input wire [TEN_W-1:0] csr_dlo_rd_tenant;
  input wire csr_dlo_rd_sel;
  input wire [ANT_IDX_W-1:0] csr_dlo_rd_ant;
  output reg [31:0] dlo_csr_rd_data;
  output reg [TEN-1:0] dlo_csr_report;
  output reg [JID_W-1:0] dlo_csr_report_jid;
  output reg [TEN-1:0] dlo_csr_clip;

  integer t;
  integer a;
  genvar g;

  // STAGE 1, INPUT AND GAIN SELECT
  reg              valid_s1;
  reg  [OPM_W-1:0] meta_s1;

  wire [TEN_W-1:0] in_tenant = ap_dl_meta[OPM_TEN_LSB+:TEN_W];
  wire             in_first = ap_dl_meta[OPM_FIRST_BIT];
  wire             in_rst = csr_ten_rst[in_tenant] || csr_ten_in_rst[in_tenant];

  // The job start travels beside the vector to the power sums of stage 5.
  reg              start_s1;
  reg              start_s2;
  reg              start_s3;
  reg              start_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      meta_s1  <= {OPM_W{1'b0}};
      start_s1 <= 1'b0;
      start_s2 <= 1'b0;
      start_s3 <= 1'b0;
      start_s4 <= 1'b0;
    end else begin
      valid_s1 <= ap_dl_valid;
      meta_s1  <= ap_dl_meta;
      start_s1 <= ap_dl_valid && ap_dl_job_start;
      start_s2 <= start_s1;
      start_s3 <= start_s2;
      start_s4 <= start_s3;
    end
  end

  // GAIN COPY AT THE JOB START
  wire take = ap_dl_valid && ap_dl_job_start && csr_cfg_dl_gain_pending[in_tenant] && !in_rst &&
      !dlo_csr_gain_take[in_tenant];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlo_csr_gain_take <= {TEN{1'b0}};
    end else begin
      dlo_csr_gain_take <= {TEN{1'b0}};
      if (take) begin
        dlo_csr_gain_take[in_tenant] <= 1'b1;
      end
    end
  end

  // The gains are taken at the first vector of a batch and held for the rest of it. DL batches
  // never interleave on this port. The committed gains trail a take by one cycle, so a batch of
  // the same tenant starting in that cycle keeps the gains just taken.
  wire gain_load = ap_dl_valid && in_first && !dlo_csr_gain_take[in_tenant];
  wire [ANT*GAIN_W-1:0] gain_select = take ?
      csr_cfg_dl_gain_shadow[in_tenant*ANT*GAIN_W+:ANT*GAIN_W] :
      csr_cfg_dl_gain[in_tenant*ANT*GAIN_W+:ANT*GAIN_W];

  // STAGE 2, COMPLEX PRODUCT
  // The rounding half is added with the products, so the next stage only shifts and saturates.
  reg valid_s2;
  reg [OPM_W-1:0] meta_s2;

  wire [ANT*SUM_W-1:0] biased_i_s2;  // yI gI - yQ gQ + 2^13
  wire [ANT*SUM_W-1:0] biased_q_s2;  // yI gQ + yQ gI + 2^13

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      meta_s2  <= {OPM_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      meta_s2  <= meta_s1;
    end
  end

  // Each antenna keeps its sample, gain and product registers in one lane.
  generate
    for (g = 0; g < ANT; g = g + 1) begin : g_prod
      mtr_dlout_lane #(
          .ANT      (ANT),
          .LAY      (LAY),
          .TEN      (TEN),
          .GAIN_FRAC(GAIN_FRAC)
      ) u_lane (
          .clk        (clk),
          .y_load     (ap_dl_valid),
          .y_in       (ap_dl_y[CPX_W*g+:CPX_W]),
          .gain_load  (gain_load),
          .gain_in    (gain_select[GAIN_W*g+:GAIN_W]),
          .valid_s1   (valid_s1),
          .biased_i_s2(biased_i_s2[SUM_W*g+:SUM_W]),
          .biased_q_s2(biased_q_s2[SUM_W*g+:SUM_W])
      );
    end
  endgenerate

  // STAGES 3 AND 4, OUTPUT REGISTER AND POWER
  wire                 valid_s4;
  wire [    OPM_W-1:0] meta_s4;
  wire [ANT*POW_W-1:0] power_s4;
  wire [      ANT-1:0] clip_s4;

  mtr_dlout_out #(
      .ANT      (ANT),
      .LAY      (LAY),
      .TEN      (TEN),
      .GAIN_FRAC(GAIN_FRAC)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_s2    (valid_s2),
      .meta_s2     (meta_s2),
      .biased_i_s2 (biased_i_s2),
      .biased_q_s2 (biased_q_s2),
      .dlo_io_valid(dlo_io_valid),
      .dlo_io_meta (dlo_io_meta),
      .dlo_io_vec  (dlo_io_vec),
      .valid_s4    (valid_s4),
      .meta_s4     (meta_s4),
      .power_s4    (power_s4),
      .clip_s4     (clip_s4)
  );

  // STAGE 5, COUNTERS, SUMS AND REPORTS
  reg [ANT*ACC_W-1:0] power_sum[0:TEN-1];
  reg [ANT*POW_W-1:0] power_report[0:TEN-1];
  reg [ANT*CLIP_W-1:0] clip_count[0:TEN-1];
  reg [TEN-1:0] sum_fresh;  // no vector counted since rst_n, a latch or a soft reset

  wire [TEN-1:0] ten_rst = csr_ten_rst | csr_ten_in_rst;
  wire [TEN_W-1:0] vec_tenant = meta_s4[OPM_TEN_LSB+:TEN_W];
  wire [JID_W-1:0] vec_jid = meta_s4[OPM_JID_LSB+:JID_W];
  wire vec_last = meta_s4[OPM_LASTJ_BIT];
  wire counted = valid_s4 && !ten_rst[vec_tenant];
  wire restart = start_s4 || sum_fresh[vec_tenant];
  wire [ANT*ACC_W-1:0] sum_prev = power_sum[vec_tenant];
  reg [ANT*ACC_W-1:0] sum_next;

  always @(*) begin
    for (a = 0; a < ANT; a = a + 1) begin
      sum_next[ACC_W*a+:ACC_W] = (restart ? {ACC_W{1'b0}} : sum_prev[ACC_W*a+:ACC_W]) +
          {{(ACC_W - POW_W) {1'b0}}, power_s4[POW_W*a+:POW_W]};
    end
  end

  // reports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_fresh          <= {TEN{1'b1}};
      dlo_csr_report     <= {TEN{1'b0}};
      dlo_csr_report_jid <= {JID_W{1'b0}};
      dlo_csr_clip       <= {TEN{1'b0}};
      for (t = 0; t < TEN; t = t + 1) begin
        power_report[t] <= {ANT * POW_W{1'b0}};
      end
    end else begin
      dlo_csr_report <= {TEN{1'b0}};
      dlo_csr_clip   <= {TEN{1'b0}};
      for (t = 0; t < TEN; t = t + 1) begin
        if (counted && (vec_tenant == t[TEN_W-1:0])) begin
          sum_fresh[t]    <= vec_last;
          dlo_csr_clip[t] <= |clip_s4;
          if (vec_last) begin
            for (a = 0; a < ANT; a = a + 1) begin
              power_report[t][POW_W*a+:POW_W] <= sum_next[ACC_W*a+REPORT_SHIFT+:POW_W];
            end
            dlo_csr_report[t]  <= 1'b1;
            dlo_csr_report_jid <= vec_jid;
          end
        end
        if (ten_rst[t]) begin
          sum_fresh[t] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < TEN; t = t + 1) begin
      if (counted && (vec_tenant == t[TEN_W-1:0]) && !vec_last) begin
        power_sum[t] <= sum_next;
      end
    end
  end

  // clip counters, a read clears the word it returns
  wire read_clip = csr_dlo_rd_valid && !csr_dlo_rd_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < TEN; t = t + 1) begin
        clip_count[t] <= {ANT * CLIP_W{1'b0}};
      end
    end else begin
      for (t = 0; t < TEN; t = t + 1) begin
        for (a = 0; a < ANT; a = a + 1) begin
          if (read_clip && (csr_dlo_rd_tenant == t[TEN_W-1:0]) &&
              (csr_dlo_rd_ant == a[ANT_IDX_W-1:0])) begin
            clip_count[t][CLIP_W*a+:CLIP_W] <= {
              {(CLIP_W - 1) {1'b0}}, counted && (vec_tenant == t[TEN_W-1:0]) && clip_s4[a]
            };
          end else if (counted && (vec_tenant == t[TEN_W-1:0]) && clip_s4[a] &&
                       (clip_count[t][CLIP_W*a+:CLIP_W] != {CLIP_W{1'b1}})) begin
            clip_count[t][CLIP_W*a+:CLIP_W] <= clip_count[t][CLIP_W*a+:CLIP_W] + 1'b1;
          end
        end
      end
    end
  end

  // READ PORT
  wire [ ANT*POW_W-1:0] read_report = power_report[csr_dlo_rd_tenant];
  wire [ANT*CLIP_W-1:0] read_clips = clip_count[csr_dlo_rd_tenant];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlo_csr_rd_data <= 32'd0;
    end else if (csr_dlo_rd_valid) begin
      if (csr_dlo_rd_sel) begin
        dlo_csr_rd_data <= read_report[POW_W*csr_dlo_rd_ant+:POW_W];
      end else begin
        dlo_csr_rd_data <= {{(32 - CLIP_W) {1'b0}}, read_clips[CLIP_W*csr_dlo_rd_ant+:CLIP_W]};
      end
    end
  end

endmodule
