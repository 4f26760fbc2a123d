`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_command #(
    parameter CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input  wire                          s_ctl_valid,
    output wire                          s_ctl_ready,
    input  wire [    `DGN_LANE_OP_W-1:0] s_ctl_op,
    input  wire [       `DGN_SLOT_W-1:0] s_ctl_channel,
    input  wire [        `DGN_GEN_W-1:0] s_ctl_generation,
    input  wire [       `DGN_RATE_W-1:0] s_ctl_carrier_rate,
    input  wire [       `DGN_RATE_W-1:0] s_ctl_code_rate,
    input  wire [      `DGN_PHASE_W-1:0] s_ctl_code_phase,
    input  wire [     2*`DGN_LFSR_W-1:0] s_ctl_data_states,
    input  wire [     2*`DGN_LFSR_W-1:0] s_ctl_pilot_states,
    input  wire [2*`DGN_SEC_INDEX_W-1:0] s_ctl_secondary,
    input  wire [                  31:0] s_ctl_arm_time,
    input  wire [    `DGN_SPACING_W-1:0] s_ctl_spacing,
    input  wire                          s_ctl_half_dump,
    input  wire [                   1:0] s_ctl_secondary_mask,
    input  wire [ `DGN_PERIOD_LOW_W-1:0] s_ctl_period,

    input  wire                         s_rate_valid,
    output wire                         s_rate_ready,
    input  wire [      `DGN_SLOT_W-1:0] s_rate_channel,
    input  wire [       `DGN_GEN_W-1:0] s_rate_generation,
    input  wire [      `DGN_RATE_W-1:0] s_rate_carrier,
    input  wire [      `DGN_RATE_W-1:0] s_rate_code,
    input  wire [`DGN_PERIOD_LOW_W-1:0] s_rate_period,

    input wire                         frame_seen,
    input wire [  `DGN_POSITION_W-1:0] frame_position,
    input wire [`DGN_PERIOD_LOW_W-1:0] frame_period,

    input wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,

    input wire [       `DGN_GEN_W-1:0] ctl_row_generation,
    input wire [       `DGN_GEN_W-1:0] rate_row_generation,
    input wire [`DGN_PERIOD_LOW_W-1:0] ctl_row_epoch,
    input wire [`DGN_PERIOD_LOW_W-1:0] rate_row_epoch,

    input wire                   read_busy,
    input wire [`DGN_SLOT_W-1:0] read_channel,
    input wire                   write_busy,
    input wire                   event_full,

    output wire                   wr_en,
    output wire [`DGN_SLOT_W-1:0] wr_channel,
    output reg  [ `DGN_ROW_W-1:0] wr_data,
    output reg  [ `DGN_ROW_W-1:0] wr_mask,

    output wire                   disable_valid,
    output wire [`DGN_SLOT_W-1:0] disable_channel,
    output wire                   finish_valid,
    output wire [`DGN_SLOT_W-1:0] finish_channel,
    output wire                   finish_enable,
    output wire [ `DGN_GEN_W-1:0] finish_generation,
    output wire                   generation_valid,
    output wire [`DGN_SLOT_W-1:0] generation_channel,
    output wire [ `DGN_GEN_W-1:0] generation_value,
    output wire                   secondary_valid,
    output wire [`DGN_SLOT_W-1:0] secondary_channel,
    output wire [            1:0] secondary_mask,

    output wire                         event_valid,
    output wire [`DGN_LANE_EVENT_W-1:0] event_type,
    output wire [      `DGN_SLOT_W-1:0] event_channel,
    output wire [       `DGN_GEN_W-1:0] event_generation,
    output wire                         late_event
);

  localparam ROW_W = `DGN_ROW_W;
  localparam LFSR_W = `DGN_LFSR_W;
  localparam STATES_W = 2 * `DGN_LFSR_W;
  localparam RATE_W = `DGN_RATE_W;
  localparam INDEX_W = `DGN_SEC_INDEX_W;
  localparam PERIOD_W = `DGN_PERIOD_LOW_W;
  localparam POSITION_W = `DGN_POSITION_W;

  // drain of a write-back in flight, in clocks
  localparam DRAIN_CLOCKS = `DGN_FRAME_CLOCKS;
  localparam COUNT_W = 4;

  localparam [ROW_W-1:0] ONES = {ROW_W{1'b1}};
  localparam [ROW_W-1:0] MASK_START = ONES >> (ROW_W - `DGN_ROW_CONFIG_END);
  localparam [ROW_W-1:0] MASK_PENDING = (ONES >> (ROW_W - 2 * RATE_W)) << `DGN_ROW_PENDING_CARRIER;
  localparam [ROW_W-1:0] MASK_HALF_DUMP = {{(ROW_W - 1) {1'b0}}, 1'b1} << `DGN_ROW_HALF_DUMP;
  localparam [ROW_W-1:0] MASK_TAKE_DATA = (ONES >> (ROW_W - INDEX_W)) << `DGN_ROW_TAKE_DATA;
  localparam [ROW_W-1:0] MASK_TAKE_PILOT = (ONES >> (ROW_W - INDEX_W)) << `DGN_ROW_TAKE_PILOT;

  localparam STATE_IDLE = 3'd0;
  localparam STATE_DRAIN = 3'd1;
  localparam STATE_ARM = 3'd2;
  localparam STATE_CONFIG = 3'd3;
  localparam STATE_RATE = 3'd4;

  reg  [        2:0] state_reg;
  reg  [        2:0] state_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                rate_turn_reg;
  reg                rate_turn_next;

  // requests
  wire               ctl_is_arm = (s_ctl_op == `DGN_LANE_OP_ARM);
  wire               ctl_is_stop = (s_ctl_op == `DGN_LANE_OP_STOP);
  wire               ctl_is_rate = (s_ctl_op == `DGN_LANE_OP_RATE);
  wire               ctl_is_half = (s_ctl_op == `DGN_LANE_OP_HALF_DUMP);
  wire               ctl_is_secondary = (s_ctl_op == `DGN_LANE_OP_SECONDARY);
  wire               ctl_is_unknown;
  localparam integer COUNT = CHANNELS;
  localparam [`DGN_SLOT_W:0] CHANNEL_COUNT = COUNT[`DGN_SLOT_W:0];

  assign ctl_is_unknown = !(ctl_is_arm || ctl_is_stop || ctl_is_rate || ctl_is_half ||
      ctl_is_secondary);

  wire ctl_known = ({1'b0, s_ctl_channel} < CHANNEL_COUNT);
  wire rate_known = ({1'b0, s_rate_channel} < CHANNEL_COUNT);

  // operations that can raise an event wait for the held event to leave
  wire ctl_eligible = s_ctl_valid && !((ctl_is_arm || ctl_is_secondary) && event_full);
  wire rate_eligible = s_rate_valid && !event_full;
  wire take_rate = rate_eligible && (!ctl_eligible || rate_turn_reg);
  wire take_ctl = ctl_eligible && !take_rate;

  wire ctl_current = ctl_known && (s_ctl_generation == ctl_row_generation);
  wire rate_current = rate_known && (s_rate_generation == rate_row_generation);

  // a spare write must not meet a read of the same row
  wire ctl_slot = !write_busy && !(read_busy && (read_channel == s_ctl_channel));
  wire rate_slot = !write_busy && !(read_busy && (read_channel == s_rate_channel));

  // missed arm against the latest frame, before any frame the next sample is (0, 0)
  wire [PERIOD_W-1:0] arm_period = s_ctl_arm_time[POSITION_W+:PERIOD_W];
  wire [POSITION_W-1:0] arm_position = s_ctl_arm_time[0+:POSITION_W];
  wire [PERIOD_W-1:0] period_gap = frame_period - arm_period;
  wire arm_missed = ((period_gap != {PERIOD_W{1'b0}}) && !period_gap[PERIOD_W-1]) ||
      (frame_seen && (period_gap == {PERIOD_W{1'b0}}) && (frame_position >= arm_position));

  // outcomes
  wire config_drop = !ctl_known || ctl_is_unknown ||
      ((ctl_is_rate || ctl_is_secondary) && !ctl_current);
  wire config_write = (state_reg == STATE_CONFIG) && !config_drop && ctl_slot;
  wire arm_write = (state_reg == STATE_ARM) && ctl_slot;
  wire rate_drop = !rate_current;
  wire rate_write = (state_reg == STATE_RATE) && !rate_drop && rate_slot;
  wire drain_done = (state_reg == STATE_DRAIN) && (count_reg == {COUNT_W{1'b0}});
  wire stop_done = drain_done && !ctl_is_arm;

  assign s_ctl_ready = stop_done || arm_write ||
      ((state_reg == STATE_CONFIG) && (config_drop || ctl_slot));
  assign s_rate_ready = (state_reg == STATE_RATE) && (rate_drop || rate_slot);

  always @* begin
    state_next = state_reg;
    count_next = count_reg;
    rate_turn_next = rate_turn_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (take_rate) begin
          state_next = STATE_RATE;
          rate_turn_next = 1'b0;
        end else if (take_ctl) begin
          rate_turn_next = 1'b1;
          if (ctl_known && (ctl_is_arm || ctl_is_stop)) begin
            state_next = STATE_DRAIN;
            count_next = DRAIN_CLOCKS - 1;
          end else begin
            state_next = STATE_CONFIG;
          end
        end
      end
      STATE_DRAIN: begin
        if (count_reg != {COUNT_W{1'b0}}) begin
          count_next = count_reg - 1'b1;
        end else if (ctl_is_arm) begin
          state_next = STATE_ARM;
        end else begin
          state_next = STATE_IDLE;
        end
      end
      STATE_ARM: begin
        if (arm_write) state_next = STATE_IDLE;
      end
      STATE_CONFIG: begin
        if (s_ctl_ready) state_next = STATE_IDLE;
      end
      STATE_RATE: begin
        if (s_rate_ready) state_next = STATE_IDLE;
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      count_reg     <= {COUNT_W{1'b0}};
      rate_turn_reg <= 1'b0;
    end else begin
      state_reg     <= state_next;
      count_reg     <= count_next;
      rate_turn_reg <= rate_turn_next;
    end
  end

  // channel flag updates
  assign disable_valid = (state_reg == STATE_IDLE) && take_ctl && ctl_known &&
      (ctl_is_arm || ctl_is_stop);
  assign disable_channel = s_ctl_channel;
  assign finish_valid = stop_done || arm_write;
  assign finish_channel = s_ctl_channel;
  assign finish_enable = arm_write && !arm_missed;
  assign finish_generation = s_ctl_generation;

  assign generation_valid = config_write && ctl_is_half;
  assign generation_channel = s_ctl_channel;
  assign generation_value = s_ctl_generation;
  assign secondary_valid = config_write && ctl_is_secondary;
  assign secondary_channel = s_ctl_channel;
  assign secondary_mask = s_ctl_secondary_mask;

  // events
  wire rate_late = rate_write && (s_rate_period != rate_row_epoch);
  wire ctl_late = (s_ctl_period != ctl_row_epoch);
  wire secondary_late = secondary_valid && ctl_late;

  assign event_valid = (arm_write && arm_missed) || rate_late || secondary_late;
  assign event_type = (rate_late || secondary_late) ? `DGN_LANE_EVENT_LATE : `DGN_LANE_EVENT_MISSED;
  assign event_channel = rate_late ? s_rate_channel : s_ctl_channel;
  assign event_generation = rate_late ? s_rate_generation : s_ctl_generation;
  assign late_event = rate_late || secondary_late;

  // a late index is taken one epoch later and moves on by one period
  wire [INDEX_W-1:0] data_given = s_ctl_secondary[0+:INDEX_W];
  wire [INDEX_W-1:0] pilot_given = s_ctl_secondary[INDEX_W+:INDEX_W];
  wire [INDEX_W:0] data_given_up = {1'b0, data_given} + 1'b1;
  wire [INDEX_W:0] pilot_given_up = {1'b0, pilot_given} + 1'b1;
  wire [INDEX_W-1:0] data_late_index =
      (data_given_up >= {1'b0, sec_data_length}) ? {INDEX_W{1'b0}} : data_given_up[INDEX_W-1:0];
  wire [INDEX_W-1:0] pilot_late_index =
      (pilot_given_up >= {1'b0, sec_pilot_length}) ? {INDEX_W{1'b0}} : pilot_given_up[INDEX_W-1:0];
  wire [INDEX_W-1:0] data_take = ctl_late ? data_late_index : data_given;
  wire [INDEX_W-1:0] pilot_take = ctl_late ? pilot_late_index : pilot_given;

  // row writes
  assign wr_en = arm_write || config_write || rate_write;
  assign wr_channel = (state_reg == STATE_RATE) ? s_rate_channel : s_ctl_channel;

  wire data_first_chip = s_ctl_data_states[LFSR_W-1] ^ s_ctl_data_states[STATES_W-1];
  wire pilot_first_chip = s_ctl_pilot_states[LFSR_W-1] ^ s_ctl_pilot_states[STATES_W-1];

  always @* begin
    wr_data = {ROW_W{1'b0}};
    wr_mask = {ROW_W{1'b0}};

    if (state_reg == STATE_RATE) begin
      wr_data[`DGN_ROW_PENDING_CARRIER+:RATE_W] = s_rate_carrier;
      wr_data[`DGN_ROW_PENDING_CODE+:RATE_W] = s_rate_code;
      wr_mask = MASK_PENDING;
    end else if (state_reg == STATE_ARM) begin
      // start values, the late chip before the first boundary is chip 0
      wr_data[`DGN_ROW_FRACTION+:`DGN_PHASE_W] = s_ctl_code_phase;
      wr_data[`DGN_ROW_DATA_STATES+:STATES_W] = s_ctl_data_states;
      wr_data[`DGN_ROW_PILOT_STATES+:STATES_W] = s_ctl_pilot_states;
      wr_data[`DGN_ROW_DATA_PREV] = data_first_chip;
      wr_data[`DGN_ROW_PILOT_PREV] = pilot_first_chip;
      wr_data[`DGN_ROW_DATA_INDEX+:INDEX_W] = s_ctl_secondary[0+:INDEX_W];
      wr_data[`DGN_ROW_PILOT_INDEX+:INDEX_W] = s_ctl_secondary[INDEX_W+:INDEX_W];
      wr_data[`DGN_ROW_CARRIER_RATE+:RATE_W] = s_ctl_carrier_rate;
      wr_data[`DGN_ROW_CODE_RATE+:RATE_W] = s_ctl_code_rate;
      wr_data[`DGN_ROW_PENDING_CARRIER+:RATE_W] = s_ctl_carrier_rate;
      wr_data[`DGN_ROW_PENDING_CODE+:RATE_W] = s_ctl_code_rate;
      wr_data[`DGN_ROW_HALF_DUMP] = s_ctl_half_dump;
      wr_data[`DGN_ROW_SPACING+:`DGN_SPACING_W] = s_ctl_spacing;
      wr_data[`DGN_ROW_ARM_TIME+:POSITION_W+PERIOD_W] = s_ctl_arm_time;
      wr_data[`DGN_ROW_INIT_DATA+:STATES_W] = s_ctl_data_states;
      wr_data[`DGN_ROW_INIT_PILOT+:STATES_W] = s_ctl_pilot_states;
      wr_mask = MASK_START;
    end else if (ctl_is_rate) begin
      wr_data[`DGN_ROW_PENDING_CARRIER+:RATE_W] = s_ctl_carrier_rate;
      wr_data[`DGN_ROW_PENDING_CODE+:RATE_W] = s_ctl_code_rate;
      wr_mask = MASK_PENDING;
    end else if (ctl_is_secondary) begin
      wr_data[`DGN_ROW_TAKE_DATA+:INDEX_W] = data_take;
      wr_data[`DGN_ROW_TAKE_PILOT+:INDEX_W] = pilot_take;
      wr_mask = (s_ctl_secondary_mask[0] ? MASK_TAKE_DATA : {ROW_W{1'b0}}) |
          (s_ctl_secondary_mask[1] ? MASK_TAKE_PILOT : {ROW_W{1'b0}});
    end else begin
      wr_data[`DGN_ROW_HALF_DUMP] = s_ctl_half_dump;
      wr_mask = MASK_HALF_DUMP;
    end
  end

endmodule
