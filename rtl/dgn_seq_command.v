`include "dgn_defs.vh"

module dgn_seq_command #(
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

    input  wire                       s_handoff_valid,
    output wire                       s_handoff_ready,
    input  wire [ `DGN_CHANNEL_W-1:0] s_handoff_channel,
    input  wire [     `DGN_GEN_W-1:0] s_handoff_generation,
    input  wire                       s_handoff_detected,
    input  wire [    `DGN_RATE_W-1:0] s_handoff_carrier_rate,
    input  wire [    `DGN_RATE_W-1:0] s_handoff_code_rate,
    input  wire [`DGN_ARM_TIME_W-1:0] s_handoff_arm_time,
    input  wire [  2*`DGN_LFSR_W-1:0] s_handoff_data_states,
    input  wire [  2*`DGN_LFSR_W-1:0] s_handoff_pilot_states,

    input  wire                          s_op_valid,
    output wire                          s_op_ready,
    input  wire [    `DGN_CHANNEL_W-1:0] s_op_channel,
    input  wire [                   1:0] s_op_mask,
    input  wire [2*`DGN_SEC_INDEX_W-1:0] s_op_indices,
    input  wire [ `DGN_PERIOD_LOW_W-1:0] s_op_period,

    input wire [                  LANES-1:0] s_event_valid,
    input wire [LANES*`DGN_LANE_EVENT_W-1:0] s_event_type,
    input wire [      LANES*`DGN_SLOT_W-1:0] s_event_channel,
    input wire [       LANES*`DGN_GEN_W-1:0] s_event_generation,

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

    output wire                      m_ram_request,
    output wire                      m_ram_write,
    output wire [`DGN_CHANNEL_W-1:0] m_ram_channel,
    output wire [               4:0] m_ram_word,
    output wire [   `DGN_DATA_W-1:0] m_ram_wdata,
    input  wire                      m_ram_grant,
    input  wire                      capture_valid,
    input  wire                      capture_command,
    input  wire [               4:0] capture_word,
    input  wire [   `DGN_DATA_W-1:0] ram_rdata,

    output wire                      m_push_valid,
    input  wire                      m_push_ready,
    output reg  [`DGN_CHANNEL_W-1:0] m_push_channel,
    output reg  [   `DGN_DATA_W-1:0] m_push_word,
    output reg  [   `DGN_RATE_W-1:0] m_push_carrier,
    output reg  [   `DGN_RATE_W-1:0] m_push_code,
    output reg  [    `DGN_CN0_W-1:0] m_push_cn0,
    output wire                      rates_read,
    input  wire [ 2*`DGN_RATE_W-1:0] latest_rates,

    input  wire                      op_request,
    input  wire                      op_stale,
    input  wire [`DGN_CHANNEL_W-1:0] op_channel,
    input  wire                      op_stop,
    input  wire                      op_half,
    output wire                      op_accept,
    output wire                      ctl_done,

    input wire [LANES*LANE_CHANNELS*`DGN_STATE_W-1:0] state,
    input wire [  LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] generation,
    input wire [             LANES*LANE_CHANNELS-1:0] missed_arm,
    input wire [             LANES*LANE_CHANNELS-1:0] loop_late,
    input wire [             LANES*LANE_CHANNELS-1:0] locked,
    input wire [             LANES*LANE_CHANNELS-1:0] pullin_start,

    output wire                        command_start,
    output wire                        change_start,
    output wire                        command_stop,
    output wire [  `DGN_CHANNEL_W-1:0] start_channel,
    output wire                        executor_active,
    output wire [  `DGN_CHANNEL_W-1:0] executor_channel,
    output wire                        mode_apply,
    output wire                        command_done,
    output wire                        command_arm,
    output wire                        command_pullin,
    output wire                        host_row_write,
    output wire [`DGN_CHANNEL_W+4-1:0] host_row,
    output wire                        config_valid
);

  localparam CHANNELS = LANES * LANE_CHANNELS;
  localparam SLOT_BITS = $clog2(LANE_CHANNELS);
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer SLOT_LIMIT = LANE_CHANNELS - 1;
  localparam [`DGN_SLOT_W-1:0] SLOT_MASK = SLOT_LIMIT[`DGN_SLOT_W-1:0];

  // staging rows of a channel: host registers at their offset over four, then rows of
  // the sequencer's own from 16 on
  localparam [4:0] WORD_COUNT = 5'd0;
  localparam [6:0] WORD_CONFIG_OFFSET = `DGN_CH_CONFIG;
  localparam [4:0] WORD_CONFIG = {1'b0, WORD_CONFIG_OFFSET[5:2]};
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
  localparam [2:0] C_INIT_WRITE = 3'd7;

  // handoff reads, the last one releases the arm
  localparam [2:0] LAST_READ = 3'd7;
  localparam [2:0] LAST_MODE_READ = 3'd3;
  localparam [2:0] LAST_WRITE = 3'd6;
  localparam [2:0] LAST_INIT_WRITE = 3'd5;
  // a MISSED event reaches the port two clocks after the ARM completes
  localparam [1:0] MISSED_WINDOW = 2'd2;

  // per-channel state of the channels unit
  wire [`DGN_STATE_W-1:0] state_of[0:CHANNELS-1];
  wire [`DGN_GEN_W-1:0] generation_of[0:CHANNELS-1];

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_view
      assign state_of[g] = state[g*`DGN_STATE_W+:`DGN_STATE_W];
      assign generation_of[g] = generation[g*`DGN_GEN_W+:`DGN_GEN_W];
    end
  endgenerate

  `include "dgn_seq_status.vh"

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
  reg cmd_host_reg;
  reg cmd_automatic_reg;
  reg launch_reg;
  reg launch_stop_reg;
  reg handoff_checked_reg;
  reg handoff_ready_reg;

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

  // staging memory requests
  reg cmd_ram_request;
  reg cmd_ram_write;
  reg [4:0] cmd_ram_word;
  reg [`DGN_DATA_W-1:0] cmd_ram_wdata;
  reg [4:0] handoff_word;
  wire cmd_ram_grant = cmd_ram_request && m_ram_grant;
  wire cap_valid_reg = capture_valid;
  wire cap_command_reg = capture_command;
  wire [4:0] cap_word_reg = capture_word;

  // command sources in order: a checked handoff of the engine, a new one, the host. A
  // handoff holds the channel while its generation is checked and its INIT rows are written,
  // then starts as a STOP or an ARM. A command waits for a lane operation of the background
  // work.
  wire cmd_idle = cmd_state_reg == C_IDLE;
  wire cmd_free = cmd_idle && !op_busy_reg;
  wire handoff_take = cmd_free && !launch_reg && !handoff_ready_reg && s_handoff_valid;
  wire handoff_check = (cmd_state_reg == C_INIT_WRITE) && !handoff_checked_reg;
  wire handoff_current = s_handoff_generation == generation_of[cmd_channel_reg];
  wire host_start = cmd_free && !launch_reg && !s_handoff_valid && s_command_valid;
  wire cmd_start = launch_reg ? cmd_free : host_start;
  wire [1:0] start_kind = !launch_reg ? s_command_kind :
      launch_stop_reg ? `DGN_COMMAND_STOP : `DGN_COMMAND_HANDOFF;
  assign start_channel = launch_reg ? cmd_channel_reg :
      s_handoff_valid ? s_handoff_channel : s_command_channel;
  assign command_stop = start_kind == `DGN_COMMAND_STOP;
  wire command_mode = start_kind == `DGN_COMMAND_MODE;
  wire cmd_change_start = cmd_start && !command_mode;
  wire arm_start = launch_reg ? (cmd_free && !launch_stop_reg) :
      (host_start && (s_command_kind == `DGN_COMMAND_HANDOFF));
  wire cmd_active = (cmd_state_reg == C_READ) || (cmd_state_reg == C_ARM) ||
      (cmd_state_reg == C_STOP) || (cmd_state_reg == C_MODE_READ) || (cmd_state_reg == C_MODE) ||
      (cmd_state_reg == C_INIT_WRITE);
  wire start_waiting = s_command_valid || s_handoff_valid || launch_reg;
  wire init_writes_done = (handoff_check && handoff_current && !s_handoff_detected) ||
      ((cmd_state_reg == C_INIT_WRITE) && cmd_ram_grant && (write_step_reg == LAST_INIT_WRITE));

  wire [`DGN_GEN_W-1:0] start_generation = generation_of[start_channel] + 1'b1;
  wire [LANE_W-1:0] cmd_lane = cmd_channel_reg[SLOT_BITS+:LANE_W];
  wire [`DGN_SLOT_W-1:0] cmd_slot = cmd_channel_reg[`DGN_SLOT_W-1:0] & SLOT_MASK;
  wire [`DGN_GEN_W-1:0] cmd_generation = generation_of[cmd_channel_reg];
  assign ctl_done = |(ctl_valid_reg & m_ctl_ready);
  wire rate_start = cmd_free && !start_waiting && s_rate_valid;

  wire missed_now = s_event_valid[cmd_lane] &&
      (s_event_type[cmd_lane*`DGN_LANE_EVENT_W+:`DGN_LANE_EVENT_W] == `DGN_LANE_EVENT_MISSED) &&
      (s_event_channel[cmd_lane*`DGN_SLOT_W+:`DGN_SLOT_W] == cmd_slot) &&
      (s_event_generation[cmd_lane*`DGN_GEN_W+:`DGN_GEN_W] == cmd_generation);
  wire missed_any = missed_now || missed_seen_reg;

  // status pushes
  wire window_closed = ctl_done_reg && (settle_reg <= 2'd1);
  wire cmd_armed_push = (cmd_state_reg == C_ARM) && rates_valid_reg && !armed_pushed_reg;
  wire cmd_idle_push = ((cmd_state_reg == C_ARM) && armed_pushed_reg && window_closed &&
                        missed_any && !idle_pushed_reg) ||
      ((cmd_state_reg == C_STOP) && cmd_running_reg && rates_valid_reg && cn0_valid_reg &&
       !idle_pushed_reg);
  wire cmd_mode_push = (cmd_state_reg == C_MODE) && mode_applied_reg && !mode_pushed_reg;
  wire cmd_push = cmd_armed_push || cmd_idle_push || cmd_mode_push;
  wire cmd_push_done = cmd_push && m_push_ready;

  always @(*) begin
    m_push_channel = cmd_channel_reg;
    m_push_carrier = ctl_carrier_reg;
    m_push_code = ctl_code_reg;
    m_push_cn0 = {`DGN_CN0_W{1'b0}};
    m_push_word = status_word(cmd_period_reg, `DGN_STATE_ARMED, cmd_generation, 1'b0, 1'b0, 1'b0);
    if (cmd_idle_push) begin
      if (cmd_state_reg == C_STOP) begin
        m_push_carrier = latest_rates[0+:`DGN_RATE_W];
        m_push_code = latest_rates[`DGN_RATE_W+:`DGN_RATE_W];
        m_push_cn0 = cmd_cn0_reg;
      end
      m_push_word = status_word(
        s_frame_period,
        `DGN_STATE_IDLE,
        cmd_generation,
        1'b0,
        (cmd_state_reg == C_ARM) || missed_arm[cmd_channel_reg],
        loop_late[cmd_channel_reg]
      );
    end else if (cmd_mode_push) begin
      m_push_cn0 = cmd_cn0_reg;
      m_push_word = status_word(
        s_frame_period,
        state_of[cmd_channel_reg],
        cmd_generation,
        locked[cmd_channel_reg],
        missed_arm[cmd_channel_reg],
        loop_late[cmd_channel_reg]
      );
    end
  end

  assign m_push_valid = cmd_push;
  wire idle_pushed = idle_pushed_reg || (cmd_idle_push && cmd_push_done);

  // read again every clock until the Idle record is out, the data lasts one clock only
  assign rates_read = (cmd_state_reg == C_STOP) && cmd_running_reg && !idle_pushed;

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
  assign mode_apply = (cmd_state_reg == C_MODE) && !mode_applied_reg;
  wire mode_pullin = pullin_start[cmd_channel_reg];

  always @(*) begin
    cmd_state_next = cmd_state_reg;
    case (cmd_state_reg)
      C_IDLE: begin
        if (cmd_start) begin
          cmd_state_next = command_stop ? C_STOP : command_mode ? C_MODE_READ : C_READ;
        end else if (handoff_take) begin
          cmd_state_next = C_INIT_WRITE;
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
      C_INIT_WRITE: begin
        if ((handoff_check && !handoff_current) || init_writes_done) cmd_state_next = C_IDLE;
      end
      default: cmd_state_next = C_IDLE;
    endcase
  end

  assign s_command_ready = cmd_done && cmd_host_reg;
  assign s_handoff_ready = handoff_ready_reg;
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
      launch_reg <= 1'b0;
      launch_stop_reg <= 1'b0;
      handoff_checked_reg <= 1'b0;
      handoff_ready_reg <= 1'b0;
      cmd_host_reg <= 1'b0;
      cmd_automatic_reg <= 1'b0;
    end else begin
      cmd_state_reg <= cmd_state_next;

      // handoff of the engine, accepted once dropped or started
      if (init_writes_done) launch_reg <= 1'b1;
      else if (cmd_start) launch_reg <= 1'b0;
      if (handoff_take) begin
        handoff_checked_reg <= 1'b0;
        write_step_reg <= 3'd0;
      end else if (handoff_check) begin
        handoff_checked_reg <= 1'b1;
        launch_stop_reg <= !s_handoff_detected;
      end
      handoff_ready_reg <= (handoff_check && !handoff_current) || (cmd_start && launch_reg);

      if (cmd_start) begin
        cmd_host_reg <= host_start;
        cmd_automatic_reg <= launch_reg && !launch_stop_reg;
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
        if (((cmd_state_reg == C_ARM) || (cmd_state_reg == C_INIT_WRITE)) && cmd_ram_grant) begin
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
          state_of[start_channel]
      ) || (state_of[start_channel] == `DGN_STATE_REACQUIRE) :
          (state_of[start_channel] != `DGN_STATE_IDLE);
    end
    if (handoff_take) cmd_channel_reg <= s_handoff_channel;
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
      case (arm_start ? 3'd0 : read_step_reg)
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

  // INIT_DATA_STATES and INIT_PILOT_STATES layout
  function [`DGN_DATA_W-1:0] lfsr_word;
    input [2*`DGN_LFSR_W-1:0] states;
    begin
      lfsr_word = {
        {(16 - `DGN_LFSR_W) {1'b0}},
        states[`DGN_LFSR_W+:`DGN_LFSR_W],
        {(16 - `DGN_LFSR_W) {1'b0}},
        states[0+:`DGN_LFSR_W]
      };
    end
  endfunction

  always @(*) begin
    cmd_ram_request = 1'b0;
    cmd_ram_write = 1'b0;
    cmd_ram_word = handoff_word;
    cmd_ram_wdata = {`DGN_DATA_W{1'b0}};
    if (arm_start || (cmd_state_reg == C_READ) ||
        ((cmd_state_reg == C_MODE_READ) && cmd_running_reg && (read_step_reg <= LAST_MODE_READ))) begin
      cmd_ram_request = 1'b1;
    end else if ((cmd_state_reg == C_STOP) && cmd_running_reg && !cn0_asked_reg) begin
      cmd_ram_request = 1'b1;
      cmd_ram_word = WORD_CN0;
    end else if ((cmd_state_reg == C_INIT_WRITE) && handoff_checked_reg) begin
      cmd_ram_request = 1'b1;
      cmd_ram_write   = 1'b1;
      case (write_step_reg)
        3'd0: begin
          cmd_ram_word  = WORD_INIT_CARRIER;
          cmd_ram_wdata = s_handoff_carrier_rate;
        end
        3'd1: begin
          cmd_ram_word  = WORD_INIT_CODE_RATE;
          cmd_ram_wdata = s_handoff_code_rate;
        end
        3'd2: cmd_ram_word = WORD_INIT_CODE_PHASE;
        3'd3: begin
          cmd_ram_word  = WORD_ARM_TIME;
          cmd_ram_wdata = s_handoff_arm_time;
        end
        3'd4: begin
          cmd_ram_word  = WORD_INIT_DATA;
          cmd_ram_wdata = lfsr_word(s_handoff_data_states);
        end
        default: begin
          cmd_ram_word  = WORD_INIT_PILOT;
          cmd_ram_wdata = lfsr_word(s_handoff_pilot_states);
        end
      endcase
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

  assign m_ram_request = cmd_ram_request;
  assign m_ram_write = cmd_ram_write;
  assign m_ram_channel = arm_start ? start_channel : cmd_channel_reg;
  assign m_ram_word = cmd_ram_word;
  assign m_ram_wdata = cmd_ram_wdata;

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

    // host rate write
    if (rate_start) begin
      ctl_carrier_reg <= s_rate_carrier;
      ctl_code_reg <= s_rate_code;
    end
  end

  // lane control port: the executor, then the background work, then the sync engine
  wire op_free = cmd_idle && !start_waiting && !s_rate_valid &&
      (ctl_valid_reg == {LANES{1'b0}}) && !op_busy_reg;
  wire bg_op_load = op_request && op_free && !op_stale;
  wire sync_op_load = s_op_valid && op_free && !op_request;
  wire [LANE_W-1:0] op_lane = bg_op_load ? op_channel[SLOT_BITS+:LANE_W] :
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
      ctl_half_reg <= ram_rdata[`DGN_CONFIG_START_PULLIN] || cmd_automatic_reg;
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
      ctl_generation_reg <= generation_of[s_rate_channel];
    end else if (mode_op_load) begin
      ctl_op_reg <= `DGN_LANE_OP_HALF_DUMP;
      ctl_slot_reg <= cmd_slot;
      ctl_generation_reg <= cmd_generation + 1'b1;
      ctl_half_reg <= mode_pullin;
    end else if (bg_op_load) begin
      ctl_op_reg <= op_stop ? `DGN_LANE_OP_STOP : `DGN_LANE_OP_HALF_DUMP;
      ctl_slot_reg <= op_channel[`DGN_SLOT_W-1:0] & SLOT_MASK;
      ctl_generation_reg <= generation_of[op_channel];
      ctl_half_reg <= op_half;
    end else if (sync_op_load) begin
      ctl_op_reg <= `DGN_LANE_OP_SECONDARY;
      ctl_slot_reg <= s_op_channel[`DGN_SLOT_W-1:0] & SLOT_MASK;
      ctl_generation_reg <= generation_of[s_op_channel];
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

  assign op_accept = bg_op_load;
  assign command_start = cmd_start || handoff_take;
  assign change_start = cmd_change_start;
  assign executor_active = cmd_active;
  assign executor_channel = cmd_channel_reg;
  assign command_done = handoff_done || stop_done;
  assign command_arm = cmd_state_reg == C_ARM;
  assign command_pullin = cmd_automatic_reg;
  assign host_row_write = (cmd_state_reg == C_INIT_WRITE) && handoff_checked_reg;
  assign host_row = {cmd_channel_reg, cmd_ram_word[3:0]};
  assign config_valid = cap_valid_reg && cap_command_reg && (cap_word_reg == WORD_CONFIG);

endmodule
