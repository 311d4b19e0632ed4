// Block-exponent normalization of a completed Gram and the hand-off register to mtr_ldl.

module mtr_gram_norm #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    snap_load,
    snap_gram,
    snap_rho,
    snap_floor,
    gr_ldl_valid,
    ldl_gr_ready,
    gr_ldl_gram,
    gr_ldl_exp,
    gr_ldl_rho,
    gr_ldl_floor,
    diag_raw
);

  // Each module reads only some of the shared sizes and codes.
  // verilator lint_off UNUSEDPARAM
  `include "mtr_cfg.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // COMPLETED GROUP
  input wire snap_load;
  input wire [GR_TRI*2*GR_ACC_W-1:0] snap_gram;
  input wire [TCFG_W-1:0] snap_rho;
  input wire [TCFG_W-1:0] snap_floor;

  // HAND-OFF
  output reg gr_ldl_valid;
  input wire ldl_gr_ready;
  output reg [GR_TRI_W-1:0] gr_ldl_gram;
  output reg [GR_EXP_W-1:0] gr_ldl_exp;
  output reg [GR_ENT_W-1:0] gr_ldl_rho;
  output reg [GR_ENT_W-1:0] gr_ldl_floor;

  // DIAGONAL FOR THE NORMS
  output wire [LAY*GR_DIAG_W-1:0] diag_raw;

  localparam ACC_W = GR_ACC_W;
  localparam DIAG_W = GR_DIAG_W;
  localparam SUM_W = ACC_W + 1;  // max diagonal plus rho
  localparam NTRI = GR_TRI;
  localparam ENT_W = GR_ENT_W;
  localparam FRAC_W = 22;
  localparam EXP_W = GR_EXP_W;
  localparam QUAD = (LAY >= 4) ? LAY / 4 : 1;
  localparam WIDE_W = ACC_W + FRAC_W + 1;  // room for the left shift
  localparam STEPS = (LAY + 1) / 2;  // hand-off normalized in chunks
  localparam CHUNK = NTRI / STEPS;
  localparam CHUNK_ACC = CHUNK * 2 * ACC_W;
  localparam CHUNK_ENT = CHUNK * 2 * ENT_W;
  localparam STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam [31:0] LAST_STEP32 = STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP32[STEP_W-1:0];
  localparam [STEP_W-1:0] ONE_STEP = 1;

  // SNAPSHOT
  reg [NTRI*2*ACC_W-1:0] snap;
  reg [TCFG_W-1:0] rho_q;
  reg [TCFG_W-1:0] floor_q;
  reg snap_v_n1;
  reg snap_v_n2;
  reg snap_v_n3;
  reg snap_v_n4;
  reg snap_v_n5;
  reg norm_busy;  // chunk steps after the first
  reg [STEP_W-1:0] norm_step;
  wire norm_go = snap_v_n5 || norm_busy;
  wire norm_last = norm_go && (snap_v_n5 ? (STEPS == 1) : (norm_step == LAST_STEP));

  // rho is taken two cycles after the snapshot, because the alpha of a ZF
  // group may still be in flight at snap_load.
  always @(posedge clk) begin
    if (snap_load) begin
      snap    <= snap_gram;
      floor_q <= snap_floor;
    end else if (norm_go) begin
      snap <= snap >> CHUNK_ACC;
    end
    if (snap_v_n2) begin
      rho_q <= snap_rho;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_v_n1 <= 1'b0;
      snap_v_n2 <= 1'b0;
      snap_v_n3 <= 1'b0;
      snap_v_n4 <= 1'b0;
    end else begin
      snap_v_n1 <= snap_load;
      snap_v_n2 <= snap_v_n1;
      snap_v_n3 <= snap_v_n2;
      snap_v_n4 <= snap_v_n3;
    end
  end

  // DIAGONAL
  genvar diag_g;
  generate
    for (diag_g = 0; diag_g < LAY; diag_g = diag_g + 1) begin : g_diag
      localparam integer TIDX = diag_g * LAY - (diag_g * (diag_g - 1)) / 2;
      assign diag_raw[diag_g*DIAG_W+:DIAG_W] = snap[TIDX*2*ACC_W+:DIAG_W];
    end
  endgenerate

  // MAX OF QUADS
  // Two comparator levels per stage, pairs first.
  function [DIAG_W-1:0] max2;
    input [DIAG_W-1:0] first;
    input [DIAG_W-1:0] second;
    begin
      max2 = (first > second) ? first : second;
    end
  endfunction

  reg [DIAG_W-1:0] diag_pad[0:4*QUAD-1];
  reg [DIAG_W-1:0] quad_max_n2[0:QUAD-1];

  always @(*) begin : pad_diag
    integer index;
    for (index = 0; index < 4 * QUAD; index = index + 1) begin
      if (index < LAY) begin
        diag_pad[index] = diag_raw[index*DIAG_W+:DIAG_W];
      end else begin
        diag_pad[index] = {DIAG_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin : quad_max
    integer quad;
    for (quad = 0; quad < QUAD; quad = quad + 1) begin
      quad_max_n2[quad] <= max2(max2(diag_pad[4*quad], diag_pad[4*quad+1]),
                                max2(diag_pad[4*quad+2], diag_pad[4*quad+3]));
    end
  end

  // MAX OVER QUADS
  reg [DIAG_W-1:0] quad_pad[0:3];
  reg [DIAG_W-1:0] diag_max_n3;

  always @(*) begin : pad_quads
    integer index;
    for (index = 0; index < 4; index = index + 1) begin
      if (index < QUAD) begin
        quad_pad[index] = quad_max_n2[index];
      end else begin
        quad_pad[index] = {DIAG_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    diag_max_n3 <= max2(max2(quad_pad[0], quad_pad[1]), max2(quad_pad[2], quad_pad[3]));
  end

  // PLUS RHO
  reg [SUM_W-1:0] bound_n4;

  always @(posedge clk) begin
    bound_n4 <= {2'b00, diag_max_n3} + {{(SUM_W - TCFG_W) {1'b0}}, rho_q};
  end

  // EXPONENT
  reg [EXP_W-1:0] exp_n4;

  always @(*) begin : bit_length
    integer bit_index;
    exp_n4 = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (bound_n4[bit_index]) begin
        exp_n4 = bit_index[EXP_W-1:0] + 1'b1;
      end
    end
  end

  reg [EXP_W-1:0] exp_n5;
  reg             right_n5;  // E > 22, round and shift right
  reg [EXP_W-1:0] shift_n5;

  // The shift is held through the chunk steps, while the snapshot moves.
  always @(posedge clk) begin
    if (snap_v_n4) begin
      exp_n5   <= exp_n4;
      right_n5 <= (exp_n4 > FRAC_W);
      shift_n5 <= (exp_n4 > FRAC_W) ? exp_n4 - FRAC_W : FRAC_W - exp_n4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_v_n5 <= 1'b0;
    end else begin
      snap_v_n5 <= snap_v_n4;
    end
  end

  // NORMALIZE
  // Round half up before a right shift, exact left shift otherwise.
  function [WIDE_W-1:0] normalize;
    input [WIDE_W-1:0] value;
    input right;
    input [EXP_W-1:0] shift;
    reg [WIDE_W-1:0] half;
    begin
      if (right) begin
        half      = {{(WIDE_W - 1) {1'b0}}, 1'b1} << (shift - 1'b1);
        normalize = $signed(value + half) >>> shift;
      end else begin
        normalize = value << shift;
      end
    end
  endfunction

  function [ENT_W-1:0] sat_unsigned;
    input [WIDE_W-1:0] value;
    begin
      if (value > {{(WIDE_W - ENT_W + 1) {1'b0}}, {(ENT_W - 1) {1'b1}}}) begin
        sat_unsigned = {1'b0, {(ENT_W - 1) {1'b1}}};
      end else begin
        sat_unsigned = value[ENT_W-1:0];
      end
    end
  endfunction

  // N(rho) stays below 2^23 because rho is part of the bound.
  // verilator lint_off UNUSEDSIGNAL
  reg [WIDE_W-1:0] rho_tmp;
  // verilator lint_on UNUSEDSIGNAL
  reg [WIDE_W-1:0] floor_tmp;
  reg [CHUNK_ENT-1:0] norm_chunk;

  always @(*) begin : normalize_chunk
    integer entry;
    // The normalized entry fits in ENT_W bits, the top bits are sign copies.
    // verilator lint_off UNUSEDSIGNAL
    reg [WIDE_W-1:0] value_re;
    reg [WIDE_W-1:0] value_im;
    // verilator lint_on UNUSEDSIGNAL
    for (entry = 0; entry < CHUNK; entry = entry + 1) begin
      value_re = normalize(
        {
          {(WIDE_W - ACC_W) {snap[entry*2*ACC_W+ACC_W-1]}}, snap[entry*2*ACC_W+:ACC_W]
        },
        right_n5,
        shift_n5
      );
      value_im = normalize(
        {
          {(WIDE_W - ACC_W) {snap[entry*2*ACC_W+2*ACC_W-1]}}, snap[entry*2*ACC_W+ACC_W+:ACC_W]
        },
        right_n5,
        shift_n5
      );
      norm_chunk[entry*2*ENT_W+:ENT_W] = value_re[ENT_W-1:0];
      norm_chunk[entry*2*ENT_W+ENT_W+:ENT_W] = value_im[ENT_W-1:0];
    end
    rho_tmp   = normalize({{(WIDE_W - TCFG_W) {1'b0}}, rho_q}, right_n5, shift_n5);
    floor_tmp = normalize({{(WIDE_W - TCFG_W) {1'b0}}, floor_q}, right_n5, shift_n5);
  end

  // CHUNK STEPS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_busy <= 1'b0;
      norm_step <= {STEP_W{1'b0}};
    end else if (norm_go) begin
      norm_busy <= !norm_last;
      norm_step <= snap_v_n5 ? ONE_STEP : norm_step + 1'b1;
    end
  end

  // HAND-OFF REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gr_ldl_valid <= 1'b0;
    end else if (norm_last) begin
      gr_ldl_valid <= 1'b1;
    end else if (ldl_gr_ready) begin
      gr_ldl_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (snap_v_n5) begin
      gr_ldl_exp   <= exp_n5;
      gr_ldl_rho   <= rho_tmp[ENT_W-1:0];
      gr_ldl_floor <= sat_unsigned(floor_tmp);
    end
  end

  // The snapshot moves down by one chunk per step and the hand-off register
  // fills from the top, so entry 0 lands in the low bits after the last step.
  generate
    if (STEPS > 1) begin : g_fill
      always @(posedge clk) begin
        if (norm_go) begin
          gr_ldl_gram <= {norm_chunk, gr_ldl_gram[GR_TRI_W-1:CHUNK_ENT]};
        end
      end
    end else begin : g_single
      always @(posedge clk) begin
        if (norm_go) begin
          gr_ldl_gram <= norm_chunk;
        end
      end
    end
  endgenerate

endmodule
