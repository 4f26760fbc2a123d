`include "dgn_defs.vh"

module dgn_seq_channels #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input wire [                  LANES-1:0] s_event_valid,
    input wire [LANES*`DGN_LANE_EVENT_W-1:0] s_event_type,
    input wire [      LANES*`DGN_SLOT_W-1:0] s_event_channel,
    input wire [       LANES*`DGN_GEN_W-1:0] s_event_generation,

    input wire                      command_start,
    input wire                      command_stop,
    input wire [`DGN_CHANNEL_W-1:0] command_channel,
    input wire                      mode_apply,
    input wire                      command_done,
    input wire                      command_arm,
    input wire [`DGN_CHANNEL_W-1:0] executor_channel,

    input wire                        config_valid,
    input wire [  `DGN_CHANNEL_W-1:0] config_channel,
    input wire [       `DGN_TP_W-1:0] config_interval,
    input wire [`DGN_JOB_FLAGS_W-1:0] config_flags,
    input wire                        config_records,
    input wire                        config_loop,
    input wire                        config_pullin,
    input wire                        config_symbols,

    input wire [`DGN_CHANNEL_W-1:0] work_channel,
    input wire                      track_done,
    input wire                      job_load,
    input wire                      lock_write,
    input wire                      lock_value,
    input wire                      move_apply,
    input wire                      move_track,
    input wire                      fallback_apply,
    input wire [               1:0] fallback,

    input wire                      flag_valid,
    input wire [`DGN_CHANNEL_W-1:0] flag_channel,
    input wire                      flag_pilot,
    input wire                      flag_data,
    input wire                      flag_inverted,

    output wire [    LANES*LANE_CHANNELS*`DGN_STATE_W-1:0] state,
    output wire [      LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] generation,
    output wire [                 LANES*LANE_CHANNELS-1:0] missed_arm,
    output wire [                 LANES*LANE_CHANNELS-1:0] loop_late,
    output wire [       LANES*LANE_CHANNELS*`DGN_TP_W-1:0] interval,
    output wire [                 LANES*LANE_CHANNELS-1:0] records_enable,
    output wire [                 LANES*LANE_CHANNELS-1:0] loop_enable,
    output wire [LANES*LANE_CHANNELS*`DGN_JOB_FLAGS_W-1:0] job_flags,
    output wire [                 LANES*LANE_CHANNELS-1:0] track_pending,
    output wire [                 LANES*LANE_CHANNELS-1:0] job_pending,
    output wire [               2*LANES*LANE_CHANNELS-1:0] job_kind,
    output wire [                 LANES*LANE_CHANNELS-1:0] locked,
    output wire [                 LANES*LANE_CHANNELS-1:0] inverted,
    output wire [                 LANES*LANE_CHANNELS-1:0] pilot_synced,
    output wire [                 LANES*LANE_CHANNELS-1:0] data_synced,
    output wire [                 LANES*LANE_CHANNELS-1:0] pullin_start,
    output wire [                 LANES*LANE_CHANNELS-1:0] symbols_enable,

    output wire                      m_clear_valid,
    output wire [`DGN_CHANNEL_W-1:0] m_clear_channel,
    output wire                      m_clear_skip,

    output wire state_change_event,
    output wire lock_change_event,
    output wire missed_arm_event
);

  localparam CHANNELS = LANES * LANE_CHANNELS;
  localparam SLOT_BITS = $clog2(LANE_CHANNELS);
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer SLOT_LIMIT = LANE_CHANNELS - 1;
  localparam [`DGN_SLOT_W-1:0] SLOT_MASK = SLOT_LIMIT[`DGN_SLOT_W-1:0];

  // loop jobs of the executor
  localparam [1:0] EXEC_INIT = 2'd0;
  localparam [1:0] EXEC_STOP = 2'd1;
  localparam [1:0] EXEC_RESUME = 2'd2;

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

  reg state_change_reg;
  reg lock_change_reg;
  reg missed_event_reg;
  reg clear_valid_reg;
  reg clear_skip_reg;
  reg [`DGN_CHANNEL_W-1:0] clear_channel_reg;

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_flat
      assign state[g*`DGN_STATE_W+:`DGN_STATE_W] = state_reg[g];
      assign generation[g*`DGN_GEN_W+:`DGN_GEN_W] = generation_reg[g];
      assign interval[g*`DGN_TP_W+:`DGN_TP_W] = interval_reg[g];
      assign job_flags[g*`DGN_JOB_FLAGS_W+:`DGN_JOB_FLAGS_W] = flags_reg[g];
      assign job_kind[g*2+:2] = job_kind_reg[g];
    end
  endgenerate

  assign missed_arm = missed_reg;
  assign loop_late = late_reg;
  assign records_enable = records_reg;
  assign loop_enable = loop_reg;
  assign track_pending = track_pending_reg;
  assign job_pending = job_pending_reg;
  assign locked = locked_reg;
  assign inverted = inverted_reg;
  assign pilot_synced = pilot_synced_reg;
  assign data_synced = data_synced_reg;
  assign pullin_start = pullin_start_reg;
  assign symbols_enable = symbols_reg;

  function [`DGN_CHANNEL_W-1:0] lane_channel;
    input [LANE_W-1:0] lane_number;
    input [`DGN_SLOT_W-1:0] slot;
    begin
      lane_channel = ({{(`DGN_CHANNEL_W - LANE_W) {1'b0}}, lane_number} << SLOT_BITS) |
          {{(`DGN_CHANNEL_W - `DGN_SLOT_W) {1'b0}}, slot & SLOT_MASK};
    end
  endfunction

  `include "dgn_seq_status.vh"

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

  // command and fallback targets
  wire [`DGN_GEN_W-1:0] start_generation = generation_reg[command_channel] + 1'b1;
  wire [`DGN_STATE_W-1:0] start_state = command_stop ? `DGN_STATE_IDLE : `DGN_STATE_ARMED;
  wire [`DGN_GEN_W-1:0] executor_generation = generation_reg[executor_channel];
  wire mode_pullin = pullin_start_reg[executor_channel];
  wire [`DGN_STATE_W-1:0] fallback_state = (fallback == `DGN_FALLBACK_STOP) ?
      `DGN_STATE_IDLE : (fallback == `DGN_FALLBACK_CODE_ONLY) ? `DGN_STATE_TRACK :
      (fallback == `DGN_FALLBACK_REACQUIRE) ? `DGN_STATE_REACQUIRE : `DGN_STATE_PULLIN;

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

      if (track_done) track_pending_reg[work_channel] <= 1'b0;

      if (job_load) job_pending_reg[work_channel] <= 1'b0;

      // synchronization results of the engine
      if (flag_valid && running_state(state_reg[flag_channel])) begin
        if (flag_pilot) begin
          pilot_synced_reg[flag_channel] <= 1'b1;
          inverted_reg[flag_channel] <= flag_inverted;
        end
        if (flag_data) data_synced_reg[flag_channel] <= 1'b1;
      end

      // lock from the loop, then the state change the job carries
      if (lock_write) begin
        locked_reg[work_channel] <= lock_value;
        lock_change_reg <= 1'b1;
      end

      if (move_apply) begin
        state_reg[work_channel] <= move_track ? `DGN_STATE_TRACK : `DGN_STATE_NH_SYNC;
        state_change_reg <= 1'b1;
      end

      if (fallback_apply) begin
        generation_reg[work_channel] <= generation_reg[work_channel] + 1'b1;
        state_reg[work_channel] <= fallback_state;
        state_change_reg <= 1'b1;
        clear_valid_reg <= 1'b1;
        clear_skip_reg <= 1'b0;
        clear_channel_reg <= work_channel;
        job_pending_reg[work_channel] <= 1'b1;
        job_kind_reg[work_channel] <= (fallback == `DGN_FALLBACK_STOP) ? EXEC_STOP : EXEC_RESUME;
        if (locked_reg[work_channel]) lock_change_reg <= 1'b1;
        locked_reg[work_channel] <= 1'b0;
        if (fallback == `DGN_FALLBACK_CODE_ONLY) begin
          flags_reg[work_channel][`DGN_JOB_TRACK_MODE] <= `DGN_TRACK_CODE_ONLY;
        end
        if (fallback == `DGN_FALLBACK_PULLIN) begin
          inverted_reg[work_channel] <= 1'b0;
          pilot_synced_reg[work_channel] <= 1'b0;
          data_synced_reg[work_channel] <= 1'b0;
        end
      end

      if (command_start) begin
        generation_reg[command_channel] <= start_generation;
        state_reg[command_channel] <= start_state;
        track_pending_reg[command_channel] <= 1'b0;
        clear_valid_reg <= 1'b1;
        clear_skip_reg <= 1'b0;
        clear_channel_reg <= command_channel;
        locked_reg[command_channel] <= 1'b0;
        if (state_reg[command_channel] != start_state) state_change_reg <= 1'b1;
        if (!command_stop) begin
          missed_reg[command_channel] <= 1'b0;
          late_reg[command_channel] <= 1'b0;
          inverted_reg[command_channel] <= 1'b0;
          pilot_synced_reg[command_channel] <= 1'b0;
          data_synced_reg[command_channel] <= 1'b0;
        end
      end

      // mode change: as a fallback, with the new CONFIG, and the period under way skipped
      if (mode_apply) begin
        generation_reg[executor_channel] <= executor_generation + 1'b1;
        state_reg[executor_channel] <= mode_pullin ? `DGN_STATE_PULLIN : `DGN_STATE_TRACK;
        state_change_reg <= 1'b1;
        clear_valid_reg <= 1'b1;
        clear_skip_reg <= 1'b1;
        clear_channel_reg <= executor_channel;
        job_pending_reg[executor_channel] <= 1'b1;
        job_kind_reg[executor_channel] <= EXEC_RESUME;
        if (locked_reg[executor_channel]) lock_change_reg <= 1'b1;
        locked_reg[executor_channel] <= 1'b0;
        if (mode_pullin) begin
          inverted_reg[executor_channel] <= 1'b0;
          pilot_synced_reg[executor_channel] <= 1'b0;
          data_synced_reg[executor_channel] <= 1'b0;
        end
      end

      if (config_valid) begin
        interval_reg[config_channel] <= config_interval;
        records_reg[config_channel] <= config_records;
        loop_reg[config_channel] <= config_loop;
        pullin_start_reg[config_channel] <= config_pullin;
        symbols_reg[config_channel] <= config_symbols;
        flags_reg[config_channel] <= config_flags;
      end

      // a handoff without LOOP still sends STOP, so jobs of the old generation are dropped
      if (command_done) begin
        job_pending_reg[executor_channel] <= 1'b1;
        job_kind_reg[executor_channel] <= (command_arm && loop_reg[executor_channel]) ?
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
