// Pivot floor of each step of the LDL factorization and the per-layer results.

module mtr_ldl_pivot #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    clk,
    rst_n,
    piv_load,
    piv_floor,
    piv_layers,
    piv_valid,
    piv_k,
    piv_diag,
    piv_rcp_in_valid,
    piv_rcp_in_x,
    piv_rcp_valid,
    piv_rcp_k,
    piv_rcp_mant,
    piv_rcp_exp,
    piv_out_row,
    piv_out_d,
    piv_out_delta,
    piv_out_mant,
    piv_out_exp,
    piv_min,
    piv_floored,
    piv_floor_first,
    piv_floor_count
);

  // Each module reads only some of the shared sizes and codes.
  // verilator lint_off UNUSEDPARAM
  `include "mtr_cfg.vh"
  `include "mtr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENT_W = GR_ENT_W;
  localparam DEXP_W = LDL_DEXP_W;

  input wire clk;
  input wire rst_n;

  // GROUP
  input wire piv_load;
  input wire [ENT_W-1:0] piv_floor;  // effective floor, at least one LSB
  input wire [LAY_W-1:0] piv_layers;

  // PIVOT TOKEN AND MATRIX READS
  input wire piv_valid;
  input wire [LAY_IDX_W-1:0] piv_k;
  input wire [ENT_W-1:0] piv_diag;  // Re A[k][k] in the cycle of the token


  // RECIPROCAL OF EACH PIVOT
  // The reciprocal and the pivot index beside it are in mtr_ldl_scale.
  output reg piv_rcp_in_valid;
  output reg [ENT_W-1:0] piv_rcp_in_x;
  input wire piv_rcp_valid;
  input wire [LAY_IDX_W-1:0] piv_rcp_k;
  input wire [ENT_W-1:0] piv_rcp_mant;
  input wire [DEXP_W-1:0] piv_rcp_exp;

  // PER LAYER RESULTS
  input wire [LAY_IDX_W-1:0] piv_out_row;
  output wire [ENT_W-1:0] piv_out_d;
  output wire [ENT_W-1:0] piv_out_delta;
  output wire [ENT_W-1:0] piv_out_mant;
  output wire [DEXP_W-1:0] piv_out_exp;
  output reg [ENT_W-1:0] piv_min;
  output reg piv_floored;
  output reg [LAY_IDX_W-1:0] piv_floor_first;
  output reg [LAY_W-1:0] piv_floor_count;

  localparam [ENT_W-1:0] ONE_A = 24'd4194304;  // 1.0 in Q1.22

  // PER LAYER RESULTS
  reg [ENT_W-1:0] piv_d[0:LAY-1];
  reg [ENT_W-1:0] piv_delta[0:LAY-1];
  reg [ENT_W-1:0] dinv_mant[0:LAY-1];
  reg [DEXP_W-1:0] dinv_exp[0:LAY-1];

  // PIVOT AND FLOOR
  wire signed [ENT_W-1:0] piv_raw = piv_diag;
  wire piv_active = ({1'b0, piv_k} < piv_layers);
  wire piv_low = piv_active && (piv_raw < $signed(piv_floor));
  wire [ENT_W-1:0] piv_val = !piv_active ? ONE_A : (piv_low ? piv_floor : piv_raw);
  wire [ENT_W-1:0] piv_add = piv_low ? piv_floor - piv_raw : {ENT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_rcp_in_valid <= 1'b0;
    end else begin
      piv_rcp_in_valid <= piv_valid;
    end
  end

  always @(posedge clk) begin : pivot_stage
    if (piv_valid) begin
      piv_d[piv_k]     <= piv_val;
      piv_delta[piv_k] <= piv_add;
    end
    piv_rcp_in_x <= piv_val;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_min         <= {ENT_W{1'b1}};
      piv_floored     <= 1'b0;
      piv_floor_first <= {LAY_IDX_W{1'b0}};
      piv_floor_count <= {LAY_W{1'b0}};
    end else if (piv_load) begin
      piv_min         <= {ENT_W{1'b1}};
      piv_floored     <= 1'b0;
      piv_floor_first <= {LAY_IDX_W{1'b0}};
      piv_floor_count <= {LAY_W{1'b0}};
    end else if (piv_valid && piv_active) begin
      if (piv_val < piv_min) begin
        piv_min <= piv_val;
      end
      if (piv_low) begin
        piv_floored     <= 1'b1;
        piv_floor_count <= piv_floor_count + 1'b1;
        if (!piv_floored) begin
          piv_floor_first <= piv_k;
        end
      end
    end
  end

  // STORED RECIPROCALS
  wire rcp_out_v = piv_rcp_valid;
  wire [LAY_IDX_W-1:0] rk = piv_rcp_k;

  always @(posedge clk) begin
    if (rcp_out_v) begin
      dinv_mant[rk] <= piv_rcp_mant;
      dinv_exp[rk]  <= piv_rcp_exp;
    end
  end

  // OUTPUT ROW
  assign piv_out_d     = piv_d[piv_out_row];
  assign piv_out_delta = piv_delta[piv_out_row];
  assign piv_out_mant  = dinv_mant[piv_out_row];
  assign piv_out_exp   = dinv_exp[piv_out_row];

endmodule
