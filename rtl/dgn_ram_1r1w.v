module dgn_ram_1r1w #(
    parameter DEPTH  = 8,
    parameter WIDTH  = 32,
    parameter ADDR_W = 3,
    // 1 maps even a small array to macros, where its ports would make flops costly
    parameter MACROS = 0
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask
);

  localparam FLOP_LIMIT = 4096;

  // register file tiles; fakeregfile_128x64 is left out because the router
  // finds no legal access to its pins beside the macro's own power stripes
  localparam TILE_64X64 = 0;
  localparam TILE_32X46 = 1;
  localparam TILE_KINDS = 2;

  function integer tile_depth;
    input integer kind;
    begin
      case (kind)
        TILE_64X64:  tile_depth = 64;
        default:     tile_depth = 32;
      endcase
    end
  endfunction

  function integer tile_width;
    input integer kind;
    begin
      case (kind)
        TILE_32X46: tile_width = 46;
        default:    tile_width = 64;
      endcase
    end
  endfunction

  function integer tile_address_width;
    input integer kind;
    begin
      case (kind)
        TILE_64X64:  tile_address_width = 6;
        default:     tile_address_width = 5;
      endcase
    end
  endfunction

  // cell areas in hundredths of a square micron, from the ASAP7 platform's
  // fakeregfile Liberty files
  function integer tile_area;
    input integer kind;
    begin
      case (kind)
        TILE_64X64:  tile_area = 22932;
        default:     tile_area = 8241;
      endcase
    end
  endfunction

  `include "dgn_ram_tiles.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT && MACROS == 0) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] read_reg;

      always @(posedge clk) begin
        if (wr_en) memory[wr_addr] <= (memory[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        if (rd_en) read_reg <= memory[rd_addr];
      end

      assign rd_data = read_reg;

    end else begin : g_macros
      localparam TILE = best_tile(0);
      localparam TILE_DEPTH = tile_depth(TILE);
      localparam TILE_WIDTH = tile_width(TILE);
      localparam TILE_ADDR_W = tile_address_width(TILE);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam PADDED_WIDTH = COLUMNS * TILE_WIDTH;
      localparam ROW_W = bits_for(ROWS);
      localparam FULL_ADDR_W = ADDR_W > TILE_ADDR_W + ROW_W ? ADDR_W : TILE_ADDR_W + ROW_W;
      localparam UPPER_W = FULL_ADDR_W - TILE_ADDR_W;

      wire [FULL_ADDR_W-1:0] read_address = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      wire [FULL_ADDR_W-1:0] write_address = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      wire [UPPER_W-1:0] read_row = read_address[FULL_ADDR_W-1:TILE_ADDR_W];
      wire [UPPER_W-1:0] write_row = write_address[FULL_ADDR_W-1:TILE_ADDR_W];
      wire [PADDED_WIDTH-1:0] padded_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};
      wire [PADDED_WIDTH-1:0] padded_mask = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_mask};
      wire [PADDED_WIDTH-1:0] row_data[0:(1 << ROW_W)-1];

      // the output mux follows the row of the last read, a single row needs none
      if (ROWS == 1) begin : g_one_row
        assign rd_data = row_data[0][WIDTH-1:0];
      end else begin : g_row_mux
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (rd_en) read_row_reg <= read_row[ROW_W-1:0];
        end

        assign rd_data = row_data[read_row_reg][WIDTH-1:0];
      end

      genvar row;
      genvar column;

      // rows past the last tile read as zero, so the mux has no index past its end
      for (row = ROWS; row < (1 << ROW_W); row = row + 1) begin : g_spare
        assign row_data[row] = {PADDED_WIDTH{1'b0}};
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire read_enable = rd_en && (read_row == row);
        wire write_enable = wr_en && (write_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [TILE_WIDTH-1:0] tile_rdata;
          wire [TILE_WIDTH-1:0] tile_wdata = padded_data[column*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_wmask = padded_mask[column*TILE_WIDTH+:TILE_WIDTH];

          assign row_data[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

          if (TILE == TILE_64X64) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (read_address[TILE_ADDR_W-1:0]),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (write_address[TILE_ADDR_W-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (read_address[TILE_ADDR_W-1:0]),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (write_address[TILE_ADDR_W-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
        end
      end
    end
  endgenerate

endmodule
