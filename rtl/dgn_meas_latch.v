`include "dgn_defs.vh"

module dgn_meas_latch #(
    parameter LANES = `DGN_LANES
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              s_frame_valid,
    input  wire                              s_frame_tic,
    input  wire [       `DGN_POSITION_W-1:0] s_frame_position,
    input  wire [     `DGN_PERIOD_LOW_W-1:0] s_frame_period,
    output wire                              tic_block,
    input  wire [                 LANES-1:0] s_tic_valid,
    output wire [                 LANES-1:0] s_tic_ready,
    input  wire [     LANES*`DGN_SLOT_W-1:0] s_tic_channel,
    input  wire [                 LANES-1:0] s_tic_active,
    input  wire [                 LANES-1:0] s_tic_last,
    input  wire [     LANES*`DGN_CHIP_W-1:0] s_tic_chip,
    input  wire [    LANES*`DGN_PHASE_W-1:0] s_tic_fraction,
    input  wire [    LANES*`DGN_PHASE_W-1:0] s_tic_phase,
    input  wire [   LANES*`DGN_CYCLES_W-1:0] s_tic_cycles,
    input  wire [LANES*`DGN_SEC_INDEX_W-1:0] s_tic_data_index,
    input  wire [LANES*`DGN_SEC_INDEX_W-1:0] s_tic_pilot_index,
    input  wire [   LANES*`DGN_SYMBOL_W-1:0] s_tic_symbols,
    input  wire [      LANES*`DGN_GEN_W-1:0] s_tic_generation,
    output wire                              m_rec_valid,
    input  wire                              m_rec_ready,
    output reg  [           `DGN_DATA_W-1:0] m_rec_data,
    output wire                              m_rec_last,
    output wire                              tic_latched
);

  localparam LANE_W = `DGN_CHANNEL_W - `DGN_SLOT_W;
  localparam [LANE_W-1:0] FINAL_LANE = LANES[LANE_W-1:0] - 1'b1;
  localparam WORD_W = 3;
  localparam [6:0] OBSERVABLES_LENGTH = `DGN_LENGTH_OBSERVABLES;
  localparam [WORD_W-1:0] FINAL_WORD = OBSERVABLES_LENGTH[WORD_W-1:0];
  localparam SOURCE_W = 5;

  reg                             reading_reg;
  reg                             reading_next;
  reg     [           LANE_W-1:0] lane_reg;
  reg     [           LANE_W-1:0] lane_next;
  reg     [           WORD_W-1:0] word_reg;
  reg     [           WORD_W-1:0] word_next;
  reg     [  `DGN_POSITION_W-1:0] position_reg;
  reg     [  `DGN_POSITION_W-1:0] position_next;
  reg     [`DGN_PERIOD_LOW_W-1:0] period_reg;
  reg     [`DGN_PERIOD_LOW_W-1:0] period_next;
  reg                             skip_reg;
  wire                            skip_next;

  // item of the lane being read
  wire                            item_valid;
  wire                            item_active;
  wire                            item_last;
  reg     [      `DGN_SLOT_W-1:0] item_slot;
  reg     [      `DGN_CHIP_W-1:0] item_chip;
  reg     [     `DGN_PHASE_W-1:0] item_fraction;
  reg     [     `DGN_PHASE_W-1:0] item_phase;
  reg     [    `DGN_CYCLES_W-1:0] item_cycles;
  reg     [ `DGN_SEC_INDEX_W-1:0] item_data_index;
  reg     [ `DGN_SEC_INDEX_W-1:0] item_pilot_index;
  reg     [    `DGN_SYMBOL_W-1:0] item_symbols;
  reg     [       `DGN_GEN_W-1:0] item_generation;
  wire    [         SOURCE_W-1:0] item_source;

  wire    [            LANES-1:0] lane_selected;
  wire                            tic_start;
  wire                            item_take;
  wire                            item_done;
  wire                            readout_done;

  integer                         index;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE_INDEX = lane;
      assign lane_selected[lane] = lane_reg == LANE_INDEX;
    end
  endgenerate

  always @(*) begin
    item_slot        = {`DGN_SLOT_W{1'b0}};
    item_chip        = {`DGN_CHIP_W{1'b0}};
    item_fraction    = {`DGN_PHASE_W{1'b0}};
    item_phase       = {`DGN_PHASE_W{1'b0}};
    item_cycles      = {`DGN_CYCLES_W{1'b0}};
    item_data_index  = {`DGN_SEC_INDEX_W{1'b0}};
    item_pilot_index = {`DGN_SEC_INDEX_W{1'b0}};
    item_symbols     = {`DGN_SYMBOL_W{1'b0}};
    item_generation  = {`DGN_GEN_W{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      if (lane_selected[index]) begin
        item_slot        = s_tic_channel[index*`DGN_SLOT_W+:`DGN_SLOT_W];
        item_chip        = s_tic_chip[index*`DGN_CHIP_W+:`DGN_CHIP_W];
        item_fraction    = s_tic_fraction[index*`DGN_PHASE_W+:`DGN_PHASE_W];
        item_phase       = s_tic_phase[index*`DGN_PHASE_W+:`DGN_PHASE_W];
        item_cycles      = s_tic_cycles[index*`DGN_CYCLES_W+:`DGN_CYCLES_W];
        item_data_index  = s_tic_data_index[index*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W];
        item_pilot_index = s_tic_pilot_index[index*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W];
        item_symbols     = s_tic_symbols[index*`DGN_SYMBOL_W+:`DGN_SYMBOL_W];
        item_generation  = s_tic_generation[index*`DGN_GEN_W+:`DGN_GEN_W];
      end
    end
  end

  assign item_valid  = reading_reg && |(s_tic_valid & lane_selected);
  assign item_active = |(s_tic_active & lane_selected);
  assign item_last   = |(s_tic_last & lane_selected);
  assign item_source = {{(SOURCE_W - `DGN_CHANNEL_W) {1'b0}}, lane_reg, item_slot};

  // observables record, one word per clock
  always @(*) begin
    case (word_reg)
      3'd0: begin
        m_rec_data = {`DGN_DATA_W{1'b0}};
        m_rec_data[`DGN_RECORD_TYPE] = `DGN_RECORD_OBSERVABLES;
        m_rec_data[`DGN_RECORD_SOURCE] = item_source;
        m_rec_data[`DGN_RECORD_LENGTH] = `DGN_LENGTH_OBSERVABLES;
      end
      3'd1: m_rec_data = {period_reg, position_reg};
      3'd2: m_rec_data = {3'd0, item_pilot_index, 3'd0, item_data_index, 2'd0, item_chip};
      3'd3: m_rec_data = item_fraction;
      3'd4: m_rec_data = item_phase;
      3'd5: m_rec_data = item_cycles;
      default: m_rec_data = {12'd0, item_generation, item_symbols};
    endcase
  end

  assign m_rec_valid = item_valid && item_active;
  assign m_rec_last = word_reg == FINAL_WORD;

  // inactive items are taken a clock after they are seen, active ones with
  // the final word, so that ready comes from flops alone and no path runs
  // from s_tic_valid to s_tic_ready
  assign skip_next = item_valid && !item_active && !skip_reg;
  assign item_take = reading_reg && (skip_reg || (m_rec_ready && m_rec_last));
  assign item_done = item_valid && item_take;
  assign readout_done = item_done && item_last && (lane_reg == FINAL_LANE);
  assign tic_start = !reading_reg && s_frame_valid && s_frame_tic;

  assign s_tic_ready = item_take ? lane_selected : {LANES{1'b0}};

  always @(*) begin
    reading_next  = reading_reg;
    lane_next     = lane_reg;
    word_next     = word_reg;
    position_next = position_reg;
    period_next   = period_reg;

    if (tic_start) begin
      reading_next  = 1'b1;
      lane_next     = {LANE_W{1'b0}};
      word_next     = {WORD_W{1'b0}};
      position_next = s_frame_position;
      period_next   = s_frame_period;
    end

    if (m_rec_valid && m_rec_ready) begin
      word_next = m_rec_last ? {WORD_W{1'b0}} : word_reg + 1'b1;
    end

    if (item_done && item_last) begin
      if (lane_reg == FINAL_LANE) begin
        reading_next = 1'b0;
      end else begin
        lane_next = lane_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg  <= 1'b0;
      lane_reg     <= {LANE_W{1'b0}};
      word_reg     <= {WORD_W{1'b0}};
      position_reg <= {`DGN_POSITION_W{1'b0}};
      period_reg   <= {`DGN_PERIOD_LOW_W{1'b0}};
      skip_reg     <= 1'b0;
    end else begin
      reading_reg  <= reading_next;
      lane_reg     <= lane_next;
      word_reg     <= word_next;
      position_reg <= position_next;
      period_reg   <= period_next;
      skip_reg     <= skip_next;
    end
  end

  assign tic_block   = reading_reg;
  assign tic_latched = readout_done;

endmodule
