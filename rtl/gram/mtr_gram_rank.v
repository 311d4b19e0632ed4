// Per-tenant user norms and a pipelined sorting network for the user ranking.

module mtr_gram_rank #(
    parameter ANT = 64,
    parameter LAY = 16,
    parameter TEN = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [                          TEN-1:0] job_start,     // clears the tenant's norms
    input wire                                     group_add,     // diagonal of a completed group
    input wire [((TEN > 1) ? $clog2(TEN) : 1)-1:0] group_tenant,
    input wire                                     group_last,    // last group of the job
    input wire [         LAY*(32+$clog2(ANT))-1:0] group_diag,

    output reg [                                  TEN-1:0] gr_csr_rank_valid,
    output reg [TEN*LAY*((LAY > 1) ? $clog2(LAY) : 1)-1:0] gr_csr_rank
);

  // Each module reads only some of the shared sizes and codes.
  // verilator lint_off UNUSEDPARAM
  `include "mtr_cfg.vh"
  // verilator lint_on UNUSEDPARAM

  localparam DIAG_W = 32 + ANT_IDX_W;
  localparam NORM_W = 45;
  localparam KEY_W = NORM_W + LAY_IDX_W;
  localparam LOG_LAY = LAY_IDX_W;
  localparam STAGES = LOG_LAY * (LOG_LAY + 1) / 2;

  // Bitonic stage s compares elements j apart inside blocks of size k.
  function integer stage_block;
    input integer stage;
    integer block;
    integer distance;
    integer count;
    begin
      stage_block = 2;
      count = 0;
      for (block = 2; block <= LAY; block = block * 2) begin
        for (distance = block / 2; distance >= 1; distance = distance / 2) begin
          if (count == stage) begin
            stage_block = block;
          end
          count = count + 1;
        end
      end
    end
  endfunction

  function integer stage_dist;
    input integer stage;
    integer block;
    integer distance;
    integer count;
    begin
      stage_dist = 1;
      count = 0;
      for (block = 2; block <= LAY; block = block * 2) begin
        for (distance = block / 2; distance >= 1; distance = distance / 2) begin
          if (count == stage) begin
            stage_dist = distance;
          end
          count = count + 1;
        end
      end
    end
  endfunction

  // NORMS
  reg [NORM_W-1:0] norm[0:TEN*LAY-1];
  reg sort_start;
  reg [TEN_W-1:0] sort_tenant;

  always @(posedge clk or negedge rst_n) begin : norm_update
    integer ten;
    integer layer;
    if (!rst_n) begin
      for (ten = 0; ten < TEN; ten = ten + 1) begin
        for (layer = 0; layer < LAY; layer = layer + 1) begin
          norm[ten*LAY+layer] <= {NORM_W{1'b0}};
        end
      end
      sort_start  <= 1'b0;
      sort_tenant <= {TEN_W{1'b0}};
    end else begin
      for (ten = 0; ten < TEN; ten = ten + 1) begin
        for (layer = 0; layer < LAY; layer = layer + 1) begin
          if (job_start[ten]) begin
            norm[ten*LAY+layer] <= {NORM_W{1'b0}};
          end else if (group_add && group_tenant == ten[TEN_W-1:0]) begin
            norm[ten*LAY+layer] <= norm[ten*LAY+layer]
                + {{(NORM_W - DIAG_W) {1'b0}}, group_diag[layer*DIAG_W+:DIAG_W]};
          end
        end
      end
      sort_start  <= group_add && group_last;
      sort_tenant <= group_tenant;
    end
  end

  // SORTING NETWORK
  // Keys carry the inverted layer index so that equal norms rank the lower layer first.
  wire [LAY*KEY_W-1:0] key_bus[0:STAGES];
  wire [STAGES:0] key_v;
  wire [TEN_W-1:0] key_ten[0:STAGES];

  genvar layer_g;
  generate
    for (layer_g = 0; layer_g < LAY; layer_g = layer_g + 1) begin : g_key
      localparam [LAY_IDX_W-1:0] INDEX = layer_g;
      assign key_bus[0][layer_g*KEY_W+:KEY_W] = {norm[sort_tenant*LAY+layer_g], ~INDEX};
    end
  endgenerate

  assign key_v[0]   = sort_start;
  assign key_ten[0] = sort_tenant;

  genvar stage_g;
  generate
    for (stage_g = 0; stage_g < STAGES; stage_g = stage_g + 1) begin : g_stage
      localparam integer BLOCK = stage_block(stage_g);
      localparam integer DIST = stage_dist(stage_g);
      reg [LAY*KEY_W-1:0] keys_q;
      reg                 valid_q;
      reg [    TEN_W-1:0] ten_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= key_v[stage_g];
        end
      end

      // Blocks with the block bit clear sort descending, the others ascending.
      always @(posedge clk) begin : compare_exchange
        integer elem;
        integer partner;
        reg [KEY_W-1:0] own;
        reg [KEY_W-1:0] other;
        reg descend;
        for (elem = 0; elem < LAY; elem = elem + 1) begin
          partner = elem ^ DIST;
          own     = key_bus[stage_g][elem*KEY_W+:KEY_W];
          other   = key_bus[stage_g][partner*KEY_W+:KEY_W];
          descend = ((elem & BLOCK) == 0);
          if ((partner > elem) == descend) begin
            keys_q[elem*KEY_W+:KEY_W] <= (own > other) ? own : other;
          end else begin
            keys_q[elem*KEY_W+:KEY_W] <= (own > other) ? other : own;
          end
        end
        ten_q <= key_ten[stage_g];
      end

      assign key_bus[stage_g+1] = keys_q;
      assign key_v[stage_g+1]   = valid_q;
      assign key_ten[stage_g+1] = ten_q;
    end
  endgenerate

  // RANKING OUTPUT
  always @(posedge clk or negedge rst_n) begin : rank_out
    integer layer;
    if (!rst_n) begin
      gr_csr_rank_valid <= {TEN{1'b0}};
      gr_csr_rank       <= {(TEN * LAY * LAY_IDX_W) {1'b0}};
    end else begin
      gr_csr_rank_valid <= {TEN{1'b0}};
      if (key_v[STAGES]) begin
        gr_csr_rank_valid[key_ten[STAGES]] <= 1'b1;
        for (layer = 0; layer < LAY; layer = layer + 1) begin
          gr_csr_rank[(key_ten[STAGES]*LAY+layer)*LAY_IDX_W+:LAY_IDX_W] <= ~key_bus[STAGES][layer*KEY_W+:LAY_IDX_W];
        end
      end
    end
  end

endmodule
