`include "dgn_defs.vh"

module dgn_seq_control #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [`DGN_PERIOD_LOW_W-1:0] s_frame_period,

    input  wire                      s_command_valid,
    output wire                      s_command_ready,
    input  wire [`DGN_CHANNEL_W-1:0] s_command_channel,
    input  wire [               1:0] s_command_kind,

    input  wire                      s_rate_valid,
    output wire                      s_rate_ready,
    input  wire [`DGN_CHANNEL_W-1:0] s_rate_channel,
    input  wire [   `DGN_RATE_W-1:0] s_rate_carrier,
    input  wire [   `DGN_RATE_W-1:0] s_rate_code,

    output wire                        m_ram_request,
    output wire                        m_ram_write,
    output wire [`DGN_CHANNEL_W+5-1:0] m_ram_row,
    output wire [     `DGN_DATA_W-1:0] m_ram_wdata,
    input  wire                        m_ram_grant,
    input  wire [     `DGN_DATA_W-1:0] ram_rdata,

    input  wire [                  LANES-1:0] s_event_valid,
    output wire [                  LANES-1:0] s_event_ready,
    input  wire [LANES*`DGN_LANE_EVENT_W-1:0] s_event_type,
    input  wire [      LANES*`DGN_SLOT_W-1:0] s_event_channel,
    input  wire [       LANES*`DGN_GEN_W-1:0] s_event_generation,

    input  wire                         s_result_valid,
    output wire                         s_result_ready,
    input  wire [   `DGN_CHANNEL_W-1:0] s_result_channel,
    input  wire [       `DGN_GEN_W-1:0] s_result_generation,
    input  wire [      `DGN_RATE_W-1:0] s_result_carrier_rate,
    input  wire [      `DGN_RATE_W-1:0] s_result_code_rate,
    input  wire [`DGN_PERIOD_LOW_W-1:0] s_result_period,
    input  wire                         s_result_lock,
    input  wire                         s_result_lock_change,
    input  wire [       `DGN_CN0_W-1:0] s_result_cn0,
    input  wire [                  1:0] result_transition,

    input  wire                          s_op_valid,
    output wire                          s_op_ready,
    input  wire [    `DGN_CHANNEL_W-1:0] s_op_channel,
    input  wire [                   1:0] s_op_mask,
    input  wire [2*`DGN_SEC_INDEX_W-1:0] s_op_indices,
    input  wire [ `DGN_PERIOD_LOW_W-1:0] s_op_period,

    input wire                      flag_valid,
    input wire [`DGN_CHANNEL_W-1:0] flag_channel,
    input wire                      flag_pilot,
    input wire                      flag_data,
    input wire                      flag_inverted,

    output wire [             LANES-1:0] m_ctl_valid,
    input  wire [             LANES-1:0] m_ctl_ready,
    output wire [    `DGN_LANE_OP_W-1:0] m_ctl_op,
    output wire [       `DGN_SLOT_W-1:0] m_ctl_channel,
    output wire [        `DGN_GEN_W-1:0] m_ctl_generation,
    output wire [       `DGN_RATE_W-1:0] m_ctl_carrier_rate,
    output wire [       `DGN_RATE_W-1:0] m_ctl_code_rate,
    output wire [      `DGN_PHASE_W-1:0] m_ctl_code_phase,
    output wire [     2*`DGN_LFSR_W-1:0] m_ctl_data_states,
    output wire [     2*`DGN_LFSR_W-1:0] m_ctl_pilot_states,
    output wire [2*`DGN_SEC_INDEX_W-1:0] m_ctl_secondary,
    output wire [                  31:0] m_ctl_arm_time,
    output wire [    `DGN_SPACING_W-1:0] m_ctl_spacing,
    output wire                          m_ctl_half_dump,
    output wire [                   1:0] m_ctl_secondary_mask,
    output wire [ `DGN_PERIOD_LOW_W-1:0] m_ctl_period,

    output wire                        m_job_valid,
    input  wire                        m_job_ready,
    output wire [ `DGN_JOB_TYPE_W-1:0] m_job_type,
    output wire [  `DGN_CHANNEL_W-1:0] m_job_channel,
    output wire [      `DGN_GEN_W-1:0] m_job_generation,
    output wire [`DGN_JOB_FLAGS_W-1:0] m_job_flags,
    output wire [     `DGN_RATE_W-1:0] m_job_init_carrier,
    output wire [     `DGN_RATE_W-1:0] m_job_init_code,

    output wire                      m_status_valid,
    input  wire                      m_status_ready,
    output wire [`DGN_CHANNEL_W-1:0] m_status_channel,
    output wire [   `DGN_DATA_W-1:0] m_status_word,
    output wire [   `DGN_RATE_W-1:0] m_status_carrier,
    output wire [   `DGN_RATE_W-1:0] m_status_code,
    output wire [    `DGN_CN0_W-1:0] m_status_cn0,

    output wire                      m_clear_valid,
    output wire [`DGN_CHANNEL_W-1:0] m_clear_channel,
    output wire                      m_clear_skip,

    output wire [    LANES*LANE_CHANNELS*`DGN_STATE_W-1:0] state,
    output wire [      LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] generation,
    output wire [                 LANES*LANE_CHANNELS-1:0] missed_arm,
    output wire [                 LANES*LANE_CHANNELS-1:0] loop_late,
    output wire [       LANES*LANE_CHANNELS*`DGN_TP_W-1:0] interval,
    output wire [                 LANES*LANE_CHANNELS-1:0] records_enable,
    output wire [                 LANES*LANE_CHANNELS-1:0] loop_enable,
    output wire [LANES*LANE_CHANNELS*`DGN_JOB_FLAGS_W-1:0] job_flags,
    output wire [                 LANES*LANE_CHANNELS-1:0] job_pending,
    output wire [                 LANES*LANE_CHANNELS-1:0] locked,
    output wire [                 LANES*LANE_CHANNELS-1:0] inverted,
    output wire [                 LANES*LANE_CHANNELS-1:0] pilot_synced,
    output wire [                 LANES*LANE_CHANNELS-1:0] data_synced,
    output wire [                 LANES*LANE_CHANNELS-1:0] symbols_enable,

    output wire state_change_event,
    output wire lock_change_event,
    output wire missed_arm_event
);

  localparam CHANNELS = LANES * LANE_CHANNELS;
  localparam SLOT_BITS = $clog2(LANE_CHANNELS);
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer SLOT_LIMIT = LANE_CHANNELS - 1;
  localparam [`DGN_SLOT_W-1:0] SLOT_MASK = SLOT_LIMIT[`DGN_SLOT_W-1:0];
  localparam RATES_W = 2 * `DGN_RATE_W;

  // staging rows of a channel: host registers at their offset over four, then rows of
  // the sequencer's own from 16 on
  localparam [4:0] WORD_COUNT = 5'd0;
  localparam [6:0] WORD_CONFIG_OFFSET = `DGN_CH_CONFIG;
  localparam [4:0] WORD_CONFIG = {1'b0, WORD_CONFIG_OFFSET[5:2]};
  localparam [6:0] WORD_STATUS_INTERVAL_OFFSET = `DGN_CH_STATUS_INTERVAL;
  localparam [4:0] WORD_STATUS_INTERVAL = {1'b0, WORD_STATUS_INTERVAL_OFFSET[5:2]};
  localparam [6:0] WORD_ARM_TIME_OFFSET = `DGN_CH_ARM_TIME;
  localparam [4:0] WORD_ARM_TIME = {1'b0, WORD_ARM_TIME_OFFSET[5:2]};
  localparam [6:0] WORD_INIT_CARRIER_OFFSET = `DGN_CH_INIT_CARRIER;
  localparam [4:0] WORD_INIT_CARRIER = {1'b0, WORD_INIT_CARRIER_OFFSET[5:2]};
  localparam [6:0] WORD_INIT_CODE_RATE_OFFSET = `DGN_CH_INIT_CODE_RATE;
  localparam [4:0] WORD_INIT_CODE_RATE = {1'b0, WORD_INIT_CODE_RATE_OFFSET[5:2]};
  localparam [6:0] WORD_INIT_CODE_PHASE_OFFSET = `DGN_CH_INIT_CODE_PHASE;
  localparam [4:0] WORD_INIT_CODE_PHASE = {1'b0, WORD_INIT_CODE_PHASE_OFFSET[5:2]};
  localparam [6:0] WORD_INIT_DATA_OFFSET = `DGN_CH_INIT_DATA;
  localparam [4:0] WORD_INIT_DATA = {1'b0, WORD_INIT_DATA_OFFSET[5:2]};
  localparam [6:0] WORD_INIT_PILOT_OFFSET = `DGN_CH_INIT_PILOT;
  localparam [4:0] WORD_INIT_PILOT = {1'b0, WORD_INIT_PILOT_OFFSET[5:2]};
  localparam [6:0] WORD_INIT_SECONDARY_OFFSET = `DGN_CH_INIT_SECONDARY;
  localparam [4:0] WORD_INIT_SECONDARY = {1'b0, WORD_INIT_SECONDARY_OFFSET[5:2]};
  localparam [6:0] WORD_PULLIN_OFFSET = `DGN_CH_PULLIN_CONFIG;
  localparam [4:0] WORD_PULLIN = {1'b0, WORD_PULLIN_OFFSET[5:2]};
  localparam [4:0] WORD_START_CARRIER = 5'd16;
  localparam [4:0] WORD_START_CODE = 5'd17;
  localparam [4:0] WORD_ARMED_TIME = 5'd18;
  localparam [4:0] WORD_PENDING_CARRIER = 5'd19;
  localparam [4:0] WORD_PENDING_CODE = 5'd20;
  localparam [4:0] WORD_CN0 = 5'd21;

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_READ = 3'd1;
  localparam [2:0] C_ARM = 3'd2;
  localparam [2:0] C_STOP = 3'd3;
  localparam [2:0] C_RATE = 3'd4;
  localparam [2:0] C_MODE_READ = 3'd5;
  localparam [2:0] C_MODE = 3'd6;

  localparam [4:0] B_IDLE = 5'd0;
  localparam [4:0] B_RESULT_READ = 5'd1;
  localparam [4:0] B_RESULT_WAIT = 5'd2;
  localparam [4:0] B_RESULT_COUNT = 5'd3;
  localparam [4:0] B_RESULT_PUSH = 5'd4;
  localparam [4:0] B_RESULT_DONE = 5'd5;
  localparam [4:0] B_TRACK_READ = 5'd6;
  localparam [4:0] B_TRACK_WAIT = 5'd7;
  localparam [4:0] B_TRACK_PUSH = 5'd8;
  localparam [4:0] B_JOB_READ = 5'd9;
  localparam [4:0] B_JOB_WAIT = 5'd10;
  localparam [4:0] B_JOB_LOAD = 5'd11;
  localparam [4:0] B_RESULT_SAVE = 5'd12;
  localparam [4:0] B_LOCK_PUSH = 5'd13;
  localparam [4:0] B_MOVE = 5'd14;
  localparam [4:0] B_MOVE_PUSH = 5'd15;
  localparam [4:0] B_FALLBACK = 5'd16;
  localparam [4:0] B_FALLBACK_RATES = 5'd17;
  localparam [4:0] B_FALLBACK_PUSH = 5'd18;
  localparam [4:0] B_OP = 5'd19;
  localparam [4:0] B_OP_WAIT = 5'd20;

  // transitions carried by a loop job of pull-in or NH sync
  localparam [1:0] MOVE_NH_SYNC = 2'd1;
  localparam [1:0] MOVE_TRACK = 2'd2;
  localparam [1:0] MOVE_FALLBACK = 2'd3;

  // loop jobs of the executor
  localparam [1:0] EXEC_INIT = 2'd0;
  localparam [1:0] EXEC_STOP = 2'd1;
  localparam [1:0] EXEC_RESUME = 2'd2;

  // handoff reads, the last one releases the arm
  localparam [2:0] LAST_READ = 3'd7;
  localparam [2:0] LAST_MODE_READ = 3'd3;
  localparam [2:0] LAST_WRITE = 3'd6;
  // a MISSED event reaches the port two clocks after the ARM completes
  localparam [1:0] MISSED_WINDOW = 2'd2;

  // per-channel state
  reg [`DGN_STATE_W-1:0] state_reg[0:CHANNELS-1];
  reg [`DGN_GEN_W-1:0] generation_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] missed_reg;
  reg [CHANNELS-1:0] late_reg;
  reg [`DGN_TP_W-1:0] interval_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] records_reg;
  reg [CHANNELS-1:0] loop_reg;
  reg [`DGN_JOB_FLAGS_W-1:0] flags_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] track_pending_reg;
  reg [CHANNELS-1:0] job_pending_reg;
  reg [1:0] job_kind_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] locked_reg;
  reg [CHANNELS-1:0] inverted_reg;
  reg [CHANNELS-1:0] pilot_synced_reg;
  reg [CHANNELS-1:0] data_synced_reg;
  reg [CHANNELS-1:0] pullin_start_reg;
  reg [CHANNELS-1:0] symbols_reg;

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_flat
      assign state[g*`DGN_STATE_W+:`DGN_STATE_W] = state_reg[g];
      assign generation[g*`DGN_GEN_W+:`DGN_GEN_W] = generation_reg[g];
      assign interval[g*`DGN_TP_W+:`DGN_TP_W] = interval_reg[g];
      assign job_flags[g*`DGN_JOB_FLAGS_W+:`DGN_JOB_FLAGS_W] = flags_reg[g];
    end
  endgenerate

  assign missed_arm = missed_reg;
  assign loop_late = late_reg;
  assign records_enable = records_reg;
  assign loop_enable = loop_reg;
  assign job_pending = job_pending_reg;
  assign locked = locked_reg;
  assign inverted = inverted_reg;
  assign pilot_synced = pilot_synced_reg;
  assign data_synced = data_synced_reg;
  assign symbols_enable = symbols_reg;

  function [`DGN_CHANNEL_W-1:0] lane_channel;
    input [LANE_W-1:0] lane_number;
    input [`DGN_SLOT_W-1:0] slot;
    begin
      lane_channel = ({{(`DGN_CHANNEL_W - LANE_W) {1'b0}}, lane_number} << SLOT_BITS) |
          {{(`DGN_CHANNEL_W - `DGN_SLOT_W) {1'b0}}, slot & SLOT_MASK};
    end
  endfunction

  function [`DGN_DATA_W-1:0] status_word;
    input [`DGN_PERIOD_LOW_W-1:0] period;
    input [`DGN_STATE_W-1:0] channel_state;
    input [`DGN_GEN_W-1:0] channel_generation;
    input lock;
    input missed;
    input late;
    begin
      status_word = {period, 5'd0, late, missed, lock, channel_generation, 1'b0, channel_state};
    end
  endfunction

  function running_state;
    input [`DGN_STATE_W-1:0] channel_state;
    begin
      running_state = (channel_state == `DGN_STATE_PULLIN) ||
          (channel_state == `DGN_STATE_NH_SYNC) || (channel_state == `DGN_STATE_TRACK);
    end
  endfunction

  // lowest set bit of a channel mask
  function [`DGN_CHANNEL_W-1:0] first_channel;
    input [CHANNELS-1:0] mask;
    integer index;
    begin
      first_channel = {`DGN_CHANNEL_W{1'b0}};
      for (index = CHANNELS - 1; index >= 0; index = index - 1) begin
        if (mask[index]) first_channel = index[`DGN_CHANNEL_W-1:0];
      end
    end
  endfunction

  // command executor
  reg [2:0] cmd_state_reg;
  reg [2:0] cmd_state_next;
  reg [`DGN_CHANNEL_W-1:0] cmd_channel_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] cmd_period_reg;
  reg cmd_running_reg;
  reg [2:0] read_step_reg;
  reg [2:0] write_step_reg;
  reg writes_done_reg;
  reg armed_pushed_reg;
  reg ctl_done_reg;
  reg [1:0] settle_reg;
  reg missed_seen_reg;
  reg idle_pushed_reg;
  reg rates_valid_reg;
  reg cn0_asked_reg;
  reg cn0_valid_reg;
  reg [`DGN_CN0_W-1:0] cmd_cn0_reg;
  reg mode_applied_reg;
  reg mode_pushed_reg;
  reg mode_op_reg;

  // background work: results, Track records, loop job loads, fallbacks
  reg [4:0] bg_state_reg;
  reg [4:0] bg_state_next;
  reg [`DGN_CHANNEL_W-1:0] bg_channel_reg;
  reg [`DGN_CHANNEL_W-1:0] bg_channel_next;
  reg [`DGN_GEN_W-1:0] bg_generation_reg;
  reg [1:0] bg_step_reg;
  reg [1:0] bg_step_next;
  reg [`DGN_PERIOD_LOW_W-1:0] count_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] status_interval_reg;
  reg [1:0] fallback_reg;
  reg [`DGN_RATE_W-1:0] start_carrier_reg;
  reg [`DGN_RATE_W-1:0] start_code_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] armed_period_reg;
  reg [RATES_W-1:0] fallback_rates_reg;
  reg bg_op_half_reg;
  reg bg_op_stop_reg;

  // lane control payload
  reg [LANES-1:0] ctl_valid_reg;
  reg [`DGN_LANE_OP_W-1:0] ctl_op_reg;
  reg [`DGN_SLOT_W-1:0] ctl_slot_reg;
  reg [`DGN_GEN_W-1:0] ctl_generation_reg;
  reg [`DGN_RATE_W-1:0] ctl_carrier_reg;
  reg [`DGN_RATE_W-1:0] ctl_code_reg;
  reg [`DGN_PHASE_W-1:0] ctl_phase_reg;
  reg [2*`DGN_LFSR_W-1:0] ctl_data_reg;
  reg [2*`DGN_LFSR_W-1:0] ctl_pilot_reg;
  reg [2*`DGN_SEC_INDEX_W-1:0] ctl_secondary_reg;
  reg [31:0] ctl_arm_reg;
  reg [`DGN_SPACING_W-1:0] ctl_spacing_reg;
  reg ctl_half_reg;
  reg [1:0] ctl_mask_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] ctl_period_reg;
  reg op_busy_reg;

  // loop job payload
  reg exec_valid_reg;
  reg [`DGN_JOB_TYPE_W-1:0] exec_type_reg;
  reg [`DGN_CHANNEL_W-1:0] exec_channel_reg;
  reg [`DGN_GEN_W-1:0] exec_generation_reg;
  reg [`DGN_JOB_FLAGS_W-1:0] exec_flags_reg;
  reg [`DGN_RATE_W-1:0] exec_carrier_reg;
  reg [`DGN_RATE_W-1:0] exec_code_reg;

  reg state_change_reg;
  reg lock_change_reg;
  reg missed_event_reg;
  reg clear_valid_reg;
  reg clear_skip_reg;
  reg [`DGN_CHANNEL_W-1:0] clear_channel_reg;

  // read data capture
  reg cap_valid_reg;
  reg cap_command_reg;
  reg [4:0] cap_word_reg;
  reg [`DGN_CHANNEL_W-1:0] cap_channel_reg;

  // staging memory requests
  reg cmd_ram_request;
  reg cmd_ram_write;
  reg [4:0] cmd_ram_word;
  reg [`DGN_DATA_W-1:0] cmd_ram_wdata;
  reg bg_ram_request;
  reg bg_ram_write;
  reg [4:0] bg_ram_word;
  reg [`DGN_DATA_W-1:0] bg_ram_wdata;
  reg [4:0] handoff_word;
  wire cmd_ram_grant = cmd_ram_request && m_ram_grant;
  wire bg_ram_grant = bg_ram_request && !cmd_ram_request && m_ram_grant;

  // command decode, a command waits for a lane operation of the background work
  wire command_stop = s_command_kind == `DGN_COMMAND_STOP;
  wire command_mode = s_command_kind == `DGN_COMMAND_MODE;
  wire cmd_idle = cmd_state_reg == C_IDLE;
  wire cmd_start = cmd_idle && s_command_valid && !op_busy_reg;
  wire cmd_change_start = cmd_start && !command_mode;
  wire cmd_active = (cmd_state_reg == C_READ) || (cmd_state_reg == C_ARM) ||
      (cmd_state_reg == C_STOP) || (cmd_state_reg == C_MODE_READ) || (cmd_state_reg == C_MODE);
  wire [`DGN_CHANNEL_W-1:0] start_channel = s_command_channel;
  wire [`DGN_GEN_W-1:0] start_generation = generation_reg[start_channel] + 1'b1;
  wire [`DGN_STATE_W-1:0] start_state = command_stop ? `DGN_STATE_IDLE : `DGN_STATE_ARMED;
  wire [LANE_W-1:0] cmd_lane = cmd_channel_reg[SLOT_BITS+:LANE_W];
  wire [`DGN_SLOT_W-1:0] cmd_slot = cmd_channel_reg[`DGN_SLOT_W-1:0] & SLOT_MASK;
  wire [`DGN_GEN_W-1:0] cmd_generation = generation_reg[cmd_channel_reg];
  wire ctl_done = |(ctl_valid_reg & m_ctl_ready);
  wire rate_start = cmd_idle && !s_command_valid && s_rate_valid && !op_busy_reg;

  // events, taken from every lane in the clock they appear
  wire [`DGN_CHANNEL_W-1:0] event_channel[0:LANES-1];
  wire [LANES-1:0] event_start;
  wire [LANES-1:0] event_missed;
  wire [LANES-1:0] event_late;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_event
      localparam [LANE_W-1:0] LANE_INDEX = g;
      wire [`DGN_LANE_EVENT_W-1:0] kind = s_event_type[g*`DGN_LANE_EVENT_W+:`DGN_LANE_EVENT_W];
      wire armed = state_reg[event_channel[g]] == `DGN_STATE_ARMED;
      wire current = s_event_valid[g] &&
          (s_event_generation[g*`DGN_GEN_W+:`DGN_GEN_W] == generation_reg[event_channel[g]]);
      assign event_channel[g] = lane_channel(
          LANE_INDEX, s_event_channel[g*`DGN_SLOT_W+:`DGN_SLOT_W]
      );
      assign event_start[g] = current && armed && (kind == `DGN_LANE_EVENT_START);
      assign event_missed[g] = current && armed && (kind == `DGN_LANE_EVENT_MISSED);
      assign event_late[g] = current && (kind == `DGN_LANE_EVENT_LATE);
    end
  endgenerate

  wire missed_now = s_event_valid[cmd_lane] &&
      (s_event_type[cmd_lane*`DGN_LANE_EVENT_W+:`DGN_LANE_EVENT_W] == `DGN_LANE_EVENT_MISSED) &&
      (s_event_channel[cmd_lane*`DGN_SLOT_W+:`DGN_SLOT_W] == cmd_slot) &&
      (s_event_generation[cmd_lane*`DGN_GEN_W+:`DGN_GEN_W] == cmd_generation);
  wire missed_any = missed_now || missed_seen_reg;

  assign s_event_ready = s_event_valid;

  // status pushes, the executor goes first
  wire bg_current;
  wire bg_stale;
  wire result_current;
  wire window_closed = ctl_done_reg && (settle_reg <= 2'd1);
  wire cmd_armed_push = (cmd_state_reg == C_ARM) && rates_valid_reg && !armed_pushed_reg;
  wire cmd_idle_push = ((cmd_state_reg == C_ARM) && armed_pushed_reg && window_closed &&
                        missed_any && !idle_pushed_reg) ||
      ((cmd_state_reg == C_STOP) && cmd_running_reg && rates_valid_reg && cn0_valid_reg &&
       !idle_pushed_reg);
  wire cmd_mode_push = (cmd_state_reg == C_MODE) && mode_applied_reg && !mode_pushed_reg;
  wire cmd_push = cmd_armed_push || cmd_idle_push || cmd_mode_push;
  wire bg_push = (((bg_state_reg == B_RESULT_PUSH) || (bg_state_reg == B_LOCK_PUSH) ||
                   (bg_state_reg == B_MOVE_PUSH)) && result_current) ||
      ((bg_state_reg == B_FALLBACK_PUSH) && !bg_stale) ||
      ((bg_state_reg == B_TRACK_PUSH) && bg_current);
  wire cmd_push_done = cmd_push && m_status_ready;
  wire bg_push_done = bg_push && !cmd_push && m_status_ready;

  // latest status rates of each channel, read back by an Idle record
  wire [RATES_W-1:0] latest_rates;
  reg [`DGN_RATE_W-1:0] push_carrier;
  reg [`DGN_RATE_W-1:0] push_code;
  reg [`DGN_CN0_W-1:0] push_cn0;
  reg [`DGN_DATA_W-1:0] push_word;
  reg [`DGN_CHANNEL_W-1:0] push_channel;
  wire [`DGN_STATE_W-1:0] bg_state_now = state_reg[bg_channel_reg];
  wire [`DGN_GEN_W-1:0] bg_generation_now = generation_reg[bg_channel_reg];

  always @(*) begin
    push_channel = cmd_channel_reg;
    push_carrier = ctl_carrier_reg;
    push_code = ctl_code_reg;
    push_cn0 = {`DGN_CN0_W{1'b0}};
    push_word = status_word(cmd_period_reg, `DGN_STATE_ARMED, cmd_generation, 1'b0, 1'b0, 1'b0);
    if (cmd_idle_push) begin
      if (cmd_state_reg == C_STOP) begin
        push_carrier = latest_rates[0+:`DGN_RATE_W];
        push_code = latest_rates[`DGN_RATE_W+:`DGN_RATE_W];
        push_cn0 = cmd_cn0_reg;
      end
      push_word = status_word(
        s_frame_period,
        `DGN_STATE_IDLE,
        cmd_generation,
        1'b0,
        (cmd_state_reg == C_ARM) || missed_reg[cmd_channel_reg],
        late_reg[cmd_channel_reg]
      );
    end else if (cmd_mode_push) begin
      push_cn0 = cmd_cn0_reg;
      push_word = status_word(
        s_frame_period,
        state_reg[cmd_channel_reg],
        cmd_generation,
        locked_reg[cmd_channel_reg],
        missed_reg[cmd_channel_reg],
        late_reg[cmd_channel_reg]
      );
    end else if (!cmd_push) begin
      push_channel = bg_channel_reg;
      push_carrier = s_result_carrier_rate;
      push_code = s_result_code_rate;
      push_cn0 = s_result_cn0;
      push_word = status_word(
        s_result_period,
        bg_state_now,
        bg_generation_now,
        locked_reg[bg_channel_reg],
        missed_reg[bg_channel_reg],
        late_reg[bg_channel_reg]
      );
      if (bg_state_reg == B_FALLBACK_PUSH) begin
        push_carrier = fallback_rates_reg[0+:`DGN_RATE_W];
        push_code = fallback_rates_reg[`DGN_RATE_W+:`DGN_RATE_W];
      end else if (bg_state_reg == B_TRACK_PUSH) begin
        push_carrier = start_carrier_reg;
        push_code = start_code_reg;
        push_cn0 = {`DGN_CN0_W{1'b0}};
        push_word = status_word(
          armed_period_reg,
          bg_state_now,
          bg_generation_reg,
          locked_reg[bg_channel_reg],
          missed_reg[bg_channel_reg],
          late_reg[bg_channel_reg]
        );
      end
    end
  end

  assign m_status_valid = cmd_push || bg_push;
  assign m_status_channel = push_channel;
  assign m_status_word = push_word;
  assign m_status_carrier = push_carrier;
  assign m_status_code = push_code;
  assign m_status_cn0 = push_cn0;

  wire status_done = cmd_push_done || bg_push_done;
  wire idle_pushed = idle_pushed_reg || (cmd_idle_push && cmd_push_done);

  // read again every clock until the Idle record is out, the data lasts one clock only;
  // a stop fallback reads when the executor does not
  wire rates_read = (cmd_state_reg == C_STOP) && cmd_running_reg && !idle_pushed;
  wire fallback_read = (bg_state_reg == B_FALLBACK) && !rates_read;
  reg  fallback_read_reg;


  // a macro, where flops with their read mux cost about 3,000 cells
  dgn_ram_1r1w #(
      .DEPTH (CHANNELS),
      .WIDTH (RATES_W),
      .ADDR_W(`DGN_CHANNEL_W),
      .MACROS(1)
  ) u_latest_rates (
      .clk    (clk),
      .rd_en  (rates_read || fallback_read),
      .rd_addr(rates_read ? cmd_channel_reg : bg_channel_reg),
      .rd_data(latest_rates),
      .wr_en  (status_done),
      .wr_addr(push_channel),
      .wr_data({push_code, push_carrier}),
      .wr_mask({RATES_W{1'b1}})
  );

  // command executor
  wire mode_done = (cmd_state_reg == C_MODE) && mode_pushed_reg && mode_op_reg &&
      (ctl_done_reg || ctl_done);
  wire mode_skip = (cmd_state_reg == C_MODE_READ) && !cmd_running_reg;
  wire handoff_done = (cmd_state_reg == C_ARM) && writes_done_reg && armed_pushed_reg &&
      window_closed && (!missed_any || idle_pushed);
  wire stop_done = (cmd_state_reg == C_STOP) && (ctl_done_reg || ctl_done) &&
      (!cmd_running_reg || idle_pushed);
  wire cmd_done = handoff_done || stop_done || mode_done || mode_skip;
  wire mode_reads_done = cap_valid_reg && cap_command_reg && (cap_word_reg == WORD_CN0);
  wire mode_apply = (cmd_state_reg == C_MODE) && !mode_applied_reg;
  wire mode_pullin = pullin_start_reg[cmd_channel_reg];

  always @(*) begin
    cmd_state_next = cmd_state_reg;
    case (cmd_state_reg)
      C_IDLE: begin
        if (cmd_start) begin
          cmd_state_next = command_stop ? C_STOP : command_mode ? C_MODE_READ : C_READ;
        end else if (rate_start) begin
          cmd_state_next = C_RATE;
        end
      end
      C_READ: if (cmd_ram_grant && (read_step_reg == LAST_READ)) cmd_state_next = C_ARM;
      C_MODE_READ: begin
        if (mode_skip) cmd_state_next = C_IDLE;
        else if (mode_reads_done) cmd_state_next = C_MODE;
      end
      C_ARM, C_STOP, C_MODE: if (cmd_done) cmd_state_next = C_IDLE;
      C_RATE: if (ctl_done) cmd_state_next = C_IDLE;
      default: cmd_state_next = C_IDLE;
    endcase
  end

  assign s_command_ready = cmd_done;
  assign s_rate_ready = (cmd_state_reg == C_RATE) && ctl_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_state_reg <= C_IDLE;
      read_step_reg <= 3'd0;
      write_step_reg <= 3'd0;
      writes_done_reg <= 1'b0;
      armed_pushed_reg <= 1'b0;
      ctl_done_reg <= 1'b0;
      settle_reg <= 2'd0;
      missed_seen_reg <= 1'b0;
      idle_pushed_reg <= 1'b0;
      rates_valid_reg <= 1'b0;
      cn0_asked_reg <= 1'b0;
      cn0_valid_reg <= 1'b0;
      mode_applied_reg <= 1'b0;
      mode_pushed_reg <= 1'b0;
      mode_op_reg <= 1'b0;
    end else begin
      cmd_state_reg <= cmd_state_next;
      if (cmd_start) begin
        read_step_reg <= cmd_ram_grant ? 3'd1 : 3'd0;
        write_step_reg <= 3'd0;
        writes_done_reg <= 1'b0;
        armed_pushed_reg <= 1'b0;
        ctl_done_reg <= 1'b0;
        settle_reg <= 2'd0;
        missed_seen_reg <= 1'b0;
        idle_pushed_reg <= 1'b0;
        rates_valid_reg <= 1'b0;
        cn0_asked_reg <= 1'b0;
        cn0_valid_reg <= 1'b0;
        mode_applied_reg <= 1'b0;
        mode_pushed_reg <= 1'b0;
        mode_op_reg <= 1'b0;
      end else begin
        if (((cmd_state_reg == C_READ) || (cmd_state_reg == C_MODE_READ)) && cmd_ram_grant) begin
          read_step_reg <= read_step_reg + 1'b1;
        end
        if ((cmd_state_reg == C_ARM) && cmd_ram_grant) begin
          write_step_reg <= write_step_reg + 1'b1;
          if (write_step_reg == LAST_WRITE) writes_done_reg <= 1'b1;
        end
        if ((cmd_state_reg == C_STOP) && cmd_ram_grant) cn0_asked_reg <= 1'b1;
        if (cap_valid_reg && cap_command_reg && (cap_word_reg == WORD_CN0)) cn0_valid_reg <= 1'b1;
        if (ctl_done) begin
          ctl_done_reg <= 1'b1;
          settle_reg   <= MISSED_WINDOW;
        end else if (settle_reg != 2'd0) begin
          settle_reg <= settle_reg - 1'b1;
        end
        if (missed_now && (cmd_state_reg == C_ARM)) missed_seen_reg <= 1'b1;
        if (cmd_armed_push && cmd_push_done) armed_pushed_reg <= 1'b1;
        if (cmd_idle_push && cmd_push_done) idle_pushed_reg <= 1'b1;
        if (cmd_mode_push && cmd_push_done) mode_pushed_reg <= 1'b1;
        if (mode_apply) mode_applied_reg <= 1'b1;
        if (mode_apply) mode_op_reg <= 1'b1;
        // start rates are in the payload once the INIT_CODE_RATE read has landed
        if (cap_valid_reg && cap_command_reg && (cap_word_reg == WORD_INIT_CODE_RATE)) begin
          rates_valid_reg <= 1'b1;
        end
        if ((cmd_state_reg == C_STOP) && !rates_valid_reg) rates_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_start) begin
      cmd_channel_reg <= start_channel;
      cmd_period_reg <= s_frame_period;
      cmd_running_reg <= command_mode ? running_state(
          state_reg[start_channel]
      ) : (state_reg[start_channel] != `DGN_STATE_IDLE);
    end
  end

  // staging memory, the executor goes first
  always @(*) begin
    if (cmd_state_reg == C_MODE_READ) begin
      case (read_step_reg)
        3'd0: handoff_word = WORD_CONFIG;
        3'd1: handoff_word = WORD_PENDING_CARRIER;
        3'd2: handoff_word = WORD_PENDING_CODE;
        default: handoff_word = WORD_CN0;
      endcase
    end else begin
      case (cmd_start ? 3'd0 : read_step_reg)
        3'd0: handoff_word = WORD_CONFIG;
        3'd1: handoff_word = WORD_ARM_TIME;
        3'd2: handoff_word = WORD_INIT_CARRIER;
        3'd3: handoff_word = WORD_INIT_CODE_RATE;
        3'd4: handoff_word = WORD_INIT_CODE_PHASE;
        3'd5: handoff_word = WORD_INIT_DATA;
        3'd6: handoff_word = WORD_INIT_PILOT;
        default: handoff_word = WORD_INIT_SECONDARY;
      endcase
    end
  end

  always @(*) begin
    cmd_ram_request = 1'b0;
    cmd_ram_write = 1'b0;
    cmd_ram_word = handoff_word;
    cmd_ram_wdata = {`DGN_DATA_W{1'b0}};
    if ((cmd_start && !command_stop && !command_mode) || (cmd_state_reg == C_READ) ||
        ((cmd_state_reg == C_MODE_READ) && cmd_running_reg && (read_step_reg <= LAST_MODE_READ))) begin
      cmd_ram_request = 1'b1;
    end else if ((cmd_state_reg == C_STOP) && cmd_running_reg && !cn0_asked_reg) begin
      cmd_ram_request = 1'b1;
      cmd_ram_word = WORD_CN0;
    end else if ((cmd_state_reg == C_ARM) && !writes_done_reg) begin
      cmd_ram_request = 1'b1;
      cmd_ram_write   = 1'b1;
      case (write_step_reg)
        3'd0: begin
          cmd_ram_word  = WORD_START_CARRIER;
          cmd_ram_wdata = ctl_carrier_reg;
        end
        3'd1: begin
          cmd_ram_word  = WORD_START_CODE;
          cmd_ram_wdata = ctl_code_reg;
        end
        3'd2: begin
          cmd_ram_word  = WORD_ARMED_TIME;
          cmd_ram_wdata = ctl_arm_reg;
        end
        3'd3: begin
          cmd_ram_word  = WORD_PENDING_CARRIER;
          cmd_ram_wdata = ctl_carrier_reg;
        end
        3'd4: begin
          cmd_ram_word  = WORD_PENDING_CODE;
          cmd_ram_wdata = ctl_code_reg;
        end
        3'd5: cmd_ram_word = WORD_CN0;
        default: cmd_ram_word = WORD_COUNT;
      endcase
    end
  end

  wire [`DGN_CHANNEL_W-1:0] cmd_ram_channel = cmd_start ? start_channel : cmd_channel_reg;
  assign m_ram_request = cmd_ram_request || bg_ram_request;
  assign m_ram_write = cmd_ram_request ? cmd_ram_write : bg_ram_write;
  assign m_ram_row = cmd_ram_request ? {cmd_ram_channel, cmd_ram_word} :
      {bg_channel_reg, bg_ram_word};
  assign m_ram_wdata = cmd_ram_request ? cmd_ram_wdata : bg_ram_wdata;

  // read data capture
  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= (cmd_ram_grant && !cmd_ram_write) || (bg_ram_grant && !bg_ram_write);
    end
  end

  always @(posedge clk) begin
    cap_command_reg <= cmd_ram_request;
    cap_word_reg <= m_ram_row[4:0];
    cap_channel_reg <= m_ram_row[5+:`DGN_CHANNEL_W];
  end

  wire handoff_capture = cap_valid_reg && cap_command_reg && (cmd_state_reg != C_MODE_READ);
  wire mode_capture = cap_valid_reg && cap_command_reg && (cmd_state_reg == C_MODE_READ);

  always @(posedge clk) begin
    if (handoff_capture) begin
      case (cap_word_reg)
        WORD_CONFIG: ctl_spacing_reg <= ram_rdata[`DGN_CONFIG_SPACING];
        WORD_ARM_TIME: ctl_arm_reg <= ram_rdata;
        WORD_INIT_CARRIER: ctl_carrier_reg <= ram_rdata;
        WORD_INIT_CODE_RATE: ctl_code_reg <= ram_rdata;
        WORD_INIT_CODE_PHASE: ctl_phase_reg <= ram_rdata;
        WORD_INIT_DATA: ctl_data_reg <= {ram_rdata[16+:`DGN_LFSR_W], ram_rdata[0+:`DGN_LFSR_W]};
        WORD_INIT_PILOT: ctl_pilot_reg <= {ram_rdata[16+:`DGN_LFSR_W], ram_rdata[0+:`DGN_LFSR_W]};
        WORD_CN0: cmd_cn0_reg <= ram_rdata[`DGN_CN0_W-1:0];
        default: ;
      endcase
    end

    if (mode_capture) begin
      case (cap_word_reg)
        WORD_PENDING_CARRIER: ctl_carrier_reg <= ram_rdata;
        WORD_PENDING_CODE: ctl_code_reg <= ram_rdata;
        WORD_CN0: cmd_cn0_reg <= ram_rdata[`DGN_CN0_W-1:0];
        default: ;
      endcase
    end

    if (cap_valid_reg && !cap_command_reg) begin
      case (cap_word_reg)
        WORD_COUNT: count_reg <= ram_rdata[`DGN_PERIOD_LOW_W-1:0];
        WORD_STATUS_INTERVAL: status_interval_reg <= ram_rdata[`DGN_PERIOD_LOW_W-1:0];
        WORD_PULLIN: fallback_reg <= ram_rdata[17:16];
        WORD_START_CARRIER: start_carrier_reg <= ram_rdata;
        WORD_START_CODE: start_code_reg <= ram_rdata;
        WORD_ARMED_TIME: armed_period_reg <= ram_rdata[31:16];
        default: ;
      endcase
    end

    // host rate write
    if (rate_start) begin
      ctl_carrier_reg <= s_rate_carrier;
      ctl_code_reg <= s_rate_code;
    end
  end

  // lane control port: the executor, then the background work, then the sync engine
  wire op_free = cmd_idle && !s_command_valid && !s_rate_valid && (ctl_valid_reg == {LANES{1'b0}}) &&
      !op_busy_reg;
  wire bg_op_load = (bg_state_reg == B_OP) && op_free && !bg_stale;
  wire sync_op_load = s_op_valid && op_free && !(bg_state_reg == B_OP);
  wire [LANE_W-1:0] op_lane = bg_op_load ? bg_channel_reg[SLOT_BITS+:LANE_W] :
      s_op_channel[SLOT_BITS+:LANE_W];
  wire mode_op_load = mode_apply;
  integer lane;

  assign s_op_ready = sync_op_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_valid_reg <= {LANES{1'b0}};
      op_busy_reg   <= 1'b0;
    end else begin
      if (ctl_done) begin
        ctl_valid_reg <= {LANES{1'b0}};
        op_busy_reg   <= 1'b0;
      end
      if (bg_op_load || sync_op_load) op_busy_reg <= 1'b1;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (cmd_change_start && command_stop) begin
          ctl_valid_reg[lane] <= start_channel[SLOT_BITS+:LANE_W] == lane[LANE_W-1:0];
        end
        if (rate_start) begin
          ctl_valid_reg[lane] <= s_rate_channel[SLOT_BITS+:LANE_W] == lane[LANE_W-1:0];
        end
        if ((cmd_state_reg == C_READ) && cap_valid_reg && cap_command_reg &&
            (cap_word_reg == WORD_INIT_SECONDARY)) begin
          ctl_valid_reg[lane] <= cmd_lane == lane[LANE_W-1:0];
        end
        if ((cmd_state_reg == C_ARM) && cap_valid_reg && cap_command_reg &&
            (cap_word_reg == WORD_INIT_SECONDARY)) begin
          ctl_valid_reg[lane] <= cmd_lane == lane[LANE_W-1:0];
        end
        if (mode_op_load) ctl_valid_reg[lane] <= cmd_lane == lane[LANE_W-1:0];
        if (bg_op_load || sync_op_load) begin
          ctl_valid_reg[lane] <= op_lane == lane[LANE_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (handoff_capture && (cap_word_reg == WORD_CONFIG)) begin
      ctl_half_reg <= ram_rdata[`DGN_CONFIG_START_PULLIN];
    end
    if (handoff_capture && (cap_word_reg == WORD_INIT_SECONDARY)) begin
      ctl_secondary_reg <= {ram_rdata[8+:`DGN_SEC_INDEX_W], ram_rdata[0+:`DGN_SEC_INDEX_W]};
    end
    if (cmd_change_start) begin
      ctl_op_reg <= command_stop ? `DGN_LANE_OP_STOP : `DGN_LANE_OP_ARM;
      ctl_slot_reg <= start_channel[`DGN_SLOT_W-1:0] & SLOT_MASK;
      ctl_generation_reg <= start_generation;
    end else if (rate_start) begin
      ctl_op_reg <= `DGN_LANE_OP_RATE;
      ctl_slot_reg <= s_rate_channel[`DGN_SLOT_W-1:0] & SLOT_MASK;
      ctl_generation_reg <= generation_reg[s_rate_channel];
    end else if (mode_op_load) begin
      ctl_op_reg <= `DGN_LANE_OP_HALF_DUMP;
      ctl_slot_reg <= cmd_slot;
      ctl_generation_reg <= cmd_generation + 1'b1;
      ctl_half_reg <= mode_pullin;
    end else if (bg_op_load) begin
      ctl_op_reg <= bg_op_stop_reg ? `DGN_LANE_OP_STOP : `DGN_LANE_OP_HALF_DUMP;
      ctl_slot_reg <= bg_channel_reg[`DGN_SLOT_W-1:0] & SLOT_MASK;
      ctl_generation_reg <= generation_reg[bg_channel_reg];
      ctl_half_reg <= bg_op_half_reg;
    end else if (sync_op_load) begin
      ctl_op_reg <= `DGN_LANE_OP_SECONDARY;
      ctl_slot_reg <= s_op_channel[`DGN_SLOT_W-1:0] & SLOT_MASK;
      ctl_generation_reg <= generation_reg[s_op_channel];
      ctl_secondary_reg <= s_op_indices;
      ctl_mask_reg <= s_op_mask;
      ctl_period_reg <= s_op_period;
    end
  end

  assign m_ctl_valid = ctl_valid_reg;
  assign m_ctl_op = ctl_op_reg;
  assign m_ctl_channel = ctl_slot_reg;
  assign m_ctl_generation = ctl_generation_reg;
  assign m_ctl_carrier_rate = ctl_carrier_reg;
  assign m_ctl_code_rate = ctl_code_reg;
  assign m_ctl_code_phase = ctl_phase_reg;
  assign m_ctl_data_states = ctl_data_reg;
  assign m_ctl_pilot_states = ctl_pilot_reg;
  assign m_ctl_secondary = ctl_secondary_reg;
  assign m_ctl_arm_time = ctl_arm_reg;
  assign m_ctl_spacing = ctl_spacing_reg;
  assign m_ctl_half_dump = ctl_half_reg;
  assign m_ctl_secondary_mask = ctl_mask_reg;
  assign m_ctl_period = ctl_period_reg;

  // background work
  assign result_current = (s_result_generation == generation_reg[s_result_channel]) &&
      running_state(
      state_reg[s_result_channel]
  );
  wire bg_touched = (cmd_start && (start_channel == bg_channel_reg)) ||
      (cmd_active && (cmd_channel_reg == bg_channel_reg));
  wire [`DGN_PERIOD_LOW_W-1:0] count_plus = count_reg + 1'b1;
  wire status_due = (status_interval_reg != 0) && (count_plus >= status_interval_reg);
  wire [`DGN_CHANNEL_W-1:0] track_pick = first_channel(track_pending_reg);
  wire [`DGN_CHANNEL_W-1:0] job_pick = first_channel(job_pending_reg);
  wire lock_lost = s_result_lock_change && !s_result_lock;
  wire fall_now = lock_lost || (result_transition == MOVE_FALLBACK);

  assign bg_current = track_pending_reg[bg_channel_reg] &&
      (generation_reg[bg_channel_reg] == bg_generation_reg);

  // a command to the channel overrides its fallback or move in progress
  reg [`DGN_GEN_W-1:0] move_generation_reg;
  assign bg_stale = bg_touched || (generation_reg[bg_channel_reg] != move_generation_reg);

  always @(*) begin
    bg_state_next = bg_state_reg;
    bg_channel_next = bg_channel_reg;
    bg_step_next = bg_step_reg;
    bg_ram_request = 1'b0;
    bg_ram_write = 1'b0;
    bg_ram_word = WORD_COUNT;
    bg_ram_wdata = {`DGN_DATA_W{1'b0}};

    case (bg_state_reg)
      B_IDLE: begin
        bg_step_next = 2'd0;
        if (track_pending_reg != 0) begin
          bg_channel_next = track_pick;
          bg_state_next   = B_TRACK_READ;
        end else if (s_result_valid) begin
          bg_channel_next = s_result_channel;
          bg_state_next   = result_current ? B_RESULT_READ : B_RESULT_DONE;
        end else if ((job_pending_reg != 0) && !exec_valid_reg) begin
          bg_channel_next = job_pick;
          bg_state_next   = (job_kind_reg[job_pick] == EXEC_INIT) ? B_JOB_READ : B_JOB_LOAD;
        end
      end

      // count of loop jobs since the last periodic record, and the fallback policy
      B_RESULT_READ: begin
        bg_ram_request = 1'b1;
        case (bg_step_reg)
          2'd0: bg_ram_word = WORD_COUNT;
          2'd1: bg_ram_word = WORD_STATUS_INTERVAL;
          default: bg_ram_word = WORD_PULLIN;
        endcase
        if (bg_ram_grant) begin
          bg_step_next = bg_step_reg + 1'b1;
          if (bg_step_reg == 2'd2) bg_state_next = B_RESULT_WAIT;
        end
      end
      B_RESULT_WAIT: bg_state_next = B_RESULT_COUNT;
      B_RESULT_COUNT: begin
        bg_step_next = 2'd0;
        if (!result_current) begin
          bg_state_next = B_RESULT_DONE;
        end else begin
          bg_ram_request = 1'b1;
          bg_ram_write = 1'b1;
          bg_ram_word = WORD_COUNT;
          bg_ram_wdata = ((status_interval_reg == 0) || status_due) ? {`DGN_DATA_W{1'b0}} :
              {{(`DGN_DATA_W - `DGN_PERIOD_LOW_W) {1'b0}}, count_plus};
          if (bg_ram_grant) bg_state_next = B_RESULT_SAVE;
        end
      end

      // latest rates and C/N0, for a mode change and a stop
      B_RESULT_SAVE: begin
        if (!result_current) begin
          bg_state_next = B_RESULT_DONE;
        end else begin
          bg_ram_request = 1'b1;
          bg_ram_write   = 1'b1;
          case (bg_step_reg)
            2'd0: begin
              bg_ram_word  = WORD_PENDING_CARRIER;
              bg_ram_wdata = s_result_carrier_rate;
            end
            2'd1: begin
              bg_ram_word  = WORD_PENDING_CODE;
              bg_ram_wdata = s_result_code_rate;
            end
            default: begin
              bg_ram_word  = WORD_CN0;
              bg_ram_wdata = {{(`DGN_DATA_W - `DGN_CN0_W) {1'b0}}, s_result_cn0};
            end
          endcase
          if (bg_ram_grant) begin
            bg_step_next = bg_step_reg + 1'b1;
            if (bg_step_reg == 2'd2) begin
              bg_state_next = status_due ? B_RESULT_PUSH :
                  s_result_lock_change ? B_LOCK_PUSH : B_MOVE;
            end
          end
        end
      end
      B_RESULT_PUSH: begin
        if (!result_current) bg_state_next = B_RESULT_DONE;
        else if (bg_push_done) bg_state_next = s_result_lock_change ? B_LOCK_PUSH : B_MOVE;
      end
      B_LOCK_PUSH: begin
        if (!result_current) bg_state_next = B_RESULT_DONE;
        else if (bg_push_done) bg_state_next = B_MOVE;
      end

      // state change carried by the job, or a fallback
      B_MOVE: begin
        if (!result_current) bg_state_next = B_RESULT_DONE;
        else if (bg_touched) bg_state_next = B_MOVE;
        else if (fall_now) bg_state_next = B_FALLBACK;
        else if ((result_transition == MOVE_NH_SYNC) && (bg_state_now == `DGN_STATE_PULLIN))
          bg_state_next = B_MOVE_PUSH;
        else if ((result_transition == MOVE_TRACK) && (bg_state_now == `DGN_STATE_NH_SYNC))
          bg_state_next = B_MOVE_PUSH;
        else bg_state_next = B_RESULT_DONE;
      end
      B_MOVE_PUSH: begin
        if (!result_current) bg_state_next = B_RESULT_DONE;
        else if (bg_push_done)
          bg_state_next = (bg_state_now == `DGN_STATE_NH_SYNC) ? B_OP : B_RESULT_DONE;
      end
      B_FALLBACK: begin
        if (bg_stale) bg_state_next = B_RESULT_DONE;
        else if (fallback_read) bg_state_next = B_FALLBACK_RATES;
      end
      B_FALLBACK_RATES: bg_state_next = bg_stale ? B_RESULT_DONE : B_FALLBACK_PUSH;
      B_FALLBACK_PUSH: begin
        if (bg_stale) bg_state_next = B_RESULT_DONE;
        else if (bg_push_done) bg_state_next = B_OP;
      end
      B_OP: begin
        if (bg_stale) bg_state_next = B_RESULT_DONE;
        else if (bg_op_load) bg_state_next = B_OP_WAIT;
      end
      B_OP_WAIT: if (ctl_done) bg_state_next = B_RESULT_DONE;
      B_RESULT_DONE: bg_state_next = B_IDLE;

      // Track or Pull-in record: arm period and start rates
      B_TRACK_READ: begin
        bg_ram_request = 1'b1;
        case (bg_step_reg)
          2'd0: bg_ram_word = WORD_ARMED_TIME;
          2'd1: bg_ram_word = WORD_START_CARRIER;
          default: bg_ram_word = WORD_START_CODE;
        endcase
        if (bg_ram_grant) begin
          bg_step_next = bg_step_reg + 1'b1;
          if (bg_step_reg == 2'd2) bg_state_next = B_TRACK_WAIT;
        end
      end
      B_TRACK_WAIT: bg_state_next = B_TRACK_PUSH;
      B_TRACK_PUSH: if (!bg_current || bg_push_done) bg_state_next = B_IDLE;

      // INIT job: start rates
      B_JOB_READ: begin
        bg_ram_request = 1'b1;
        bg_ram_word = bg_step_reg[0] ? WORD_START_CODE : WORD_START_CARRIER;
        if (bg_ram_grant) begin
          bg_step_next = bg_step_reg + 1'b1;
          if (bg_step_reg[0]) bg_state_next = B_JOB_WAIT;
        end
        if (bg_touched) bg_state_next = B_IDLE;
      end
      B_JOB_WAIT: bg_state_next = bg_touched ? B_IDLE : B_JOB_LOAD;
      B_JOB_LOAD: bg_state_next = B_IDLE;

      default: bg_state_next = B_IDLE;
    endcase
  end

  wire job_load = (bg_state_reg == B_JOB_LOAD) && !bg_touched;
  // the fallback takes effect once its record is out of the way of the executor
  wire fallback_apply = (bg_state_reg == B_MOVE) && result_current && fall_now && !bg_touched;
  wire move_apply = (bg_state_reg == B_MOVE) && result_current && !fall_now && !bg_touched &&
      (((result_transition == MOVE_NH_SYNC) && (bg_state_now == `DGN_STATE_PULLIN)) ||
       ((result_transition == MOVE_TRACK) && (bg_state_now == `DGN_STATE_NH_SYNC)));
  wire [`DGN_STATE_W-1:0] fallback_state = (fallback_reg == `DGN_FALLBACK_STOP) ?
      `DGN_STATE_IDLE : (fallback_reg == `DGN_FALLBACK_CODE_ONLY) ? `DGN_STATE_TRACK :
      `DGN_STATE_PULLIN;

  always @(posedge clk) begin
    if (!rst_n) begin
      bg_state_reg <= B_IDLE;
      bg_channel_reg <= {`DGN_CHANNEL_W{1'b0}};
      bg_step_reg <= 2'd0;
      fallback_read_reg <= 1'b0;
    end else begin
      bg_state_reg <= bg_state_next;
      bg_channel_reg <= bg_channel_next;
      bg_step_reg <= bg_step_next;
      fallback_read_reg <= fallback_read;
    end
  end

  always @(posedge clk) begin
    if (bg_state_reg == B_IDLE) begin
      bg_generation_reg <= generation_reg[track_pick];
    end
    if (fallback_apply) move_generation_reg <= generation_reg[bg_channel_reg] + 1'b1;
    else if (move_apply) move_generation_reg <= generation_reg[bg_channel_reg];
    if (fallback_apply) begin
      bg_op_stop_reg <= fallback_reg == `DGN_FALLBACK_STOP;
      bg_op_half_reg <= fallback_reg == `DGN_FALLBACK_PULLIN;
    end else if (move_apply) begin
      bg_op_stop_reg <= 1'b0;
      bg_op_half_reg <= 1'b0;
    end
    // a stop reports the rates of the latest status record, the others the job's rates
    if (fallback_read_reg) begin
      fallback_rates_reg <= (fallback_reg == `DGN_FALLBACK_STOP) ? latest_rates :
          {s_result_code_rate, s_result_carrier_rate};
    end
  end

  assign s_result_ready = bg_state_reg == B_RESULT_DONE;

  // loop job payload, an INIT, STOP or RESUME of the channel's latest change
  always @(posedge clk) begin
    if (!rst_n) begin
      exec_valid_reg <= 1'b0;
    end else begin
      if (m_job_valid && m_job_ready) exec_valid_reg <= 1'b0;
      if (job_load) exec_valid_reg <= 1'b1;
    end
  end

  wire [1:0] load_kind = job_kind_reg[bg_channel_reg];

  always @(posedge clk) begin
    if (job_load) begin
      exec_type_reg <= (load_kind == EXEC_INIT) ? `DGN_JOB_INIT :
          (load_kind == EXEC_RESUME) ? `DGN_JOB_RESUME : `DGN_JOB_STOP;
      exec_channel_reg <= bg_channel_reg;
      exec_generation_reg <= generation_reg[bg_channel_reg];
      exec_flags_reg <= flags_reg[bg_channel_reg];
      exec_carrier_reg <= (load_kind == EXEC_INIT) ? start_carrier_reg : {`DGN_RATE_W{1'b0}};
      exec_code_reg <= (load_kind == EXEC_INIT) ? start_code_reg : {`DGN_RATE_W{1'b0}};
    end
  end

  assign m_job_valid = exec_valid_reg;
  assign m_job_type = exec_type_reg;
  assign m_job_channel = exec_channel_reg;
  assign m_job_generation = exec_generation_reg;
  assign m_job_flags = exec_flags_reg;
  assign m_job_init_carrier = exec_carrier_reg;
  assign m_job_init_code = exec_code_reg;

  // per-channel updates, a command overrides an event of the same clock
  integer channel;
  integer event_lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        state_reg[channel] <= `DGN_STATE_IDLE;
        generation_reg[channel] <= {`DGN_GEN_W{1'b0}};
        interval_reg[channel] <= {`DGN_TP_W{1'b0}};
        flags_reg[channel] <= {`DGN_JOB_FLAGS_W{1'b0}};
        job_kind_reg[channel] <= EXEC_STOP;
      end
      missed_reg <= {CHANNELS{1'b0}};
      late_reg <= {CHANNELS{1'b0}};
      records_reg <= {CHANNELS{1'b0}};
      loop_reg <= {CHANNELS{1'b0}};
      track_pending_reg <= {CHANNELS{1'b0}};
      job_pending_reg <= {CHANNELS{1'b0}};
      locked_reg <= {CHANNELS{1'b0}};
      inverted_reg <= {CHANNELS{1'b0}};
      pilot_synced_reg <= {CHANNELS{1'b0}};
      data_synced_reg <= {CHANNELS{1'b0}};
      pullin_start_reg <= {CHANNELS{1'b0}};
      symbols_reg <= {CHANNELS{1'b0}};
      state_change_reg <= 1'b0;
      lock_change_reg <= 1'b0;
      missed_event_reg <= 1'b0;
      clear_valid_reg <= 1'b0;
      clear_skip_reg <= 1'b0;
      clear_channel_reg <= {`DGN_CHANNEL_W{1'b0}};
    end else begin
      state_change_reg <= 1'b0;
      lock_change_reg  <= 1'b0;
      missed_event_reg <= 1'b0;
      clear_valid_reg  <= 1'b0;

      for (event_lane = 0; event_lane < LANES; event_lane = event_lane + 1) begin
        if (event_start[event_lane]) begin
          state_reg[event_channel[event_lane]] <= pullin_start_reg[event_channel[event_lane]] ?
              `DGN_STATE_PULLIN : `DGN_STATE_TRACK;
          track_pending_reg[event_channel[event_lane]] <= 1'b1;
          state_change_reg <= 1'b1;
        end
        if (event_missed[event_lane]) begin
          state_reg[event_channel[event_lane]] <= `DGN_STATE_IDLE;
          missed_reg[event_channel[event_lane]] <= 1'b1;
          missed_event_reg <= 1'b1;
          state_change_reg <= 1'b1;
        end
        if (event_late[event_lane]) late_reg[event_channel[event_lane]] <= 1'b1;
      end

      if (bg_state_reg == B_TRACK_PUSH) begin
        if (bg_push_done) track_pending_reg[bg_channel_reg] <= 1'b0;
      end

      if (job_load) job_pending_reg[bg_channel_reg] <= 1'b0;

      // synchronization results of the engine
      if (flag_valid && running_state(state_reg[flag_channel])) begin
        if (flag_pilot) begin
          pilot_synced_reg[flag_channel] <= 1'b1;
          inverted_reg[flag_channel] <= flag_inverted;
        end
        if (flag_data) data_synced_reg[flag_channel] <= 1'b1;
      end

      // lock from the loop, then the state change the job carries
      if ((bg_state_reg == B_RESULT_SAVE) && result_current && s_result_lock_change &&
          bg_ram_grant && (bg_step_reg == 2'd2)) begin
        locked_reg[bg_channel_reg] <= s_result_lock;
        lock_change_reg <= 1'b1;
      end

      if (move_apply) begin
        state_reg[bg_channel_reg] <= (result_transition == MOVE_TRACK) ? `DGN_STATE_TRACK :
            `DGN_STATE_NH_SYNC;
        state_change_reg <= 1'b1;
      end

      if (fallback_apply) begin
        generation_reg[bg_channel_reg] <= generation_reg[bg_channel_reg] + 1'b1;
        state_reg[bg_channel_reg] <= fallback_state;
        state_change_reg <= 1'b1;
        clear_valid_reg <= 1'b1;
        clear_skip_reg <= 1'b0;
        clear_channel_reg <= bg_channel_reg;
        job_pending_reg[bg_channel_reg] <= 1'b1;
        job_kind_reg[bg_channel_reg] <= (fallback_reg == `DGN_FALLBACK_STOP) ? EXEC_STOP :
            EXEC_RESUME;
        if (locked_reg[bg_channel_reg]) lock_change_reg <= 1'b1;
        locked_reg[bg_channel_reg] <= 1'b0;
        if (fallback_reg == `DGN_FALLBACK_CODE_ONLY) begin
          flags_reg[bg_channel_reg][`DGN_JOB_TRACK_MODE] <= `DGN_TRACK_CODE_ONLY;
        end
        if (fallback_reg == `DGN_FALLBACK_PULLIN) begin
          inverted_reg[bg_channel_reg] <= 1'b0;
          pilot_synced_reg[bg_channel_reg] <= 1'b0;
          data_synced_reg[bg_channel_reg] <= 1'b0;
        end
      end

      if (cmd_change_start) begin
        generation_reg[start_channel] <= start_generation;
        state_reg[start_channel] <= start_state;
        track_pending_reg[start_channel] <= 1'b0;
        clear_valid_reg <= 1'b1;
        clear_skip_reg <= 1'b0;
        clear_channel_reg <= start_channel;
        locked_reg[start_channel] <= 1'b0;
        if (state_reg[start_channel] != start_state) state_change_reg <= 1'b1;
        if (!command_stop) begin
          missed_reg[start_channel] <= 1'b0;
          late_reg[start_channel] <= 1'b0;
          inverted_reg[start_channel] <= 1'b0;
          pilot_synced_reg[start_channel] <= 1'b0;
          data_synced_reg[start_channel] <= 1'b0;
        end
      end

      // mode change: as a fallback, with the new CONFIG, and the period under way skipped
      if (mode_apply) begin
        generation_reg[cmd_channel_reg] <= cmd_generation + 1'b1;
        state_reg[cmd_channel_reg] <= mode_pullin ? `DGN_STATE_PULLIN : `DGN_STATE_TRACK;
        state_change_reg <= 1'b1;
        clear_valid_reg <= 1'b1;
        clear_skip_reg <= 1'b1;
        clear_channel_reg <= cmd_channel_reg;
        job_pending_reg[cmd_channel_reg] <= 1'b1;
        job_kind_reg[cmd_channel_reg] <= EXEC_RESUME;
        if (locked_reg[cmd_channel_reg]) lock_change_reg <= 1'b1;
        locked_reg[cmd_channel_reg] <= 1'b0;
        if (mode_pullin) begin
          inverted_reg[cmd_channel_reg] <= 1'b0;
          pilot_synced_reg[cmd_channel_reg] <= 1'b0;
          data_synced_reg[cmd_channel_reg] <= 1'b0;
        end
      end

      if (cap_valid_reg && cap_command_reg && (cap_word_reg == WORD_CONFIG)) begin
        interval_reg[cap_channel_reg] <= ram_rdata[`DGN_CONFIG_TP];
        records_reg[cap_channel_reg] <= ram_rdata[`DGN_CONFIG_RECORDS];
        loop_reg[cap_channel_reg] <= ram_rdata[`DGN_CONFIG_LOOP];
        pullin_start_reg[cap_channel_reg] <= ram_rdata[`DGN_CONFIG_START_PULLIN];
        symbols_reg[cap_channel_reg] <= ram_rdata[`DGN_CONFIG_SYMBOLS];
        flags_reg[cap_channel_reg] <= {
          ram_rdata[`DGN_CONFIG_TRACK_MODE],
          ram_rdata[`DGN_CONFIG_CODE_ORDER2],
          ram_rdata[`DGN_CONFIG_CARRIER_ORDER3],
          ram_rdata[`DGN_CONFIG_CARRIER_AIDED]
        };
      end

      // a handoff without LOOP still sends STOP, so jobs of the old generation are dropped
      if (handoff_done || stop_done) begin
        job_pending_reg[cmd_channel_reg] <= 1'b1;
        job_kind_reg[cmd_channel_reg] <= ((cmd_state_reg == C_ARM) && loop_reg[cmd_channel_reg]) ?
            EXEC_INIT : EXEC_STOP;
      end
    end
  end

  assign m_clear_valid = clear_valid_reg;
  assign m_clear_channel = clear_channel_reg;
  assign m_clear_skip = clear_skip_reg;
  assign state_change_event = state_change_reg;
  assign lock_change_event = lock_change_reg;
  assign missed_arm_event = missed_event_reg;

endmodule
