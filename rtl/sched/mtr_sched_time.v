// Slot, symbol and elapsed-cycle counters driven by the strobes.

module mtr_sched_time #(
    parameter ANT   = 64,
    parameter LAY   = 16,
    parameter TEN   = 4,
    parameter IDX_W = 12,
    parameter EL_W  = 17,
    parameter SPAN  = 8,
    parameter SYMS  = 14  // symbol strobes per slot
) (
    clk,
    rst_n,
    sym_stb,
    slot_stb,
    time_slot,
    time_sym,
    time_idx,
    time_cyc,
    time_elapsed
);

  // Each module reads only some of the shared sizes and codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "mtr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire sym_stb;
  input wire slot_stb;
  output reg [SLOT_W-1:0] time_slot;
  output reg [SYM_W-1:0] time_sym;
  output reg [IDX_W-1:0] time_idx;
  output reg [EL_W-1:0] time_cyc;
  output wire [SPAN*EL_W-1:0] time_elapsed;

  localparam SPAN_W = $clog2(SPAN);
  localparam [EL_W-1:0] EL_MAX = {EL_W{1'b1}};
  localparam [SYM_W-1:0] SYM_LAST = SYMS - 1;

  reg     [  EL_W-1:0] elapsed                                       [0:SPAN-1];
  wire    [SPAN_W-1:0] next_slot_index = time_idx[SPAN_W-1:0] + 1'b1;

  integer              i;

  // SLOT AND SYMBOL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_slot <= {SLOT_W{1'b1}};
      time_sym  <= SYM_LAST;
      time_idx  <= {IDX_W{1'b0}};
    end else begin
      if (slot_stb) begin
        time_slot <= time_slot + 1'b1;
        time_sym  <= {SYM_W{1'b0}};
      end else if (sym_stb && (time_sym != {SYM_W{1'b1}})) begin
        time_sym <= time_sym + 1'b1;
      end
      if (sym_stb) begin
        time_idx <= time_idx + 1'b1;
      end
    end
  end

  // CYCLES SINCE THE STROBES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_cyc <= EL_MAX;
      for (i = 0; i < SPAN; i = i + 1) begin
        elapsed[i] <= EL_MAX;
      end
    end else begin
      if (sym_stb) begin
        time_cyc <= {{(EL_W - 1) {1'b0}}, 1'b1};
      end else if (time_cyc != EL_MAX) begin
        time_cyc <= time_cyc + 1'b1;
      end
      for (i = 0; i < SPAN; i = i + 1) begin
        if (sym_stb && (next_slot_index == i[SPAN_W-1:0])) begin
          elapsed[i] <= {{(EL_W - 1) {1'b0}}, 1'b1};
        end else if (elapsed[i] != EL_MAX) begin
          elapsed[i] <= elapsed[i] + 1'b1;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SPAN; g = g + 1) begin : g_flat
      assign time_elapsed[g*EL_W+:EL_W] = elapsed[g];
    end
  endgenerate

endmodule
