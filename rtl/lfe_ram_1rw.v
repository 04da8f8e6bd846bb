// Single-port RAM, flops up to 4,096 bits and tiled fakeram macros above.
module lfe_ram_1rw #(
    parameter            DEPTH  = 64,
    parameter            WIDTH  = 32,
    parameter [8*24-1:0] MACRO  = "",            // fakeram shape, used above 4,096 bits
    parameter            ADDR_W = $clog2(DEPTH)  // derived from DEPTH
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // SHAPES
  localparam FLOP_MAX_BITS = 4096;
  localparam IS_256X256 = (MACRO == "fakeram7_256x256");
  localparam IS_256X34 = (MACRO == "fakeram7_256x34");
  localparam IS_512X8 = (MACRO == "fakeram_512x8");
  localparam IS_64X256 = (MACRO == "fakeram7_64x256");
  localparam IS_MACRO = IS_256X256 || IS_256X34 || IS_512X8 || IS_64X256;
  localparam MACRO_DEPTH = IS_256X256 ? 256 :
                           IS_256X34  ? 256 :
                           IS_512X8   ? 512 :
                           IS_64X256  ? 64  : 1;
  localparam MACRO_WIDTH = IS_256X256 ? 256 :
                           IS_256X34  ? 34  :
                           IS_512X8   ? 8   :
                           IS_64X256  ? 256 : 1;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = DEPTH / MACRO_DEPTH;
  localparam COLS = WIDTH / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else if (!IS_MACRO || (DEPTH % MACRO_DEPTH != 0) ||
                 (WIDTH % MACRO_WIDTH != 0)) begin : g_no_tiling

      $error("lfe_ram_1rw: %0d x %0d bits do not tile onto macro '%0s'", DEPTH, WIDTH, MACRO);

    end else begin : g_macro

      // ROW SELECT
      // Row select values past the last row read zero, so the output select stays in range.
      localparam ROW_SPAN = (ROWS > 1) ? (1 << ROW_W) : 1;

      wire [ROW_SPAN*WIDTH-1:0] row_rdata;
      wire [         ROW_W-1:0] row_addr;

      if (ROWS > 1) begin : g_rows
        reg [ROW_W-1:0] row_read_reg;

        assign row_addr = addr[ADDR_W-1:MACRO_ADDR_W];

        // The read row is kept so that rdata holds until the next read, as a macro does.
        always @(posedge clk) begin
          if (ce && !we) begin
            row_read_reg <= row_addr;
          end
        end

        assign rdata = row_rdata[row_read_reg*WIDTH+:WIDTH];
      end else begin : g_one_row
        assign row_addr = {ROW_W{1'b0}};
        assign rdata = row_rdata;
      end

      if (ROW_SPAN > ROWS) begin : g_row_pad
        assign row_rdata[ROW_SPAN*WIDTH-1:ROWS*WIDTH] = {((ROW_SPAN - ROWS) * WIDTH) {1'b0}};
      end

      // TILES
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_ce = ce && (row_addr == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (IS_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(addr[MACRO_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (IS_256X34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(addr[MACRO_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (IS_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(addr[MACRO_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(addr[MACRO_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end

          assign row_rdata[row*WIDTH+col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

    end
  endgenerate

endmodule
