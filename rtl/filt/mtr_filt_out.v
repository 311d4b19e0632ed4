// Record output of the filter: coefficient quantization, error variance, packing and cmem writes.

module mtr_filt_out #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    out_start,
    out_busy,
    out_half,
    out_flen,
    out_tenant,
    out_jid,
    out_group,
    out_lastg,
    out_layers,
    out_base,
    out_floor,
    out_coef_exp,
    out_group_exp,
    out_rho,
    out_mu,
    out_intf_exp,
    out_intf_sum,
    out_drop,
    out_admm,
    out_auto,
    out_bank,
    out_gain_t,
    out_side_addr,
    out_side_word,
    out_side_data,
    out_side_tshift,
    csr_ten_rst_next,
    csr_ten_in_rst_next,
    out_zf,
    out_zf_gain,
    out_zf_shift,
    out_zf_z,
    out_zf_fshift,
    out_free,
    out_rd_en,
    out_rd_addr,
    quant_mmse_z,
    quant_zf,
    quant_zf_fshift,
    quant_zf_gain,
    quant_zf_z,
    quant_chunk,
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
    flt_sch_est_fault,
    flt_csr_auto_valid,
    flt_csr_auto_tenant,
    flt_csr_auto_bank,
    flt_csr_auto_admm
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;
  localparam QUADS = ANT / 4;
  localparam FBUF_DEPTH = 2 * LAY * QUADS;
  localparam FBUF_AW = $clog2(FBUF_DEPTH);
  localparam HALF_AW = FBUF_AW - 1;
  localparam READS = LAY * QUADS;
  localparam FLEN_W = 6;
  localparam GM_W = 25;
  localparam T_W = 33;
  localparam SIDE_IDX_W = (TREC_WORDS > 1) ? $clog2(TREC_WORDS) : 1;
  localparam integer SIDE_LAST_I = TREC_WORDS - 1;
  localparam [SIDE_IDX_W-1:0] SIDE_LAST = SIDE_LAST_I[SIDE_IDX_W-1:0];
  localparam EXP_W = 8;
  localparam GEXP_W = 6;
  localparam IDX_W = LAY_IDX_W;
  localparam QUAD_AW = $clog2(QUADS);
  localparam ISUM_W = 57;
  localparam CHUNK_W = 4 * COEF_CPX_W;  // 96 bits per read
  localparam FILL_SLOTS = CMEM_W / 32;  // packing position in 32-bit units
  localparam FILL_W = $clog2(FILL_SLOTS);
  localparam ACC_W = CMEM_W + 64;
  localparam CWORD_W = $clog2(REC_WORDS + 1);
  localparam WQ_DEPTH = 4;
  localparam WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam WQ_JID_LSB = CMEM_W + CMEM_AW + TEN_W;
  localparam WQ_FLAGS_LSB = WQ_JID_LSB + 4;
  localparam WQ_AUTO_LSB = WQ_FLAGS_LSB + 3;
  localparam WQ_W = WQ_AUTO_LSB + 2;  // plus jid, word flags, AUTO and bank
  localparam integer READ_LAST_I = READS - 1;
  localparam [HALF_AW:0] READ_LAST = READ_LAST_I[HALF_AW:0];
  localparam [FILL_W:0] CHUNK_SLOTS = 3;
  localparam integer FILL_END_I = FILL_SLOTS;
  localparam [FILL_W:0] FILL_END = FILL_END_I[FILL_W:0];
  localparam integer QUAD_LAST_I = QUADS - 1;
  localparam [QUAD_AW-1:0] QUAD_LAST = QUAD_LAST_I[QUAD_AW-1:0];
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_SIDE = 3'd3;
  localparam [2:0] ST_HEAD = 3'd4;

  input wire clk;
  input wire rst_n;

  // GROUP
  input wire out_start;
  output wire out_busy;
  input wire out_half;
  input wire [FLEN_W-1:0] out_flen;
  input wire [TEN_W-1:0] out_tenant;
  input wire [3:0] out_jid;
  input wire [GROUP_W-1:0] out_group;
  input wire out_lastg;
  input wire [LAY_W-1:0] out_layers;
  input wire [CMEM_AW-1:0] out_base;
  input wire out_floor;
  input wire [EXP_W-1:0] out_coef_exp;
  input wire [GEXP_W-1:0] out_group_exp;
  input wire [ENT_W-1:0] out_rho;
  input wire [LAY*16-1:0] out_mu;
  input wire [LAY*EXP_W-1:0] out_intf_exp;  // held until out_free
  input wire [LAY*ISUM_W-1:0] out_intf_sum;
  input wire out_drop;
  input wire out_admm;
  input wire out_auto;  // group of an AUTO job
  input wire out_bank;
  input wire [LAY*T_W-1:0] out_gain_t;  // held until out_free
  input wire [CMEM_AW-1:0] out_side_addr;  // ADMM side slot
  output wire [SIDE_IDX_W-1:0] out_side_word;
  input wire [CMEM_W-1:0] out_side_data;
  input wire [5:0] out_side_tshift;
  input wire [TEN-1:0] csr_ten_rst_next;
  input wire [TEN-1:0] csr_ten_in_rst_next;
  input wire out_zf;
  input wire [GM_W-1:0] out_zf_gain;
  input wire [5:0] out_zf_shift;
  input wire signed [6:0] out_zf_z;
  input wire [FLEN_W-1:0] out_zf_fshift;
  output reg out_free;

  // PRODUCT BUFFER READ
  output wire out_rd_en;
  output wire [FBUF_AW-1:0] out_rd_addr;

  // QUANTIZER
  output wire signed [6:0] quant_mmse_z;
  output wire quant_zf;
  output wire [FLEN_W-1:0] quant_zf_fshift;
  output wire [GM_W-1:0] quant_zf_gain;
  output wire signed [6:0] quant_zf_z;
  input wire [CHUNK_W-1:0] quant_chunk;  // three cycles after the read data

  // CMEM WRITE
  output wire flt_cm_wr_valid;
  input wire ap_cm_rd_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sub-bank bits
  input wire [CMEM_AW-1:0] ap_cm_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [TEN_W-1:0] flt_cm_wr_tenant;
  output wire [CMEM_AW-1:0] flt_cm_wr_addr;
  output wire [CMEM_W-1:0] flt_cm_wr_data;
  input wire cm_flt_fault;
  input wire [TEN_W-1:0] cm_flt_fault_tenant;

  // EST JOB DONE
  output reg flt_sch_est_done;
  output reg [TEN_W-1:0] flt_sch_est_tenant;
  output reg [3:0] flt_sch_est_jid;
  output reg [7:0] flt_sch_est_nfloor;
  output reg flt_sch_est_fault;

  // AUTO CHOICE OF A WRITTEN GROUP
  output reg flt_csr_auto_valid;
  output reg [TEN_W-1:0] flt_csr_auto_tenant;
  output reg flt_csr_auto_bank;
  output reg flt_csr_auto_admm;

  integer n;

  // GROUP REGISTERS
  reg [2:0] state;
  reg [SIDE_IDX_W-1:0] side_word;
  reg [CMEM_AW-1:0] side_base;
  reg half;
  reg [TEN_W-1:0] tenant;
  reg [3:0] jid;
  reg first_group;
  reg lastg;
  reg [CMEM_AW-1:0] rec_base;
  reg signed [6:0] coef_shift;  // z, -46 to 12
  reg [ENT_W-1:0] rho;
  reg [EXP_W-1:0] noise_exp;  // E + 18 - 2 shift
  reg [LAY_W-1:0] layers;
  reg [CMEM_W-1:0] header;
  reg [HALF_AW:0] read_count;
  reg [CWORD_W-1:0] word_count;
  reg drop;
  reg admm;
  reg auto_group;
  reg bank;
  reg zf;
  reg [GM_W-1:0] zf_gain;
  reg signed [6:0] zf_z;
  reg [FLEN_W-1:0] zf_fshift;

  // SOFT RESET
  // An own copy of the soft reset of mtr_filt, loaded from its next value, so that the coefficient
  // write valid, which stops in the first cycle of a reset, starts at a register of this block.
  reg [TEN-1:0] rst_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_hit <= {TEN{1'b0}};
    end else begin
      rst_hit <= csr_ten_rst_next | csr_ten_in_rst_next;
    end
  end

  wire drop_now = drop || rst_hit[tenant];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop <= 1'b0;
    end else if (state == ST_IDLE && out_start) begin
      drop <= out_drop || rst_hit[out_tenant];
    end else if (rst_hit[tenant]) begin
      drop <= 1'b1;
    end
  end

  // SHIFT AND Z
  wire signed [EXP_W+1:0] coef_exp = {{2{out_coef_exp[EXP_W-1]}}, out_coef_exp};
  wire signed [EXP_W+1:0] shift_raw = 10'sd11 - $signed({4'd0, out_flen}) - coef_exp;
  wire signed [EXP_W+1:0] shift_clamp = (shift_raw < 0) ? 10'sd0 :
      (shift_raw > 10'sd63) ? 10'sd63 : shift_raw;
  wire signed [EXP_W+1:0] z_raw = shift_clamp + coef_exp;
  // verilator lint_off UNUSEDSIGNAL
  // z is clamped to [-46, 12], so seven bits hold it. The record offset wraps
  // with the address, like the sum it feeds.
  wire signed [EXP_W+1:0] z_clamp = (z_raw < -10'sd46) ? -10'sd46 :
      (z_raw > 10'sd12) ? 10'sd12 : z_raw;
  wire signed [6:0] z_short = z_clamp[6:0];
  wire [31:0] group_offset_full = {{(32 - GROUP_W) {1'b0}}, out_group} * REC_WORDS;
  wire [CMEM_AW-1:0] group_offset = group_offset_full[CMEM_AW-1:0];
  // verilator lint_on UNUSEDSIGNAL

  // HEADER WORD
  reg [CMEM_W-1:0] header_next;
  always @(*) begin
    header_next = {CMEM_W{1'b0}};
    header_next[HD_KIND_LSB+:2] = out_zf ? KIND_ZF : (out_admm ? KIND_ADMM : KIND_MMSE);
    header_next[HD_SHIFT_LSB+:6] = out_zf ? out_zf_shift : shift_clamp[5:0];
    header_next[HD_LAY_LSB+:LAY_W] = out_layers;
    header_next[HD_FLOOR_BIT] = out_floor;
    for (n = 0; n < LAY; n = n + 1) begin
      if (out_admm) begin
        header_next[HD_LAYER_LSB+n*HD_LAYER_W+:16] = ({1'b0, n[LAY_W-1:0]} < {1'b0, out_layers}) ? 16'h8000 : 16'd0;
      end else begin
        header_next[HD_LAYER_LSB+n*HD_LAYER_W+:16] = out_zf ? 16'd0 : out_mu[n*16+:16];
      end
    end
    if (out_admm) begin
      header_next[HD_TSHIFT_LSB+:6] = out_side_tshift;
      header_next[HD_SLOT_LSB+:CMEM_AW] = out_side_addr;
      header_next[HD_BETA_LSB+:HD_BETA_W] = out_rho;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The exponent lies in [-108, 57].
  wire signed [EXP_W+1:0] noise_exp_next = $signed(
      {4'd0, out_group_exp}
  ) + 10'sd18 - $signed(
      {shift_clamp[EXP_W:0], 1'b0}
  );
  // verilator lint_on UNUSEDSIGNAL

  // WRITE QUEUE
  wire wq_in_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Room is checked before a read is issued, and the bound checker asserts it.
  wire wq_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [WQ_W-1:0] wq_in_data;
  wire wq_out_valid;
  wire wq_out_drop;
  wire [WQ_W-1:0] wq_out_data;
  wire [WQ_CNT_W-1:0] wq_count;
  wire wq_room = (wq_count <= 1);

  // CHUNK PIPE
  reg read_valid;
  reg read_end;  // last read of a layer
  reg [IDX_W-1:0] read_layer;
  reg chunk_valid;
  reg chunk_end;
  reg [IDX_W-1:0] chunk_layer;
  wire [CHUNK_W-1:0] chunk;
  reg [ACC_W-1:0] acc;
  reg [FILL_W:0] fill;
  reg header_ready;

  assign out_busy = (state != ST_IDLE) || out_free;
  assign out_rd_en = (state == ST_READ) && wq_room;
  assign out_rd_addr = {half, read_count[HALF_AW-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      half <= 1'b0;
      tenant <= {TEN_W{1'b0}};
      jid <= 4'd0;
      first_group <= 1'b0;
      lastg <= 1'b0;
      rec_base <= {CMEM_AW{1'b0}};
      side_base <= {CMEM_AW{1'b0}};
      side_word <= {SIDE_IDX_W{1'b0}};
      coef_shift <= 7'sd0;
      read_count <= {(HALF_AW + 1) {1'b0}};
      out_free <= 1'b0;
      read_valid <= 1'b0;
    end else begin
      out_free   <= 1'b0;
      read_valid <= out_rd_en;
      case (state)
        ST_IDLE: begin
          if (out_start) begin
            state <= ST_READ;
            half <= out_half;
            tenant <= out_tenant;
            jid <= out_jid;
            first_group <= (out_group == {GROUP_W{1'b0}});
            lastg <= out_lastg;
            rec_base <= out_base + group_offset;
            coef_shift <= z_short;
            read_count <= {(HALF_AW + 1) {1'b0}};
            side_base <= out_side_addr;
            side_word <= {SIDE_IDX_W{1'b0}};
          end
        end
        ST_READ: begin
          if (wq_room) begin
            read_count <= read_count + 1'b1;
            if (read_count == READ_LAST) begin
              state <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (header_ready) begin
            state <= admm ? ST_SIDE : ST_HEAD;
          end
        end
        ST_SIDE: begin
          if (wq_room) begin
            side_word <= side_word + 1'b1;
            if (side_word == SIDE_LAST) begin
              state <= ST_HEAD;
            end
          end
        end
        default: begin
          // The context stays in place until the header is out, so free only now.
          if (wq_room) begin
            state <= ST_IDLE;
            out_free <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    read_end <= (read_count[QUAD_AW-1:0] == QUAD_LAST);
    read_layer <= read_count[QUAD_AW+:IDX_W];
    if (state == ST_IDLE && out_start) begin
      rho <= out_rho;
      noise_exp <= noise_exp_next[EXP_W-1:0];
      layers <= out_layers;
      zf <= out_zf;
      admm <= out_admm;
      auto_group <= out_auto;
      bank <= out_bank;
      zf_gain <= out_zf_gain;
      zf_z <= out_zf_z;
      zf_fshift <= out_zf_fshift;
    end
  end

  // QUANTIZATION
  reg [1:0] quant_valid;
  reg [1:0] quant_end;
  reg [IDX_W-1:0] quant_layer[0:1];

  // The quantizer sits in mtr_filt beside the product buffer and takes its settings from here.
  assign quant_mmse_z = coef_shift;
  assign quant_zf = zf;
  assign quant_zf_fshift = zf_fshift;
  assign quant_zf_gain = zf_gain;
  assign quant_zf_z = zf_z;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_valid <= 2'd0;
      chunk_valid <= 1'b0;
    end else begin
      quant_valid <= {quant_valid[0], read_valid};
      chunk_valid <= quant_valid[1];
    end
  end

  always @(posedge clk) begin
    quant_end <= {quant_end[0], read_end};
    quant_layer[0] <= read_layer;
    quant_layer[1] <= quant_layer[0];
    chunk_end <= quant_end[1];
    chunk_layer <= quant_layer[1];
  end

  assign chunk = quant_chunk;

  // PACKING
  wire [ACC_W-1:0] acc_next = acc | ({{(ACC_W - CHUNK_W) {1'b0}}, chunk} << (fill * 32));
  wire word_full = (fill + CHUNK_SLOTS) >= FILL_END;
  wire head_push = (state == ST_HEAD) && wq_room;
  wire word_push = chunk_valid && word_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= {ACC_W{1'b0}};
      fill <= {(FILL_W + 1) {1'b0}};
      word_count <= {CWORD_W{1'b0}};
    end else begin
      if (state == ST_IDLE && out_start) begin
        acc <= {ACC_W{1'b0}};
        fill <= {(FILL_W + 1) {1'b0}};
        word_count <= {{(CWORD_W - 1) {1'b0}}, 1'b1};
      end else if (chunk_valid) begin
        if (word_full) begin
          acc <= acc_next >> CMEM_W;
          fill <= fill + CHUNK_SLOTS - FILL_END;
          word_count <= word_count + 1'b1;
        end else begin
          acc  <= acc_next;
          fill <= fill + CHUNK_SLOTS;
        end
      end
    end
  end

  // NOISE AND VARIANCE
  wire var_fields_go;
  wire [EXP_W-1:0] var_vexp;
  wire [LAY*16-1:0] var_vfield;

  mtr_filt_var #(
      .ANT(ANT),
      .LAY(LAY),
      .TEN(TEN)
  ) u_var (
      .clk(clk),
      .rst_n(rst_n),
      .var_start(state == ST_IDLE && out_start),
      .var_rho(rho),
      .var_noise_exp(noise_exp),
      .var_layers(layers),
      .var_admm(admm),
      .var_intf_exp(out_intf_exp),
      .var_intf_sum(out_intf_sum),
      .var_gain_t(out_gain_t),
      .chunk_valid(chunk_valid),
      .chunk_end(chunk_end),
      .chunk_layer(chunk_layer),
      .chunk(chunk),
      .var_fields_go(var_fields_go),
      .var_vexp(var_vexp),
      .var_vfield(var_vfield)
  );

  always @(posedge clk) begin
    if (state == ST_IDLE && out_start) begin
      header <= header_next;
    end else if (var_fields_go && !zf) begin
      header[HD_VEXP_LSB+:8] <= var_vexp;
      for (n = 0; n < LAY; n = n + 1) begin
        header[HD_LAYER_LSB+n*HD_LAYER_W+16+:16] <= var_vfield[n*16+:16];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_ready <= 1'b0;
    end else if (var_fields_go) begin
      header_ready <= 1'b1;
    end else if (head_push) begin
      header_ready <= 1'b0;
    end
  end

  // Entry flags: {last word of job, first word of job, header}.
  wire first_word = (word_count == {{(CWORD_W - 1) {1'b0}}, 1'b1});
  wire side_push = (state == ST_SIDE) && wq_room;
  wire [2:0] push_flags = head_push ? {lastg, 1'b0, 1'b1} :
      {1'b0, first_group && first_word && !side_push, 1'b0};
  wire [CMEM_AW-1:0] coef_addr = rec_base + {{(CMEM_AW - CWORD_W) {1'b0}}, head_push ? {CWORD_W{1'b0}} : word_count};
  wire [CMEM_AW-1:0] word_addr = side_push ? side_base + {{(CMEM_AW - SIDE_IDX_W) {1'b0}}, side_word} : coef_addr;
  wire [CMEM_W-1:0] word_data = head_push ? header : (side_push ? out_side_data : acc_next[CMEM_W-1:0]);
  assign out_side_word = side_word;
  assign wq_in_valid = (head_push || word_push || side_push) && !drop_now;
  assign wq_in_data = {auto_group, bank, push_flags, jid, tenant, word_addr, word_data};

  // A write transfers unless a read of mtr_apply addresses its sub-bank in the same cycle, the
  // collision rule that mtr_cmem applies to the same requests.
  wire flt_cm_wr_ready = !(ap_cm_rd_valid &&
      (ap_cm_rd_addr[CMEM_SUB_W-1:0] == flt_cm_wr_addr[CMEM_SUB_W-1:0]));

  mtr_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(wq_in_valid),
      .in_ready(wq_in_ready),
      .in_data(wq_in_data),
      .out_valid(wq_out_valid),
      .out_ready(flt_cm_wr_ready || wq_out_drop),
      .out_data(wq_out_data),
      .count(wq_count)
  );

  // A queued word of a tenant that enters soft reset is dropped at the head.
  wire [TEN_W-1:0] wq_out_tenant = wq_out_data[CMEM_W+CMEM_AW+:TEN_W];
  assign wq_out_drop = wq_out_valid && rst_hit[wq_out_tenant];
  assign flt_cm_wr_valid  = wq_out_valid && !wq_out_drop;
  assign flt_cm_wr_data   = wq_out_data[CMEM_W-1:0];
  assign flt_cm_wr_addr   = wq_out_data[CMEM_W+:CMEM_AW];
  assign flt_cm_wr_tenant = wq_out_data[CMEM_W+CMEM_AW+:TEN_W];

  // JOB COMPLETION
  // A write fault shows two cycles after the write is taken, so the word's flags
  // are delayed to meet it.
  wire accept = flt_cm_wr_valid && flt_cm_wr_ready;
  reg [1:0] acc_valid;
  reg [2:0] acc_flags[0:1];
  reg [3:0] acc_jid[0:1];
  reg [TEN_W-1:0] acc_tenant[0:1];
  reg acc_floor[0:1];
  reg [1:0] acc_auto[0:1];  // {AUTO, bank}
  reg acc_admm[0:1];
  reg [7:0] nfloor[0:TEN-1];
  reg [TEN-1:0] fault;
  wire last_of_job = acc_flags[1][2];
  wire first_of_job = acc_flags[1][1];
  wire header_now = acc_flags[1][0];
  wire [TEN_W-1:0] ten_now = acc_tenant[1];
  wire fault_now = cm_flt_fault && (cm_flt_fault_tenant == ten_now);
  wire [7:0] nfloor_base = first_of_job ? 8'd0 : nfloor[ten_now];
  wire [7:0] nfloor_now = nfloor_base + {7'd0, (header_now && acc_floor[1] && (nfloor_base != 8'hff))};
  wire fault_total = (!first_of_job && fault[ten_now]) || fault_now;

  // The floor bit sits in the header word of the entry.
  always @(posedge clk) begin
    acc_flags[0] <= wq_out_data[WQ_FLAGS_LSB+:3];
    acc_jid[0] <= wq_out_data[WQ_JID_LSB+:4];
    acc_tenant[0] <= wq_out_data[CMEM_W+CMEM_AW+:TEN_W];
    acc_floor[0] <= wq_out_data[HD_FLOOR_BIT];
    acc_auto[0] <= wq_out_data[WQ_AUTO_LSB+:2];
    acc_admm[0] <= (wq_out_data[HD_KIND_LSB+:2] == KIND_ADMM);
    acc_flags[1] <= acc_flags[0];
    acc_jid[1] <= acc_jid[0];
    acc_tenant[1] <= acc_tenant[0];
    acc_floor[1] <= acc_floor[0];
    acc_auto[1] <= acc_auto[0];
    acc_admm[1] <= acc_admm[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 2'd0;
      fault <= {TEN{1'b0}};
      for (n = 0; n < TEN; n = n + 1) begin
        nfloor[n] <= 8'd0;
      end
      flt_sch_est_done <= 1'b0;
      flt_sch_est_tenant <= {TEN_W{1'b0}};
      flt_sch_est_jid <= 4'd0;
      flt_sch_est_nfloor <= 8'd0;
      flt_sch_est_fault <= 1'b0;
      flt_csr_auto_valid <= 1'b0;
      flt_csr_auto_tenant <= {TEN_W{1'b0}};
      flt_csr_auto_bank <= 1'b0;
      flt_csr_auto_admm <= 1'b0;
    end else begin
      acc_valid <= {acc_valid[0], accept};
      flt_sch_est_done <= 1'b0;
      flt_csr_auto_valid <= acc_valid[1] && header_now && acc_auto[1][1] && !fault_now;
      if (acc_valid[1] && header_now && acc_auto[1][1]) begin
        flt_csr_auto_tenant <= ten_now;
        flt_csr_auto_bank <= acc_auto[1][0];
        flt_csr_auto_admm <= acc_admm[1];
      end
      if (acc_valid[1]) begin
        nfloor[ten_now] <= nfloor_now;
        fault[ten_now]  <= fault_total;
        if (last_of_job) begin
          flt_sch_est_done <= 1'b1;
          flt_sch_est_tenant <= ten_now;
          flt_sch_est_jid <= acc_jid[1];
          flt_sch_est_nfloor <= nfloor_now;
          flt_sch_est_fault <= fault_total;
        end
      end
    end
  end

endmodule
