`include "dgn_defs.vh"

module dgn_out_fifo #(
    parameter DEPTH  = `DGN_OUT_FIFO_DEPTH,
    parameter ADDR_W = 10
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        write,
    input  wire [     `DGN_DATA_W-1:0] write_data,
    input  wire                        pop,
    output wire                        head_valid,
    output wire [     `DGN_DATA_W-1:0] head_data,
    output wire [`DGN_OUT_LEVEL_W-1:0] level,
    output wire [`DGN_OUT_LEVEL_W-1:0] room
);

  localparam [1:0] BUFFER_DEPTH = 2'd2;
  localparam COUNT_W = ADDR_W + 1;
  localparam BANK_W = 2;
  localparam BANKS = 1 << BANK_W;
  localparam ROW_W = ADDR_W - BANK_W;
  localparam BANK_DEPTH = DEPTH >> BANK_W;
  localparam [`DGN_OUT_LEVEL_W-1:0] CAPACITY = DEPTH;

  // memory side
  // pointers carry a wrap bit, so that a full memory differs from an empty one
  reg  [         COUNT_W-1:0] write_pointer_reg;
  reg  [         COUNT_W-1:0] write_pointer_next;
  reg  [         COUNT_W-1:0] read_pointer_reg;
  reg  [         COUNT_W-1:0] read_pointer_next;
  reg                         in_flight_reg;
  reg                         in_flight_next;
  reg  [          BANK_W-1:0] in_flight_bank_reg;
  wire [     `DGN_DATA_W-1:0] ram_read_data;

  // prefetch buffer, entry 0 is the head
  reg  [     `DGN_DATA_W-1:0] entry0_reg;
  reg  [     `DGN_DATA_W-1:0] entry0_next;
  reg  [     `DGN_DATA_W-1:0] entry1_reg;
  reg  [     `DGN_DATA_W-1:0] entry1_next;
  reg  [                 1:0] occupancy_reg;
  reg  [                 1:0] occupancy_next;

  reg  [`DGN_OUT_LEVEL_W-1:0] level_reg;
  reg  [`DGN_OUT_LEVEL_W-1:0] level_next;

  wire                        ram_empty;
  wire                        buffer_room;
  wire                        bypass;
  wire                        ram_write;
  wire                        ram_read;
  wire                        fill;
  wire [     `DGN_DATA_W-1:0] fill_data;
  wire [                 1:0] occupancy_after_pop;

  assign ram_empty = write_pointer_reg == read_pointer_reg;
  assign occupancy_after_pop = occupancy_reg - {1'b0, pop};
  assign buffer_room = (occupancy_after_pop + {1'b0, in_flight_reg}) < BUFFER_DEPTH;

  // a write skips the memory while nothing older is stored there or in flight
  assign bypass = write && ram_empty && !in_flight_reg && (occupancy_after_pop < BUFFER_DEPTH);
  assign ram_write = write && !bypass;

  // a write always has its bank, a prefetch waits a clock when it meets one
  wire [BANK_W-1:0] write_bank = write_pointer_reg[BANK_W-1:0];
  wire [BANK_W-1:0] read_bank = read_pointer_reg[BANK_W-1:0];
  wire              bank_busy = ram_write && (write_bank == read_bank);

  assign ram_read = !ram_empty && buffer_room && !bank_busy;

  assign fill = bypass || in_flight_reg;
  assign fill_data = in_flight_reg ? ram_read_data : write_data;

  // word n sits in bank n mod 4
  wire [`DGN_DATA_W-1:0] bank_data[0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_write = ram_write && (write_bank == bank);
      wire bank_read = ram_read && (read_bank == bank);

      dgn_ram_1p #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (`DGN_DATA_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk(clk),
          .en(bank_write || bank_read),
          .we(bank_write),
          .addr (bank_write ? write_pointer_reg[ADDR_W-1:BANK_W] : read_pointer_reg[ADDR_W-1:BANK_W]),
          .wdata(write_data),
          .rdata(bank_data[bank])
      );
    end
  endgenerate

  assign ram_read_data = bank_data[in_flight_bank_reg];

  // pointers and counts
  always @(*) begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    in_flight_next     = ram_read;
    level_next         = level_reg;

    if (ram_write) begin
      write_pointer_next = write_pointer_reg + 1'b1;
    end

    if (ram_read) begin
      read_pointer_next = read_pointer_reg + 1'b1;
    end

    case ({
      write, pop
    })
      2'b10: begin
        level_next = level_reg + 1'b1;
      end
      2'b01: begin
        level_next = level_reg - 1'b1;
      end
      default: ;
    endcase
  end

  // prefetch buffer
  always @(*) begin
    entry0_next    = entry0_reg;
    entry1_next    = entry1_reg;
    occupancy_next = occupancy_after_pop + {1'b0, fill};

    if (pop) begin
      entry0_next = entry1_reg;
    end

    if (fill) begin
      if (occupancy_after_pop == 2'd0) begin
        entry0_next = fill_data;
      end else begin
        entry1_next = fill_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {COUNT_W{1'b0}};
      read_pointer_reg  <= {COUNT_W{1'b0}};
      in_flight_reg     <= 1'b0;
      occupancy_reg     <= 2'd0;
      level_reg         <= {`DGN_OUT_LEVEL_W{1'b0}};
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      in_flight_reg     <= in_flight_next;
      occupancy_reg     <= occupancy_next;
      level_reg         <= level_next;
    end
  end

  // buffer data needs no reset, occupancy says which entries hold words
  always @(posedge clk) begin
    entry0_reg         <= entry0_next;
    entry1_reg         <= entry1_next;
    in_flight_bank_reg <= read_bank;
  end

  assign head_valid = occupancy_reg != 2'd0;
  assign head_data  = entry0_reg;
  assign level      = level_reg;
  assign room       = CAPACITY - level_reg;

endmodule
