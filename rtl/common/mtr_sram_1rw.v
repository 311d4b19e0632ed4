// Single-port RAM wrapper, as a behavioral array or asap7 fakeram macros.

module mtr_sram_1rw #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam AW = $clog2(DEPTH);

  // Synthesis defines MTR_SRAM_MACROS, and arrays over 4,096 bits are then built from macros.
`ifdef MTR_SRAM_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      // TILING
      // Words of 256 bits or more use the 256-bit macros (256 deep, or 64 deep for shallow
      // arrays), narrower words the 128 x 64 macro.
      localparam TILE_WIDTH = (WIDTH >= 256) ? 256 : 64;
      localparam TILE_DEPTH = (TILE_WIDTH == 64) ? 128 : (DEPTH > 64) ? 256 : 64;
      localparam TILE_AW = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_AW = (AW > TILE_AW) ? AW - TILE_AW : 1;
      localparam ROW_W = COLS * TILE_WIDTH;

      wire [AW+TILE_AW-1:0] addr_ext = {{TILE_AW{1'b0}}, addr};
      wire [   TILE_AW-1:0] addr_tile = addr_ext[TILE_AW-1:0];
      wire [    ROW_AW-1:0] addr_row = addr_ext[TILE_AW+:ROW_AW];
      wire [       ROW_W:0] wdata_row = {{(ROW_W - WIDTH + 1) {1'b0}}, wdata};
      wire [ROWS*ROW_W-1:0] macro_rdata;
      wire [     ROW_W-1:0] row_rdata                                            [0:ROWS-1];
      reg  [    ROW_AW-1:0] read_row_s1;  // row of the word on the macro outputs

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_AW-1:0] ROW = r;
        wire enable_row = ce && (addr_row == ROW);

        // A gated address per row keeps the fan-out of each address net to one row of macros.
        wire [TILE_AW-1:0] addr_gated = addr_tile & {TILE_AW{enable_row}};

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (TILE_WIDTH == 64) begin : g_ram128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (enable_row),
                .we_in  (we),
                .addr_in(addr_gated),
                .wd_in  (wdata_row[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (macro_rdata[(r*COLS+c)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 256) begin : g_ram256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (enable_row),
                .we_in  (we),
                .addr_in(addr_gated),
                .wd_in  (wdata_row[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (macro_rdata[(r*COLS+c)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_ram64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (enable_row),
                .we_in  (we),
                .addr_in(addr_gated),
                .wd_in  (wdata_row[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (macro_rdata[(r*COLS+c)*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end

        assign row_rdata[r] = macro_rdata[r*ROW_W+:ROW_W];
      end

      // READ ROW SELECT
      // A datapath register like the macro outputs it steers, so it has no reset.
      always @(posedge clk) begin
        if (ce && !we) begin
          read_row_s1 <= addr_row;
        end
      end

      wire [ROW_W-1:0] read_word = row_rdata[read_row_s1];
      assign rdata = read_word[WIDTH-1:0];

    end else begin : g_array

      // BEHAVIORAL MODEL
      reg [WIDTH-1:0] mem      [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_s1;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_s1 <= mem[addr];
          end
        end
      end

      assign rdata = rdata_s1;

    end
  endgenerate

endmodule
