module dgn_ram_1p #(
    parameter DEPTH  = 8,
    parameter WIDTH  = 32,
    parameter ADDR_W = 3
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam FLOP_LIMIT = 4096;

  // single-port tiles
  localparam TILE_2048X39 = 0;
  localparam TILE_256X256 = 1;
  localparam TILE_64X256 = 2;
  localparam TILE_256X34 = 3;
  localparam TILE_256X32 = 4;
  localparam TILE_128X64 = 5;
  localparam TILE_64X28 = 6;
  localparam TILE_64X25 = 7;
  localparam TILE_KINDS = 9;

  function integer tile_depth;
    input integer kind;
    begin
      case (kind)
        TILE_2048X39: tile_depth = 2048;
        TILE_256X256: tile_depth = 256;
        TILE_64X256: tile_depth = 64;
        TILE_256X34: tile_depth = 256;
        TILE_256X32: tile_depth = 256;
        TILE_128X64: tile_depth = 128;
        TILE_64X28: tile_depth = 64;
        TILE_64X25: tile_depth = 64;
        default: tile_depth = 64;
      endcase
    end
  endfunction

  function integer tile_width;
    input integer kind;
    begin
      case (kind)
        TILE_2048X39: tile_width = 39;
        TILE_256X256: tile_width = 256;
        TILE_64X256: tile_width = 256;
        TILE_256X34: tile_width = 34;
        TILE_256X32: tile_width = 32;
        TILE_128X64: tile_width = 64;
        TILE_64X28: tile_width = 28;
        TILE_64X25: tile_width = 25;
        default: tile_width = 21;
      endcase
    end
  endfunction

  function integer tile_address_width;
    input integer kind;
    begin
      case (kind)
        TILE_2048X39: tile_address_width = 11;
        TILE_256X256: tile_address_width = 8;
        TILE_64X256: tile_address_width = 6;
        TILE_256X34: tile_address_width = 8;
        TILE_256X32: tile_address_width = 8;
        TILE_128X64: tile_address_width = 7;
        TILE_64X28: tile_address_width = 6;
        TILE_64X25: tile_address_width = 6;
        default: tile_address_width = 6;
      endcase
    end
  endfunction

  // cell areas in hundredths of a square micron, from the ASAP7 platform's
  // fakeram7 Liberty files
  function integer tile_area;
    input integer kind;
    begin
      case (kind)
        TILE_2048X39: tile_area = 335386;
        TILE_256X256: tile_area = 275188;
        TILE_64X256: tile_area = 151741;
        TILE_256X34: tile_area = 36548;
        TILE_256X32: tile_area = 34399;
        TILE_128X64: tile_area = 34399;
        TILE_64X28: tile_area = 7525;
        TILE_64X25: tile_area = 6719;
        default: tile_area = 5644;
      endcase
    end
  endfunction

  `include "dgn_ram_tiles.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] read_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) memory[addr] <= wdata;
          else read_reg <= memory[addr];
        end
      end

      assign rdata = read_reg;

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

      wire [FULL_ADDR_W-1:0] address = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
      wire [UPPER_W-1:0] row_select = address[FULL_ADDR_W-1:TILE_ADDR_W];
      wire [PADDED_WIDTH-1:0] padded_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};
      wire [PADDED_WIDTH-1:0] row_data[0:(1 << ROW_W)-1];

      // the output mux follows the row of the last read, a single row needs none
      if (ROWS == 1) begin : g_one_row
        assign rdata = row_data[0][WIDTH-1:0];
      end else begin : g_row_mux
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (en && !we) read_row_reg <= row_select[ROW_W-1:0];
        end

        assign rdata = row_data[read_row_reg][WIDTH-1:0];
      end

      genvar row;
      genvar column;

      // rows past the last tile read as zero, so the mux has no index past its end
      for (row = ROWS; row < (1 << ROW_W); row = row + 1) begin : g_spare
        assign row_data[row] = {PADDED_WIDTH{1'b0}};
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_enable = en && (row_select == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [TILE_WIDTH-1:0] tile_rdata;
          wire [TILE_WIDTH-1:0] tile_wdata = padded_data[column*TILE_WIDTH+:TILE_WIDTH];

          assign row_data[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

          if (TILE == TILE_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE == TILE_256X256) begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE == TILE_64X256) begin : g_64x256
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE == TILE_256X34) begin : g_256x34
            fakeram7_256x34 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE == TILE_256X32) begin : g_256x32
            fakeram7_256x32 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE == TILE_128X64) begin : g_128x64
            fakeram7_128x64 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE == TILE_64X28) begin : g_64x28
            fakeram7_64x28 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (TILE == TILE_64X25) begin : g_64x25
            fakeram7_64x25 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_64x21
            fakeram7_64x21 u_tile (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(address[TILE_ADDR_W-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        end
      end
    end
  endgenerate

endmodule
