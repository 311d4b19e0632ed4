// Error variance of every layer: noise through the written coefficients plus interference, in Q.64.

module mtr_filt_var #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    var_start,
    var_rho,
    var_noise_exp,
    var_layers,
    var_admm,
    var_intf_exp,
    var_intf_sum,
    var_gain_t,
    chunk_valid,
    chunk_end,
    chunk_layer,
    chunk,
    var_fields_go,
    var_vexp,
    var_vfield
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENT_W = 24;
  localparam EXP_W = 8;
  localparam IDX_W = LAY_IDX_W;
  localparam ISUM_W = 57;
  localparam T_W = 33;
  localparam CSQ_W = 2 * COEF_W - 1;  // square of a coefficient part, at most 2^22
  localparam PART_W = CSQ_W + 2;
  localparam NORM_W = 30;  // ||w_k||^2, at most 2^29
  localparam NOISE_W = ENT_W + NORM_W;
  localparam V_W = 72;  // Q.64 variance
  localparam VLEN_W = 7;
  localparam SC_PAD = V_W + 1;
  localparam SC_W = ISUM_W + SC_PAD + 1;
  localparam CHUNK_W = 4 * COEF_CPX_W;
  localparam [SC_W-1:0] ONE_SC = 1;
  localparam [V_W:0] ONE_V = 1;
  localparam [V_W:0] MAX_V = {{(V_W - 15) {1'b0}}, {16{1'b1}}};
  localparam integer LAY_LAST_I = LAY - 1;
  localparam [IDX_W-1:0] LAY_LAST = LAY_LAST_I[IDX_W-1:0];

  input wire clk;
  input wire rst_n;

  // GROUP
  input wire var_start;
  input wire [ENT_W-1:0] var_rho;
  input wire [EXP_W-1:0] var_noise_exp;  // E + 18 - 2 shift
  input wire [LAY_W-1:0] var_layers;
  input wire var_admm;
  input wire [LAY*EXP_W-1:0] var_intf_exp;
  input wire [LAY*ISUM_W-1:0] var_intf_sum;
  input wire [LAY*T_W-1:0] var_gain_t;

  // COEFFICIENT CHUNKS
  input wire chunk_valid;
  input wire chunk_end;  // last chunk of a layer
  input wire [IDX_W-1:0] chunk_layer;
  input wire [CHUNK_W-1:0] chunk;

  // HEADER FIELDS
  output wire var_fields_go;
  output wire [EXP_W-1:0] var_vexp;
  output reg [LAY*16-1:0] var_vfield;

  integer n;

  // NOISE THROUGH THE BUILT FILTER
  // Squares of the eight parts of a chunk, then ||w_k||^2 over the reads of the layer.
  reg sq_valid;
  reg sq_end;
  reg [IDX_W-1:0] sq_layer;
  reg [CSQ_W-1:0] coef_sq[0:7];
  reg part_valid;
  reg part_end;
  reg [IDX_W-1:0] part_layer;
  reg [PART_W-1:0] norm_part[0:1];
  reg [NORM_W-1:0] norm_acc;
  reg norm_valid;
  reg [IDX_W-1:0] norm_layer;
  reg [NORM_W-1:0] norm;

  // verilator lint_off UNUSEDSIGNAL
  // The square of a 12-bit part is at most 2^22.
  function [CSQ_W-1:0] coef_square;
    input [COEF_W-1:0] value;
    reg signed [2*COEF_W-1:0] full;
    begin
      full = $signed(value) * $signed(value);
      coef_square = full[CSQ_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    for (n = 0; n < 8; n = n + 1) begin
      coef_sq[n] <= coef_square(chunk[n*COEF_W+:COEF_W]);
    end
    sq_end   <= chunk_end;
    sq_layer <= chunk_layer;
    for (n = 0; n < 2; n = n + 1) begin
      norm_part[n] <= {2'b00, coef_sq[4*n]} + {2'b00, coef_sq[4*n+1]} +
          {2'b00, coef_sq[4*n+2]} + {2'b00, coef_sq[4*n+3]};
    end
    part_end   <= sq_end;
    part_layer <= sq_layer;
  end

  wire [NORM_W-1:0] norm_next = norm_acc + {{(NORM_W - PART_W) {1'b0}}, norm_part[0]} +
      {{(NORM_W - PART_W) {1'b0}}, norm_part[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid   <= 1'b0;
      part_valid <= 1'b0;
      norm_valid <= 1'b0;
      norm_acc   <= {NORM_W{1'b0}};
    end else begin
      sq_valid   <= chunk_valid;
      part_valid <= sq_valid;
      norm_valid <= part_valid && part_end;
      if (part_valid) begin
        norm_acc <= part_end ? {NORM_W{1'b0}} : norm_next;
      end
    end
  end

  always @(posedge clk) begin
    norm <= norm_next;
    norm_layer <= part_layer;
  end

  // VARIANCE IN Q.64
  // Rounds x * 2^s half up, s clamped to [-64, 72], result clamped to 2^72 - 1.
  function automatic [V_W-1:0] scale_q64;
    input [ISUM_W-1:0] x;
    input [EXP_W-1:0] s;
    reg signed [EXP_W:0] sc;
    reg [7:0] amount;
    reg [SC_W-1:0] wide;
    begin
      sc = $signed({s[EXP_W-1], s});
      if (sc < -9'sd64) sc = -9'sd64;
      if (sc > 9'sd72) sc = 9'sd72;
      amount = 8'd73 - sc[7:0];
      wide   = {1'b0, x, {SC_PAD{1'b0}}};
      wide   = wide + (ONE_SC << (amount - 8'd1));
      wide   = wide >> amount;
      if (wide[SC_W-1:V_W] != 0) begin
        scale_q64 = {V_W{1'b1}};
      end else begin
        scale_q64 = wide[V_W-1:0];
      end
    end
  endfunction

  reg noise_valid;
  reg [IDX_W-1:0] noise_layer;
  reg [NOISE_W-1:0] noise;
  reg [ISUM_W-1:0] intf_sum;
  reg [EXP_W-1:0] intf_exp;
  reg scaled_valid;
  reg [IDX_W-1:0] scaled_layer;
  reg [V_W-1:0] noise_q64;
  reg [V_W-1:0] intf_q64;
  reg [V_W-1:0] var_q64[0:LAY-1];
  reg [V_W-1:0] var_or;
  reg var_done;
  reg [VLEN_W-1:0] var_len;
  reg fields_go;

  wire [31:0] norm_layer_int = {{(32 - IDX_W) {1'b0}}, norm_layer};
  wire [V_W:0] var_sum = {1'b0, noise_q64} + {1'b0, intf_q64};
  wire [V_W-1:0] var_clamp = var_sum[V_W] ? {V_W{1'b1}} : var_sum[V_W-1:0];
  wire scaled_inside = ({1'b0, scaled_layer} < var_layers);
  wire [31:0] scaled_layer_int = {{(32 - IDX_W) {1'b0}}, scaled_layer};

  // An ADMM record carries V_k = T_k << 32 instead of the noise and interference.
  wire [V_W-1:0] gain_v = {{(V_W - T_W - 32) {1'b0}}, var_gain_t[scaled_layer_int*T_W+:T_W], 32'd0};
  wire [V_W-1:0] var_value = var_admm ? gain_v : var_clamp;

  always @(posedge clk) begin
    noise <= var_rho * norm;
    intf_sum <= var_intf_sum[norm_layer_int*ISUM_W+:ISUM_W];
    intf_exp <= var_intf_exp[norm_layer_int*EXP_W+:EXP_W];
    noise_layer <= norm_layer;
    noise_q64 <= scale_q64({{(ISUM_W - NOISE_W) {1'b0}}, noise}, var_noise_exp);
    intf_q64 <= scale_q64(intf_sum, intf_exp);
    scaled_layer <= noise_layer;
    if (scaled_valid) begin
      var_q64[scaled_layer] <= scaled_inside ? var_value : {V_W{1'b0}};
    end
  end

  function [VLEN_W-1:0] v_length;
    input [V_W-1:0] value;
    integer p;
    begin
      v_length = {VLEN_W{1'b0}};
      for (p = 0; p < V_W; p = p + 1) begin
        if (value[p]) begin
          v_length = p[VLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_valid <= 1'b0;
      scaled_valid <= 1'b0;
      var_or <= {V_W{1'b0}};
      var_done <= 1'b0;
      var_len <= {VLEN_W{1'b0}};
      fields_go <= 1'b0;
    end else begin
      noise_valid <= norm_valid;
      scaled_valid <= noise_valid;
      var_done <= scaled_valid && (scaled_layer == LAY_LAST);
      fields_go <= var_done;
      if (var_start) begin
        var_or <= {V_W{1'b0}};
      end else if (scaled_valid && scaled_inside) begin
        var_or <= var_or | var_value;
      end
      if (var_done) begin
        var_len <= v_length(var_or);
      end
    end
  end

  // VARIANCE FIELDS
  function [15:0] sat_v;
    input [V_W:0] value;
    begin
      sat_v = (value > MAX_V) ? 16'hffff : value[15:0];
    end
  endfunction

  assign var_vexp = (var_len == {VLEN_W{1'b0}}) ? {EXP_W{1'b0}} : {1'b0, var_len} - 8'd64;
  assign var_fields_go = fields_go;

  always @(*) begin
    for (n = 0; n < LAY; n = n + 1) begin
      if (var_len == {VLEN_W{1'b0}}) begin
        var_vfield[n*16+:16] = 16'd0;
      end else if (var_len > 7'd16) begin
        var_vfield[n*16+:16] = sat_v(({1'b0, var_q64[n]} + (ONE_V << (var_len - 7'd17))) >> (var_len - 7'd16));
      end else begin
        var_vfield[n*16+:16] = sat_v({1'b0, var_q64[n]} << (7'd16 - var_len));
      end
    end
  end

endmodule
