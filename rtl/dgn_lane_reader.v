`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_reader #(
    parameter CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input wire [CHANNELS-1:0] dump_pending,
    input wire                tic_start,
    input wire [CHANNELS-1:0] tic_active,

    input  wire                                      read_next_busy,
    input  wire                                      write_next_valid,
    input  wire [                   `DGN_SLOT_W-1:0] write_next_channel,
    input  wire                                      command_go,
    input  wire [                   `DGN_SLOT_W-1:0] command_go_channel,
    output wire                                      tic_go,
    output wire [                   `DGN_SLOT_W-1:0] tic_go_channel,
    input  wire [`DGN_ROW_W-`DGN_ROW_CONFIG_END-1:0] rd_data,

    output wire                   dump_clear,
    output wire [`DGN_SLOT_W-1:0] dump_clear_channel,
    output reg                    bank_rd_en,
    input  wire [`DGN_BANK_W-1:0] bank_rd_data,

    output reg                          m_dump_valid,
    input  wire                         m_dump_ready,
    output reg  [      `DGN_SLOT_W-1:0] m_dump_channel,
    output wire [       `DGN_GEN_W-1:0] m_dump_generation,
    output wire                         m_dump_half,
    output wire [ `DGN_DUMP_SUMS_W-1:0] m_dump_sums,
    output wire                         m_dump_data_chip,
    output wire                         m_dump_pilot_chip,
    output wire [ `DGN_SEC_INDEX_W-1:0] m_dump_data_index,
    output wire [ `DGN_SEC_INDEX_W-1:0] m_dump_pilot_index,
    output wire [  `DGN_POSITION_W-1:0] m_dump_position,
    output wire [`DGN_PERIOD_LOW_W-1:0] m_dump_period,

    output reg                         m_tic_valid,
    input  wire                        m_tic_ready,
    output reg  [     `DGN_SLOT_W-1:0] m_tic_channel,
    output reg                         m_tic_active,
    output wire                        m_tic_last,
    output wire [     `DGN_CHIP_W-1:0] m_tic_chip,
    output wire [    `DGN_PHASE_W-1:0] m_tic_fraction,
    output wire [    `DGN_PHASE_W-1:0] m_tic_phase,
    output reg  [   `DGN_CYCLES_W-1:0] m_tic_cycles,
    output reg  [`DGN_SEC_INDEX_W-1:0] m_tic_data_index,
    output reg  [`DGN_SEC_INDEX_W-1:0] m_tic_pilot_index,
    output reg  [   `DGN_SYMBOL_W-1:0] m_tic_symbols,
    output reg  [      `DGN_GEN_W-1:0] m_tic_generation
);

  localparam SLOT_W = `DGN_SLOT_W;
  localparam INDEX_W = `DGN_SEC_INDEX_W;
  localparam integer LAST = CHANNELS - 1;
  localparam [SLOT_W-1:0] LAST_CHANNEL = LAST[SLOT_W-1:0];
  localparam [SLOT_W:0] CHANNEL_COUNT = CHANNELS[SLOT_W:0];
  localparam BASE = `DGN_ROW_CONFIG_END;

  // dump choice, in channel order from the one after the last served
  reg     [SLOT_W-1:0] dump_start_reg;
  reg                  dump_found;
  reg     [SLOT_W-1:0] dump_pick;
  integer              offset;
  reg     [  SLOT_W:0] candidate;

  always @* begin
    dump_found = 1'b0;
    dump_pick  = {SLOT_W{1'b0}};
    for (offset = CHANNELS - 1; offset >= 0; offset = offset - 1) begin
      candidate = {1'b0, dump_start_reg} + offset[SLOT_W:0];
      if (candidate >= CHANNEL_COUNT) candidate = candidate - CHANNEL_COUNT;
      if (dump_pending[candidate[SLOT_W-1:0]]) begin
        dump_found = 1'b1;
        dump_pick  = candidate[SLOT_W-1:0];
      end
    end
  end

  // bank reads, never on the bank that the pipeline can write in the next clock
  wire dump_row_free = !(write_next_valid && (write_next_channel == dump_pick));
  wire dump_go = dump_found && !m_dump_valid && !bank_rd_en && dump_row_free;

  assign dump_clear = dump_go;
  assign dump_clear_channel = dump_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_start_reg <= {SLOT_W{1'b0}};
      m_dump_channel <= {SLOT_W{1'b0}};
      bank_rd_en     <= 1'b0;
      m_dump_valid   <= 1'b0;
    end else begin
      bank_rd_en <= dump_go;
      if (dump_go) begin
        m_dump_channel <= dump_pick;
        dump_start_reg <= (dump_pick == LAST_CHANNEL) ? {SLOT_W{1'b0}} : dump_pick + 1'b1;
      end
      if (bank_rd_en) m_dump_valid <= 1'b1;
      else if (m_dump_ready) m_dump_valid <= 1'b0;
    end
  end

  // the bank's read data holds until the next read, which waits for the handshake
  assign m_dump_sums = bank_rd_data[`DGN_BANK_SUMS+:`DGN_DUMP_SUMS_W];
  assign m_dump_data_chip = bank_rd_data[`DGN_BANK_DATA_CHIP];
  assign m_dump_pilot_chip = bank_rd_data[`DGN_BANK_PILOT_CHIP];
  assign m_dump_data_index = bank_rd_data[`DGN_BANK_DATA_INDEX+:INDEX_W];
  assign m_dump_pilot_index = bank_rd_data[`DGN_BANK_PILOT_INDEX+:INDEX_W];
  assign m_dump_position = bank_rd_data[`DGN_BANK_POSITION+:`DGN_POSITION_W];
  assign m_dump_period = bank_rd_data[`DGN_BANK_PERIOD+:`DGN_PERIOD_LOW_W];
  assign m_dump_generation = bank_rd_data[`DGN_BANK_GENERATION+:`DGN_GEN_W];
  assign m_dump_half = bank_rd_data[`DGN_BANK_HALF];

  // tic walk over the spare read slots of the context rows, idle past the last channel
  localparam [SLOT_W:0] TIC_IDLE = CHANNEL_COUNT;

  reg [SLOT_W:0] tic_index_reg;
  reg tic_read_reg;
  reg tic_capture_reg;

  wire [SLOT_W-1:0] tic_channel = tic_index_reg[SLOT_W-1:0];
  wire tic_wanted = (tic_index_reg != TIC_IDLE) && !m_tic_valid && !tic_read_reg &&
      !tic_capture_reg;
  wire tic_row_free = !(write_next_valid && (write_next_channel == tic_channel)) &&
      !(command_go && (command_go_channel == tic_channel));

  assign tic_go = tic_wanted && tic_active[tic_channel] && !read_next_busy && tic_row_free;
  assign tic_go_channel = tic_channel;
  assign m_tic_last = (m_tic_channel == LAST_CHANNEL);

  wire tic_skip = tic_wanted && !tic_active[tic_channel];
  wire tic_load = tic_capture_reg || tic_skip;
  wire tic_taken = m_tic_valid && m_tic_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      tic_index_reg   <= TIC_IDLE;
      tic_read_reg    <= 1'b0;
      tic_capture_reg <= 1'b0;
      m_tic_valid     <= 1'b0;
      m_tic_channel   <= {SLOT_W{1'b0}};
      m_tic_active    <= 1'b0;
    end else begin
      tic_read_reg    <= tic_go;
      tic_capture_reg <= tic_read_reg;
      if (tic_start) tic_index_reg <= {(SLOT_W + 1) {1'b0}};
      else if (tic_taken) tic_index_reg <= tic_index_reg + 1'b1;
      if (tic_load) begin
        m_tic_valid   <= 1'b1;
        m_tic_channel <= tic_channel;
        m_tic_active  <= tic_capture_reg;
      end else if (tic_taken) begin
        m_tic_valid <= 1'b0;
      end
    end
  end

  // the row holds chip, fraction and phase inverted, and so do these registers
  reg [ `DGN_CHIP_W-1:0] tic_chip_n_reg;
  reg [`DGN_PHASE_W-1:0] tic_fraction_n_reg;
  reg [`DGN_PHASE_W-1:0] tic_phase_n_reg;

  assign m_tic_chip = ~tic_chip_n_reg;
  assign m_tic_fraction = ~tic_fraction_n_reg;
  assign m_tic_phase = ~tic_phase_n_reg;

  always @(posedge clk) begin
    if (tic_capture_reg) begin
      tic_chip_n_reg     <= rd_data[`DGN_ROW_TIC_CHIP-BASE+:`DGN_CHIP_W];
      tic_fraction_n_reg <= rd_data[`DGN_ROW_TIC_FRACTION-BASE+:`DGN_PHASE_W];
      tic_phase_n_reg    <= rd_data[`DGN_ROW_TIC_PHASE-BASE+:`DGN_PHASE_W];
      m_tic_cycles       <= rd_data[`DGN_ROW_TIC_CYCLES-BASE+:`DGN_CYCLES_W];
      m_tic_data_index   <= rd_data[`DGN_ROW_TIC_DATA_INDEX-BASE+:INDEX_W];
      m_tic_pilot_index  <= rd_data[`DGN_ROW_TIC_PILOT_INDEX-BASE+:INDEX_W];
      m_tic_symbols      <= rd_data[`DGN_ROW_TIC_SYMBOLS-BASE+:`DGN_SYMBOL_W];
      m_tic_generation   <= rd_data[`DGN_ROW_TIC_GENERATION-BASE+:`DGN_GEN_W];
    end else if (tic_skip) begin
      tic_chip_n_reg     <= {`DGN_CHIP_W{1'b1}};
      tic_fraction_n_reg <= {`DGN_PHASE_W{1'b1}};
      tic_phase_n_reg    <= {`DGN_PHASE_W{1'b1}};
      m_tic_cycles       <= {`DGN_CYCLES_W{1'b0}};
      m_tic_data_index   <= {INDEX_W{1'b0}};
      m_tic_pilot_index  <= {INDEX_W{1'b0}};
      m_tic_symbols      <= {`DGN_SYMBOL_W{1'b0}};
      m_tic_generation   <= {`DGN_GEN_W{1'b0}};
    end
  end

endmodule
