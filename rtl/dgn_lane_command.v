`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_command #(
    parameter CHANNELS     = `DGN_LANE_CHANNELS,
    parameter START_COPIES = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire                   s_ctl_valid,
    output wire                   s_ctl_ready,
    input  wire [`DGN_WORD_W-1:0] s_ctl_data,
    input  wire                   s_ctl_last,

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

    output wire [      `DGN_SLOT_W-1:0] ctl_channel,
    input  wire [       `DGN_GEN_W-1:0] ctl_row_generation,
    input  wire [       `DGN_GEN_W-1:0] rate_row_generation,
    input  wire [`DGN_PERIOD_LOW_W-1:0] land_row_epoch,

    input wire                   read_next_busy,
    input wire [`DGN_SLOT_W-1:0] read_next_channel,
    input wire                   write_next_busy,
    input wire                   event_full,

    output wire                    write_go,
    output wire [ `DGN_SLOT_W-1:0] write_go_channel,
    output wire                    wr_en,
    output wire [START_COPIES-1:0] wr_start,
    output wire [ `DGN_SLOT_W-1:0] wr_channel,
    output reg  [  `DGN_ROW_W-1:0] wr_data,
    output wire [  `DGN_ROW_W-1:0] wr_mask,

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
    output reg                          late_event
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
  localparam [ROW_W-1:0] MASK_SUMS = (ONES >> (ROW_W - `DGN_DUMP_SUMS_W)) << `DGN_ROW_SUMS;
  localparam [ROW_W-1:0] MASK_START = (ONES >> (ROW_W - `DGN_ROW_CONFIG_END)) & ~MASK_SUMS;
  localparam [ROW_W-1:0] MASK_PENDING = (ONES >> (ROW_W - 2 * RATE_W)) << `DGN_ROW_PENDING_CARRIER;
  localparam [ROW_W-1:0] MASK_HALF_DUMP = {{(ROW_W - 1) {1'b0}}, 1'b1} << `DGN_ROW_HALF_DUMP;
  localparam [ROW_W-1:0] MASK_SPACING = (ONES >> (ROW_W - `DGN_SPACING_W)) << `DGN_ROW_SPACING;
  localparam [ROW_W-1:0] MASK_TAKE_DATA = (ONES >> (ROW_W - INDEX_W)) << `DGN_ROW_TAKE_DATA;
  localparam [ROW_W-1:0] MASK_TAKE_PILOT = (ONES >> (ROW_W - INDEX_W)) << `DGN_ROW_TAKE_PILOT;

  localparam STATE_IDLE = 3'd0;
  localparam STATE_DRAIN = 3'd1;
  localparam STATE_ARM = 3'd2;
  localparam STATE_CONFIG = 3'd3;
  localparam STATE_RATE = 3'd4;
  localparam STATE_LAND = 3'd5;

  // operation words, held until the operation is answered
  localparam WORD_W = `DGN_WORD_W;
  localparam INDEX_COUNT_W = 3;

  // the header's period goes to the period half of the arm time register, which only ARM
  // fills again, so the header register ends with SPACING at bit 17
  localparam HEADER_W = 18;

  reg                       ready_reg;
  reg                       held_reg;
  reg  [ INDEX_COUNT_W-1:0] word_reg;
  reg  [      HEADER_W-1:0] header_reg;
  reg  [        RATE_W-1:0] carrier_reg;
  reg  [        RATE_W-1:0] code_reg;
  reg  [  `DGN_PHASE_W-1:0] phase_reg;
  reg  [      STATES_W-1:0] data_states_reg;
  reg  [      STATES_W-1:0] pilot_states_reg;
  reg  [     2*INDEX_W-1:0] secondary_reg;
  reg  [        WORD_W-1:0] arm_time_reg;
  wire                      ctl_done;
  wire                      ctl_done_next;
  wire                      answer_wait;

  wire                      word_take = s_ctl_valid && ready_reg;
  wire                      operation_end = word_take && s_ctl_last;
  wire                      held_next = operation_end || (held_reg && !ctl_done);

  wire [`DGN_LANE_OP_W-1:0] ctl_op = header_reg[`DGN_CTL_OP];
  wire [    `DGN_GEN_W-1:0] ctl_generation = header_reg[`DGN_CTL_GENERATION];
  wire                      ctl_half_dump = header_reg[`DGN_CTL_HALF_DUMP];
  wire [               1:0] ctl_secondary_mask = header_reg[`DGN_CTL_SECONDARY_MASK];
  wire [`DGN_SPACING_W-1:0] ctl_spacing = header_reg[`DGN_CTL_SPACING];
  wire [      PERIOD_W-1:0] ctl_period = arm_time_reg[`DGN_CTL_PERIOD];

  assign ctl_channel = header_reg[`DGN_CTL_SLOT];

  // ready stays high through an operation, so it promises room for the longest one, and
  // rises in the clock that answers the held one, a clock later for an ARM
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      held_reg  <= 1'b0;
      word_reg  <= {INDEX_COUNT_W{1'b0}};
    end else begin
      ready_reg <= (!held_next || ctl_done_next) && !answer_wait;
      held_reg  <= held_next;
      if (word_take) word_reg <= s_ctl_last ? {INDEX_COUNT_W{1'b0}} : word_reg + 1'b1;
    end
  end

  assign s_ctl_ready = ready_reg;

  // each word has one register, the secondary word of SECONDARY shares that of ARM
  wire word_secondary = (word_reg == 3'd6) ||
      ((word_reg == 3'd1) && (ctl_op == `DGN_LANE_OP_SECONDARY));

  always @(posedge clk) begin
    if (word_take) begin
      case (word_reg)
        3'd0: begin
          header_reg <= s_ctl_data[HEADER_W-1:0];
          arm_time_reg[`DGN_CTL_PERIOD] <= s_ctl_data[`DGN_CTL_PERIOD];
        end
        3'd1: carrier_reg <= s_ctl_data;
        3'd2: code_reg <= s_ctl_data;
        3'd3: phase_reg <= s_ctl_data;
        3'd4: data_states_reg <= s_ctl_data[STATES_W-1:0];
        3'd5: pilot_states_reg <= s_ctl_data[STATES_W-1:0];
        3'd7: arm_time_reg <= s_ctl_data;
        default: ;
      endcase
      if (word_secondary) secondary_reg <= s_ctl_data[2*INDEX_W-1:0];
    end
  end

  reg  [        2:0] state_reg;
  reg  [        2:0] state_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                rate_turn_reg;
  reg                rate_turn_next;

  // requests
  wire               ctl_is_arm = (ctl_op == `DGN_LANE_OP_ARM);
  wire               ctl_is_stop = (ctl_op == `DGN_LANE_OP_STOP);
  wire               ctl_is_rate = (ctl_op == `DGN_LANE_OP_RATE);
  wire               ctl_is_half = (ctl_op == `DGN_LANE_OP_HALF_DUMP);
  wire               ctl_is_secondary = (ctl_op == `DGN_LANE_OP_SECONDARY);
  wire               ctl_is_spacing = (ctl_op == `DGN_LANE_OP_SPACING);
  wire               ctl_is_unknown;
  localparam integer COUNT = CHANNELS;
  localparam [`DGN_SLOT_W:0] CHANNEL_COUNT = COUNT[`DGN_SLOT_W:0];

  assign ctl_is_unknown = !(ctl_is_arm || ctl_is_stop || ctl_is_rate || ctl_is_half ||
      ctl_is_secondary || ctl_is_spacing);

  wire ctl_known = ({1'b0, ctl_channel} < CHANNEL_COUNT);
  wire rate_known = ({1'b0, s_rate_channel} < CHANNEL_COUNT);

  // operations that can raise an event wait for the held event to leave
  wire ctl_eligible = held_reg && !((ctl_is_arm || ctl_is_secondary) && event_full);
  wire rate_eligible = s_rate_valid && !event_full;
  wire take_rate = rate_eligible && (!ctl_eligible || rate_turn_reg);
  wire take_ctl = ctl_eligible && !take_rate;

  wire ctl_current = ctl_known && (ctl_generation == ctl_row_generation);
  wire rate_current = rate_known && (s_rate_generation == rate_row_generation);

  // a spare write lands in the next clock and must not meet a read of the same row there
  wire ctl_slot = !write_next_busy && !(read_next_busy && (read_next_channel == ctl_channel));
  wire rate_slot = !write_next_busy && !(read_next_busy && (read_next_channel == s_rate_channel));

  // missed arm against the latest frame, before any frame the next sample is (0, 0)
  wire [PERIOD_W-1:0] arm_period = arm_time_reg[POSITION_W+:PERIOD_W];
  wire [POSITION_W-1:0] arm_position = arm_time_reg[0+:POSITION_W];
  wire [PERIOD_W-1:0] period_gap = frame_period - arm_period;
  wire arm_missed = ((period_gap != {PERIOD_W{1'b0}}) && !period_gap[PERIOD_W-1]) ||
      (frame_seen && (period_gap == {PERIOD_W{1'b0}}) && (frame_position >= arm_position));

  // outcomes
  wire config_drop = !ctl_known || ctl_is_unknown ||
      ((ctl_is_rate || ctl_is_secondary || ctl_is_spacing) && !ctl_current);
  wire config_go = (state_reg == STATE_CONFIG) && !config_drop && ctl_slot;
  wire arm_go = (state_reg == STATE_ARM) && ctl_slot;
  wire rate_drop = !rate_current;
  wire rate_go = (state_reg == STATE_RATE) && !rate_drop && rate_slot;
  wire drain_done = (state_reg == STATE_DRAIN) && (count_reg == {COUNT_W{1'b0}});
  wire stop_done = drain_done && !ctl_is_arm;

  // landing registers, the memory sees only these and the held payload
  reg land_reg;
  reg land_rate_reg;
  reg land_start_reg;

  // copies of the start flag for the row's data and mask, so that no copy drives more than
  // a few dozen memory inputs
  reg [START_COPIES-1:0] start_copies_reg;
  reg land_pending_reg;
  reg land_half_reg;
  reg land_spacing_reg;
  reg land_take_data_reg;
  reg land_take_pilot_reg;
  reg [`DGN_SLOT_W-1:0] land_channel_reg;

  // a dropped operation is answered from a register too
  reg ctl_drop_reg;
  reg rate_drop_reg;

  assign write_go = config_go || arm_go || rate_go;
  assign write_go_channel = rate_go ? s_rate_channel : ctl_channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      land_reg            <= 1'b0;
      land_rate_reg       <= 1'b0;
      land_start_reg      <= 1'b0;
      start_copies_reg    <= {START_COPIES{1'b0}};
      land_pending_reg    <= 1'b0;
      land_half_reg       <= 1'b0;
      land_spacing_reg    <= 1'b0;
      land_take_data_reg  <= 1'b0;
      land_take_pilot_reg <= 1'b0;
      land_channel_reg    <= {`DGN_SLOT_W{1'b0}};
      ctl_drop_reg        <= 1'b0;
      rate_drop_reg       <= 1'b0;
    end else begin
      land_reg            <= write_go;
      land_rate_reg       <= rate_go;
      land_start_reg      <= arm_go;
      start_copies_reg    <= {START_COPIES{arm_go}};
      land_pending_reg    <= rate_go || arm_go || (config_go && ctl_is_rate);
      land_half_reg       <= arm_go || (config_go && ctl_is_half);
      land_spacing_reg    <= config_go && ctl_is_spacing;
      land_take_data_reg  <= config_go && ctl_is_secondary && ctl_secondary_mask[0];
      land_take_pilot_reg <= config_go && ctl_is_secondary && ctl_secondary_mask[1];
      land_channel_reg    <= write_go_channel;
      ctl_drop_reg        <= (state_reg == STATE_CONFIG) && config_drop;
      rate_drop_reg       <= (state_reg == STATE_RATE) && rate_drop;
    end
  end

  wire arm_write = land_reg && land_start_reg;
  wire rate_write = land_reg && land_rate_reg;
  wire config_write = land_reg && !land_rate_reg && !land_start_reg;

  // A MISSED event reaches the event port two clocks after the ARM lands. Ready stays low
  // until then, so the sequencer takes the event before the channel's next command.
  reg missed_wait_reg;
  wire missed_write = arm_write && arm_missed;
  assign answer_wait = arm_go || missed_write || (missed_wait_reg && event_full);

  always @(posedge clk) begin
    if (!rst_n) missed_wait_reg <= 1'b0;
    else missed_wait_reg <= missed_write || (missed_wait_reg && event_full);
  end

  assign ctl_done = stop_done || (land_reg && !land_rate_reg) || ctl_drop_reg;
  assign ctl_done_next = (write_go && !rate_go) || ((state_reg == STATE_CONFIG) && config_drop) ||
      ((state_next == STATE_DRAIN) && (count_next == {COUNT_W{1'b0}}) && !ctl_is_arm);
  assign s_rate_ready = rate_write || rate_drop_reg;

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
        if (arm_go) state_next = STATE_LAND;
      end
      STATE_CONFIG: begin
        if (config_go || config_drop) state_next = STATE_LAND;
      end
      STATE_RATE: begin
        if (rate_go || rate_drop) state_next = STATE_LAND;
      end
      STATE_LAND: state_next = STATE_IDLE;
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
  assign disable_channel = ctl_channel;
  assign finish_valid = stop_done || arm_write;
  assign finish_channel = ctl_channel;
  assign finish_enable = arm_write && !arm_missed;
  assign finish_generation = ctl_generation;

  assign generation_valid = config_write && ctl_is_half;
  assign generation_channel = ctl_channel;
  assign generation_value = ctl_generation;
  assign secondary_valid = config_write && ctl_is_secondary;
  assign secondary_channel = ctl_channel;
  assign secondary_mask = ctl_secondary_mask;

  // events, judged in the landing clock against the epoch of the row written
  wire [PERIOD_W-1:0] land_period = land_rate_reg ? s_rate_period : ctl_period;
  wire land_late = (land_period != land_row_epoch);
  wire rate_late = rate_write && land_late;
  wire secondary_late = secondary_valid && land_late;

  assign event_valid = (arm_write && arm_missed) || rate_late || secondary_late;
  assign event_type = (rate_late || secondary_late) ? `DGN_LANE_EVENT_LATE : `DGN_LANE_EVENT_MISSED;
  assign event_channel = rate_late ? s_rate_channel : ctl_channel;
  assign event_generation = rate_late ? s_rate_generation : ctl_generation;
  always @(posedge clk) begin
    if (!rst_n) late_event <= 1'b0;
    else late_event <= rate_late || secondary_late;
  end

  // a late index is taken one epoch later and moves on by one period
  wire [INDEX_W-1:0] data_given = secondary_reg[0+:INDEX_W];
  wire [INDEX_W-1:0] pilot_given = secondary_reg[INDEX_W+:INDEX_W];
  wire [INDEX_W:0] data_given_up = {1'b0, data_given} + 1'b1;
  wire [INDEX_W:0] pilot_given_up = {1'b0, pilot_given} + 1'b1;
  wire [INDEX_W-1:0] data_late_index =
      (data_given_up >= {1'b0, sec_data_length}) ? {INDEX_W{1'b0}} : data_given_up[INDEX_W-1:0];
  wire [INDEX_W-1:0] pilot_late_index =
      (pilot_given_up >= {1'b0, sec_pilot_length}) ? {INDEX_W{1'b0}} : pilot_given_up[INDEX_W-1:0];
  wire [INDEX_W-1:0] data_take = land_late ? data_late_index : data_given;
  wire [INDEX_W-1:0] pilot_take = land_late ? pilot_late_index : pilot_given;

  // row writes
  assign wr_en = land_reg;
  assign wr_start = start_copies_reg;
  assign wr_channel = land_channel_reg;

  reg [ROW_W-1:0] start_mask;
  integer bit_index;

  always @* begin
    for (bit_index = 0; bit_index < ROW_W; bit_index = bit_index + 1)
    start_mask[bit_index] = MASK_START[bit_index] && start_copies_reg[(bit_index/2)%START_COPIES];
  end

  assign wr_mask = start_mask |
      (land_pending_reg ? MASK_PENDING : {ROW_W{1'b0}}) |
      (land_half_reg ? MASK_HALF_DUMP : {ROW_W{1'b0}}) |
      (land_spacing_reg ? MASK_SPACING : {ROW_W{1'b0}}) |
      (land_take_data_reg ? MASK_TAKE_DATA : {ROW_W{1'b0}}) |
      (land_take_pilot_reg ? MASK_TAKE_PILOT : {ROW_W{1'b0}});

  wire data_first_chip = data_states_reg[LFSR_W-1] ^ data_states_reg[STATES_W-1];
  wire pilot_first_chip = pilot_states_reg[LFSR_W-1] ^ pilot_states_reg[STATES_W-1];

  // every field from the held payload, the mask picks the ones written
  always @* begin
    wr_data = {ROW_W{1'b0}};

    // start values, the late chip before the first boundary is chip 0
    wr_data[`DGN_ROW_FRACTION+:`DGN_PHASE_W] = phase_reg;
    wr_data[`DGN_ROW_DATA_STATES+:STATES_W] = data_states_reg;
    wr_data[`DGN_ROW_PILOT_STATES+:STATES_W] = pilot_states_reg;
    wr_data[`DGN_ROW_DATA_PREV] = data_first_chip;
    wr_data[`DGN_ROW_PILOT_PREV] = pilot_first_chip;
    wr_data[`DGN_ROW_DATA_INDEX+:INDEX_W] = secondary_reg[0+:INDEX_W];
    wr_data[`DGN_ROW_PILOT_INDEX+:INDEX_W] = secondary_reg[INDEX_W+:INDEX_W];
    wr_data[`DGN_ROW_RESTART] = 1'b1;
    wr_data[`DGN_ROW_CARRIER_RATE+:RATE_W] = carrier_reg;
    wr_data[`DGN_ROW_CODE_RATE+:RATE_W] = code_reg;
    wr_data[`DGN_ROW_SPACING+:`DGN_SPACING_W] = ctl_spacing;
    wr_data[`DGN_ROW_ARM_TIME+:POSITION_W+PERIOD_W] = arm_time_reg;
    wr_data[`DGN_ROW_INIT_DATA+:STATES_W] = data_states_reg;
    wr_data[`DGN_ROW_INIT_PILOT+:STATES_W] = pilot_states_reg;

    // configuration
    wr_data[`DGN_ROW_PENDING_CARRIER+:RATE_W] = land_rate_reg ? s_rate_carrier : carrier_reg;
    wr_data[`DGN_ROW_PENDING_CODE+:RATE_W] = land_rate_reg ? s_rate_code : code_reg;
    wr_data[`DGN_ROW_HALF_DUMP] = ctl_half_dump;
    wr_data[`DGN_ROW_TAKE_DATA+:INDEX_W] = data_take;
    wr_data[`DGN_ROW_TAKE_PILOT+:INDEX_W] = pilot_take;
  end

endmodule
