// Two-port RAM wrapper, one read and one write port, as a behavioral array or asap7 register files.

module mtr_sram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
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
      // The smallest register file that holds the depth, tiled in depth and in width.
      localparam TILE_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
      localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
      localparam TILE_AW = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_AW = (AW > TILE_AW) ? AW - TILE_AW : 1;
      localparam ROW_W = COLS * TILE_WIDTH;

      wire [AW+TILE_AW-1:0] waddr_ext = {{TILE_AW{1'b0}}, waddr};
      wire [AW+TILE_AW-1:0] raddr_ext = {{TILE_AW{1'b0}}, raddr};
      wire [   TILE_AW-1:0] waddr_tile = waddr_ext[TILE_AW-1:0];
      wire [   TILE_AW-1:0] raddr_tile = raddr_ext[TILE_AW-1:0];
      wire [    ROW_AW-1:0] waddr_row = waddr_ext[TILE_AW+:ROW_AW];
      wire [    ROW_AW-1:0] raddr_row = raddr_ext[TILE_AW+:ROW_AW];
      wire [       ROW_W:0] wdata_row = {{(ROW_W - WIDTH + 1) {1'b0}}, wdata};
      wire [ROWS*ROW_W-1:0] macro_rdata;
      wire [     ROW_W-1:0] row_rdata                                            [0:ROWS-1];
      reg  [    ROW_AW-1:0] read_row_s1;  // row of the word on the macro outputs

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_AW-1:0] ROW = r;
        wire write_row = we && (waddr_row == ROW);
        wire read_row = re && (raddr_row == ROW);

        // Each row gets its own copy of the addresses, gated by its enables. Without a driver
        // per row one unbuffered address net loads every macro of a deep array (512 in the
        // antenna ring) and cannot be timed before placement.
        wire [TILE_AW-1:0] waddr_gated = waddr_tile & {TILE_AW{write_row}};
        wire [TILE_AW-1:0] raddr_gated = raddr_tile & {TILE_AW{read_row}};

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (TILE_DEPTH == 128) begin : g_rf128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (write_row),
                .ren_in   (read_row),
                .raddr_in (raddr_gated),
                .waddr_in (waddr_gated),
                .wdata_in (wdata_row[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(macro_rdata[(r*COLS+c)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 64) begin : g_rf64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (write_row),
                .ren_in   (read_row),
                .raddr_in (raddr_gated),
                .waddr_in (waddr_gated),
                .wdata_in (wdata_row[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(macro_rdata[(r*COLS+c)*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_rf32
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (write_row),
                .ren_in   (read_row),
                .raddr_in (raddr_gated),
                .waddr_in (waddr_gated),
                .wdata_in (wdata_row[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(macro_rdata[(r*COLS+c)*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end

        assign row_rdata[r] = macro_rdata[r*ROW_W+:ROW_W];
      end

      // READ ROW SELECT
      // A datapath register like the macro outputs it steers, so it has no reset.
      always @(posedge clk) begin
        if (re) begin
          read_row_s1 <= raddr_row;
        end
      end

      wire [ROW_W-1:0] read_word = row_rdata[read_row_s1];
      assign rdata = read_word[WIDTH-1:0];

    end else begin : g_array

      // BEHAVIORAL MODEL
      reg [WIDTH-1:0] mem      [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_s1;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // A read of the address written in the same cycle returns the old data.
      always @(posedge clk) begin
        if (re) begin
          rdata_s1 <= mem[raddr];
        end
      end

      assign rdata = rdata_s1;

    end
  endgenerate

endmodule
