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

    input  wire                                      read_busy,
    input  wire                                      write_valid,
    input  wire [                   `DGN_SLOT_W-1:0] write_channel,
    output wire                                      rd_en,
    output wire [                   `DGN_SLOT_W-1:0] rd_channel,
    input  wire [`DGN_ROW_W-`DGN_ROW_CONFIG_END-1:0] rd_data,

    output wire                   dump_clear,
    output wire [`DGN_SLOT_W-1:0] dump_clear_channel,

    output reg                          m_dump_valid,
    input  wire                         m_dump_ready,
    output reg  [      `DGN_SLOT_W-1:0] m_dump_channel,
    output reg  [       `DGN_GEN_W-1:0] m_dump_generation,
    output reg                          m_dump_half,
    output reg  [ `DGN_DUMP_SUMS_W-1:0] m_dump_sums,
    output reg                          m_dump_data_chip,
    output reg                          m_dump_pilot_chip,
    output reg  [ `DGN_SEC_INDEX_W-1:0] m_dump_data_index,
    output reg  [ `DGN_SEC_INDEX_W-1:0] m_dump_pilot_index,
    output reg  [  `DGN_POSITION_W-1:0] m_dump_position,
    output reg  [`DGN_PERIOD_LOW_W-1:0] m_dump_period,

    output reg                         m_tic_valid,
    input  wire                        m_tic_ready,
    output reg  [     `DGN_SLOT_W-1:0] m_tic_channel,
    output reg                         m_tic_active,
    output wire                        m_tic_last,
    output reg  [     `DGN_CHIP_W-1:0] m_tic_chip,
    output reg  [    `DGN_PHASE_W-1:0] m_tic_fraction,
    output reg  [    `DGN_PHASE_W-1:0] m_tic_phase,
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

  // tic walk
  reg               tic_busy_reg;
  reg  [SLOT_W-1:0] tic_index_reg;
  reg               tic_capture_reg;
  reg               dump_capture_reg;
  reg  [SLOT_W-1:0] dump_capture_channel_reg;
  reg               tic_first_reg;

  wire              tic_wanted = tic_busy_reg && !m_tic_valid && !tic_capture_reg;
  wire              tic_needs_read = tic_wanted && tic_active[tic_index_reg];
  wire              dump_wanted = dump_found && !m_dump_valid && !dump_capture_reg;

  // read port arbitration, alternating when both wait
  wire              read_free = !read_busy;
  wire              tic_row_free = !(write_valid && (write_channel == tic_index_reg));
  wire              dump_row_free = !(write_valid && (write_channel == dump_pick));
  wire              tic_can = tic_needs_read && read_free && tic_row_free;
  wire              dump_can = dump_wanted && read_free && dump_row_free;
  wire              tic_go = tic_can && (!dump_can || tic_first_reg);
  wire              dump_go = dump_can && !tic_go;

  assign rd_en = tic_go || dump_go;
  assign rd_channel = tic_go ? tic_index_reg : dump_pick;
  assign dump_clear = dump_go;
  assign dump_clear_channel = dump_pick;

  assign m_tic_last = (m_tic_channel == LAST_CHANNEL);

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_start_reg           <= {SLOT_W{1'b0}};
      dump_capture_reg         <= 1'b0;
      dump_capture_channel_reg <= {SLOT_W{1'b0}};
      tic_first_reg            <= 1'b0;
    end else begin
      dump_capture_reg <= dump_go;
      if (dump_go) begin
        dump_capture_channel_reg <= dump_pick;
        dump_start_reg           <= (dump_pick == LAST_CHANNEL) ? {SLOT_W{1'b0}} : dump_pick + 1'b1;
      end
      if (tic_go) tic_first_reg <= 1'b0;
      else if (dump_go) tic_first_reg <= 1'b1;
    end
  end

  // dump output
  always @(posedge clk) begin
    if (!rst_n) begin
      m_dump_valid <= 1'b0;
    end else if (dump_capture_reg) begin
      m_dump_valid <= 1'b1;
    end else if (m_dump_ready) begin
      m_dump_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dump_capture_reg) begin
      m_dump_channel     <= dump_capture_channel_reg;
      m_dump_generation  <= rd_data[`DGN_ROW_DUMP_GENERATION-BASE+:`DGN_GEN_W];
      m_dump_half        <= rd_data[`DGN_ROW_DUMP_HALF-BASE];
      m_dump_sums        <= rd_data[`DGN_ROW_DUMP_SUMS-BASE+:`DGN_DUMP_SUMS_W];
      m_dump_data_chip   <= rd_data[`DGN_ROW_DUMP_DATA_CHIP-BASE];
      m_dump_pilot_chip  <= rd_data[`DGN_ROW_DUMP_PILOT_CHIP-BASE];
      m_dump_data_index  <= rd_data[`DGN_ROW_DUMP_DATA_INDEX-BASE+:INDEX_W];
      m_dump_pilot_index <= rd_data[`DGN_ROW_DUMP_PILOT_INDEX-BASE+:INDEX_W];
      m_dump_position    <= rd_data[`DGN_ROW_DUMP_POSITION-BASE+:`DGN_POSITION_W];
      m_dump_period      <= rd_data[`DGN_ROW_DUMP_PERIOD-BASE+:`DGN_PERIOD_LOW_W];
    end
  end

  // tic output
  wire tic_skip = tic_wanted && !tic_active[tic_index_reg];
  wire tic_load = tic_capture_reg || tic_skip;
  wire tic_taken = m_tic_valid && m_tic_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      tic_busy_reg    <= 1'b0;
      tic_index_reg   <= {SLOT_W{1'b0}};
      tic_capture_reg <= 1'b0;
      m_tic_valid     <= 1'b0;
      m_tic_channel   <= {SLOT_W{1'b0}};
      m_tic_active    <= 1'b0;
    end else begin
      tic_capture_reg <= tic_go;
      if (tic_start) begin
        tic_busy_reg  <= 1'b1;
        tic_index_reg <= {SLOT_W{1'b0}};
      end else if (tic_taken) begin
        if (m_tic_last) tic_busy_reg <= 1'b0;
        else tic_index_reg <= tic_index_reg + 1'b1;
      end
      if (tic_load) begin
        m_tic_valid   <= 1'b1;
        m_tic_channel <= tic_index_reg;
        m_tic_active  <= tic_capture_reg;
      end else if (tic_taken) begin
        m_tic_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tic_capture_reg) begin
      m_tic_chip        <= rd_data[`DGN_ROW_TIC_CHIP-BASE+:`DGN_CHIP_W];
      m_tic_fraction    <= rd_data[`DGN_ROW_TIC_FRACTION-BASE+:`DGN_PHASE_W];
      m_tic_phase       <= rd_data[`DGN_ROW_TIC_PHASE-BASE+:`DGN_PHASE_W];
      m_tic_cycles      <= rd_data[`DGN_ROW_TIC_CYCLES-BASE+:`DGN_CYCLES_W];
      m_tic_data_index  <= rd_data[`DGN_ROW_TIC_DATA_INDEX-BASE+:INDEX_W];
      m_tic_pilot_index <= rd_data[`DGN_ROW_TIC_PILOT_INDEX-BASE+:INDEX_W];
      m_tic_symbols     <= rd_data[`DGN_ROW_TIC_SYMBOLS-BASE+:`DGN_SYMBOL_W];
      m_tic_generation  <= rd_data[`DGN_ROW_TIC_GENERATION-BASE+:`DGN_GEN_W];
    end else if (tic_skip) begin
      m_tic_chip        <= {`DGN_CHIP_W{1'b0}};
      m_tic_fraction    <= {`DGN_PHASE_W{1'b0}};
      m_tic_phase       <= {`DGN_PHASE_W{1'b0}};
      m_tic_cycles      <= {`DGN_CYCLES_W{1'b0}};
      m_tic_data_index  <= {INDEX_W{1'b0}};
      m_tic_pilot_index <= {INDEX_W{1'b0}};
      m_tic_symbols     <= {`DGN_SYMBOL_W{1'b0}};
      m_tic_generation  <= {`DGN_GEN_W{1'b0}};
    end
  end

endmodule
