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
    input  wire                      s_command_stop,

    input  wire                      s_rate_valid,
    output wire                      s_rate_ready,
    input  wire [`DGN_CHANNEL_W-1:0] s_rate_channel,
    input  wire [   `DGN_RATE_W-1:0] s_rate_carrier,
    input  wire [   `DGN_RATE_W-1:0] s_rate_code,

    output wire                        m_ram_request,
    output wire                        m_ram_write,
    output wire [`DGN_CHANNEL_W+4-1:0] m_ram_row,
    output wire [     `DGN_DATA_W-1:0] m_ram_wdata,
    input  wire                        m_ram_grant,
    input  wire [     `DGN_DATA_W-1:0] ram_rdata,

    input  wire [                  LANES-1:0] s_event_valid,
    output wire [                  LANES-1:0] s_event_ready,
    input  wire [LANES*`DGN_LANE_EVENT_W-1:0] s_event_type,
    input  wire [      LANES*`DGN_SLOT_W-1:0] s_event_channel,
    input  wire [       LANES*`DGN_GEN_W-1:0] s_event_generation,

    input  wire                      s_result_valid,
    output wire                      s_result_ready,
    input  wire [`DGN_CHANNEL_W-1:0] s_result_channel,
    input  wire [    `DGN_GEN_W-1:0] s_result_generation,
    input  wire [   `DGN_RATE_W-1:0] s_result_carrier_rate,
    input  wire [   `DGN_RATE_W-1:0] s_result_code_rate,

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

    output wire                        m_job_valid,
    input  wire                        m_job_ready,
    output wire [ `DGN_JOB_TYPE_W-1:0] m_job_type,
    output wire [  `DGN_CHANNEL_W-1:0] m_job_channel,
    output wire [      `DGN_GEN_W-1:0] m_job_generation,
    output wire [`DGN_JOB_FLAGS_W-1:0] m_job_flags,
    output wire [     `DGN_RATE_W-1:0] m_job_init_carrier,
    output wire [     `DGN_RATE_W-1:0] m_job_init_code,

    input wire                         track_job_done,
    input wire [   `DGN_CHANNEL_W-1:0] track_job_channel,
    input wire [`DGN_PERIOD_LOW_W-1:0] track_job_period,

    output wire                      m_status_valid,
    input  wire                      m_status_ready,
    output wire [`DGN_CHANNEL_W-1:0] m_status_channel,
    output wire [   `DGN_DATA_W-1:0] m_status_word,
    output wire [   `DGN_RATE_W-1:0] m_status_carrier,
    output wire [   `DGN_RATE_W-1:0] m_status_code,

    output wire                      m_clear_valid,
    output wire [`DGN_CHANNEL_W-1:0] m_clear_channel,

    output wire [    LANES*LANE_CHANNELS*`DGN_STATE_W-1:0] state,
    output wire [      LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] generation,
    output wire [                 LANES*LANE_CHANNELS-1:0] missed_arm,
    output wire [                 LANES*LANE_CHANNELS-1:0] loop_late,
    output wire [       LANES*LANE_CHANNELS*`DGN_TP_W-1:0] interval,
    output wire [                 LANES*LANE_CHANNELS-1:0] records_enable,
    output wire [                 LANES*LANE_CHANNELS-1:0] loop_enable,
    output wire [LANES*LANE_CHANNELS*`DGN_JOB_FLAGS_W-1:0] job_flags,

    output wire state_change_event,
    output wire missed_arm_event
);

  localparam CHANNELS = LANES * LANE_CHANNELS;
  localparam SLOT_BITS = $clog2(LANE_CHANNELS);
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer SLOT_LIMIT = LANE_CHANNELS - 1;
  localparam [`DGN_SLOT_W-1:0] SLOT_MASK = SLOT_LIMIT[`DGN_SLOT_W-1:0];

  // staging rows, a channel's host registers sit at their offset over four
  localparam [3:0] WORD_COUNT = 4'd0;
  localparam [6:0] WORD_CONFIG_OFFSET = `DGN_CH_CONFIG;
  localparam [3:0] WORD_CONFIG = WORD_CONFIG_OFFSET[5:2];
  localparam [6:0] WORD_STATUS_INTERVAL_OFFSET = `DGN_CH_STATUS_INTERVAL;
  localparam [3:0] WORD_STATUS_INTERVAL = WORD_STATUS_INTERVAL_OFFSET[5:2];
  localparam [6:0] WORD_ARM_TIME_OFFSET = `DGN_CH_ARM_TIME;
  localparam [3:0] WORD_ARM_TIME = WORD_ARM_TIME_OFFSET[5:2];
  localparam [6:0] WORD_INIT_CARRIER_OFFSET = `DGN_CH_INIT_CARRIER;
  localparam [3:0] WORD_INIT_CARRIER = WORD_INIT_CARRIER_OFFSET[5:2];
  localparam [6:0] WORD_INIT_CODE_RATE_OFFSET = `DGN_CH_INIT_CODE_RATE;
  localparam [3:0] WORD_INIT_CODE_RATE = WORD_INIT_CODE_RATE_OFFSET[5:2];
  localparam [6:0] WORD_INIT_CODE_PHASE_OFFSET = `DGN_CH_INIT_CODE_PHASE;
  localparam [3:0] WORD_INIT_CODE_PHASE = WORD_INIT_CODE_PHASE_OFFSET[5:2];
  localparam [6:0] WORD_INIT_DATA_OFFSET = `DGN_CH_INIT_DATA;
  localparam [3:0] WORD_INIT_DATA = WORD_INIT_DATA_OFFSET[5:2];
  localparam [6:0] WORD_INIT_PILOT_OFFSET = `DGN_CH_INIT_PILOT;
  localparam [3:0] WORD_INIT_PILOT = WORD_INIT_PILOT_OFFSET[5:2];
  localparam [6:0] WORD_INIT_SECONDARY_OFFSET = `DGN_CH_INIT_SECONDARY;
  localparam [3:0] WORD_INIT_SECONDARY = WORD_INIT_SECONDARY_OFFSET[5:2];
  localparam [6:0] WORD_STATUS_CODE_OFFSET = `DGN_CH_RATE_CODE;
  localparam [3:0] WORD_STATUS_CODE = WORD_STATUS_CODE_OFFSET[5:2];
  localparam [6:0] WORD_STATUS_CARRIER_OFFSET = `DGN_CH_STATUS;
  localparam [3:0] WORD_STATUS_CARRIER = WORD_STATUS_CARRIER_OFFSET[5:2];
  localparam [3:0] WORD_START_CARRIER = 4'd13;
  localparam [3:0] WORD_START_CODE = 4'd14;
  localparam [3:0] WORD_ARMED_TIME = 4'd15;

  // where a read lands, handoff reads land at their own row number
  localparam [3:0] DEST_NONE = 4'd0;
  localparam [3:0] DEST_STATUS_PERIOD = 4'd2;
  localparam [3:0] DEST_STATUS_CARRIER = 4'd10;
  localparam [3:0] DEST_STATUS_CODE = 4'd11;
  localparam [3:0] DEST_COUNT = 4'd12;
  localparam [3:0] DEST_INTERVAL = 4'd13;

  localparam [4:0] X_IDLE = 5'd0;
  localparam [4:0] X_START_ARM = 5'd1;
  localparam [4:0] X_START_CARRIER = 5'd2;
  localparam [4:0] X_START_CODE = 5'd3;
  localparam [4:0] X_MISSED_CARRIER = 5'd4;
  localparam [4:0] X_MISSED_CODE = 5'd5;
  localparam [4:0] X_EVENT_DONE = 5'd6;
  localparam [4:0] X_RESULT_COUNT = 5'd7;
  localparam [4:0] X_RESULT_INTERVAL = 5'd8;
  localparam [4:0] X_RESULT_WAIT = 5'd9;
  localparam [4:0] X_RESULT_STORE_COUNT = 5'd10;
  localparam [4:0] X_RESULT_STORE_CARRIER = 5'd11;
  localparam [4:0] X_RESULT_STORE_CODE = 5'd12;
  localparam [4:0] X_RESULT_DONE = 5'd13;
  localparam [4:0] X_HANDOFF_OWN = 5'd14;
  localparam [4:0] X_HANDOFF_READ = 5'd15;
  localparam [4:0] X_HANDOFF_ARM = 5'd16;
  localparam [4:0] X_HANDOFF_WRITE = 5'd17;
  localparam [4:0] X_HANDOFF_WAIT = 5'd18;
  localparam [4:0] X_STOP_OWN = 5'd19;
  localparam [4:0] X_STOP_CARRIER = 5'd20;
  localparam [4:0] X_STOP_CODE = 5'd21;
  localparam [4:0] X_STOP_WAIT = 5'd22;
  localparam [4:0] X_JOB = 5'd23;
  localparam [4:0] X_STATUS = 5'd24;

  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_START = 2'd1;
  localparam [1:0] OP_MISSED = 2'd2;
  localparam [1:0] OP_RESULT = 2'd3;

  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_EXEC = 2'd1;
  localparam [1:0] OWNER_RATE = 2'd2;

  // per-channel state
  reg [`DGN_STATE_W-1:0] state_reg[0:CHANNELS-1];
  reg [`DGN_GEN_W-1:0] generation_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] missed_reg;
  reg [CHANNELS-1:0] late_reg;
  reg [`DGN_TP_W-1:0] interval_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] records_reg;
  reg [CHANNELS-1:0] loop_reg;
  reg [`DGN_JOB_FLAGS_W-1:0] flags_reg[0:CHANNELS-1];
  reg [`DGN_PERIOD_LOW_W-1:0] job_period_reg[0:CHANNELS-1];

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

  // executor
  reg [4:0] ex_state_reg;
  reg [4:0] ex_state_next;
  reg [1:0] ex_op_reg;
  reg [1:0] ex_op_next;
  reg [`DGN_CHANNEL_W-1:0] ex_channel_reg;
  reg [`DGN_CHANNEL_W-1:0] ex_channel_next;
  reg [LANE_W-1:0] ex_lane_reg;
  reg [LANE_W-1:0] ex_lane_next;
  reg [2:0] step_reg;
  reg [2:0] step_next;
  reg due_reg;
  reg due_next;

  reg cap_valid_reg;
  reg [3:0] cap_dest_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] count_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] status_interval_reg;

  // status record staging
  reg st_valid_reg;
  reg st_valid_next;
  reg [`DGN_CHANNEL_W-1:0] st_channel_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] st_period_reg;
  reg [`DGN_DATA_W-1:0] st_word_reg;
  reg [`DGN_RATE_W-1:0] st_carrier_reg;
  reg [`DGN_RATE_W-1:0] st_code_reg;

  // lane control payload
  reg [1:0] ctl_owner_reg;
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

  // loop job request
  reg job_valid_reg;
  reg [`DGN_JOB_TYPE_W-1:0] job_type_reg;

  reg state_change_reg;
  reg missed_event_reg;
  reg clear_valid_reg;

  function [`DGN_CHANNEL_W-1:0] lane_channel;
    input [LANE_W-1:0] lane;
    input [`DGN_SLOT_W-1:0] slot;
    begin
      lane_channel = ({{(`DGN_CHANNEL_W - LANE_W) {1'b0}}, lane} << SLOT_BITS) |
          {{(`DGN_CHANNEL_W - `DGN_SLOT_W) {1'b0}}, slot & SLOT_MASK};
    end
  endfunction

  // event and result decode
  reg event_found;
  reg [LANE_W-1:0] event_lane;
  integer lane_index;

  always @(*) begin
    event_found = 1'b0;
    event_lane  = 0;
    for (lane_index = LANES - 1; lane_index >= 0; lane_index = lane_index - 1) begin
      if (s_event_valid[lane_index]) begin
        event_found = 1'b1;
        event_lane  = lane_index[LANE_W-1:0];
      end
    end
  end

  wire [`DGN_SLOT_W-1:0] event_slot = s_event_channel[event_lane*`DGN_SLOT_W+:`DGN_SLOT_W];
  wire [`DGN_CHANNEL_W-1:0] event_channel = lane_channel(event_lane, event_slot);
  wire [`DGN_LANE_EVENT_W-1:0] event_type =
      s_event_type[event_lane*`DGN_LANE_EVENT_W+:`DGN_LANE_EVENT_W];
  wire event_current =
      s_event_generation[event_lane*`DGN_GEN_W+:`DGN_GEN_W] == generation_reg[event_channel];
  wire event_armed = state_reg[event_channel] == `DGN_STATE_ARMED;

  wire result_current = (s_result_generation == generation_reg[s_result_channel]) &&
      (state_reg[s_result_channel] == `DGN_STATE_TRACK);

  wire [`DGN_GEN_W-1:0] ex_generation = generation_reg[ex_channel_reg];
  wire [`DGN_GEN_W-1:0] ex_generation_next = ex_generation + 1'b1;
  wire [`DGN_STATE_W-1:0] ex_channel_state = state_reg[ex_channel_reg];
  wire [LANE_W-1:0] ex_channel_lane = ex_channel_reg[SLOT_BITS+:LANE_W];
  wire [LANE_W-1:0] rate_lane = s_rate_channel[SLOT_BITS+:LANE_W];

  wire ex_idle_free = (ex_state_reg == X_IDLE) && !st_valid_reg;
  wire ctl_done = |(ctl_valid_reg & m_ctl_ready);
  wire ctl_free = (ctl_owner_reg == OWNER_NONE) && !s_rate_valid;
  wire job_done = job_valid_reg && m_job_ready;

  wire [`DGN_PERIOD_LOW_W-1:0] count_plus = count_reg + 1'b1;

  function [`DGN_DATA_W-1:0] status_word;
    input [`DGN_PERIOD_LOW_W-1:0] period;
    input [`DGN_STATE_W-1:0] channel_state;
    input [`DGN_GEN_W-1:0] channel_generation;
    input missed;
    input late;
    begin
      status_word = {period, 5'd0, late, missed, 1'b0, channel_generation, 1'b0, channel_state};
    end
  endfunction

  // next state of the executor
  always @(*) begin
    ex_state_next   = ex_state_reg;
    ex_op_next      = ex_op_reg;
    ex_channel_next = ex_channel_reg;
    ex_lane_next    = ex_lane_reg;
    step_next       = step_reg;
    due_next        = due_reg;

    case (ex_state_reg)
      X_IDLE: begin
        step_next = 3'd0;
        if (!st_valid_reg) begin
          if (event_found) begin
            ex_lane_next = event_lane;
            ex_channel_next = event_channel;
            ex_op_next = OP_NONE;
            ex_state_next = X_EVENT_DONE;
            if (event_current && event_armed && (event_type == `DGN_LANE_EVENT_START)) begin
              ex_op_next = OP_START;
              ex_state_next = X_START_ARM;
            end else if (event_current && event_armed &&
                         (event_type == `DGN_LANE_EVENT_MISSED)) begin
              ex_op_next = OP_MISSED;
              ex_state_next = X_MISSED_CARRIER;
            end
          end else if (s_result_valid) begin
            ex_channel_next = s_result_channel;
            ex_op_next = result_current ? OP_RESULT : OP_NONE;
            ex_state_next = result_current ? X_RESULT_COUNT : X_RESULT_DONE;
          end else if (s_command_valid) begin
            ex_channel_next = s_command_channel;
            ex_state_next   = s_command_stop ? X_STOP_OWN : X_HANDOFF_OWN;
          end
        end
      end

      X_START_ARM: if (m_ram_grant) ex_state_next = X_START_CARRIER;
      X_START_CARRIER: if (m_ram_grant) ex_state_next = X_START_CODE;
      X_START_CODE: if (m_ram_grant) ex_state_next = X_EVENT_DONE;
      X_MISSED_CARRIER: if (m_ram_grant) ex_state_next = X_MISSED_CODE;
      X_MISSED_CODE: if (m_ram_grant) ex_state_next = X_EVENT_DONE;
      X_EVENT_DONE: ex_state_next = X_IDLE;

      X_RESULT_COUNT: if (m_ram_grant) ex_state_next = X_RESULT_INTERVAL;
      X_RESULT_INTERVAL: if (m_ram_grant) ex_state_next = X_RESULT_WAIT;
      X_RESULT_WAIT: ex_state_next = X_RESULT_STORE_COUNT;
      X_RESULT_STORE_COUNT: begin
        due_next = (status_interval_reg != 0) && (count_plus >= status_interval_reg);
        if (m_ram_grant) ex_state_next = due_next ? X_RESULT_STORE_CARRIER : X_RESULT_DONE;
      end
      X_RESULT_STORE_CARRIER: if (m_ram_grant) ex_state_next = X_RESULT_STORE_CODE;
      X_RESULT_STORE_CODE: if (m_ram_grant) ex_state_next = X_RESULT_DONE;
      X_RESULT_DONE: ex_state_next = X_IDLE;

      X_HANDOFF_OWN: begin
        due_next = 1'b1;
        if (ctl_free) ex_state_next = X_HANDOFF_READ;
      end
      X_HANDOFF_READ: begin
        if (m_ram_grant) begin
          step_next = step_reg + 1'b1;
          if (step_reg == 3'd7) ex_state_next = X_HANDOFF_ARM;
        end
      end
      X_HANDOFF_ARM:  ex_state_next = X_HANDOFF_WRITE;
      X_HANDOFF_WRITE: begin
        if (m_ram_grant) begin
          step_next = step_reg + 1'b1;
          if (step_reg == 3'd5) ex_state_next = X_HANDOFF_WAIT;
        end
      end
      X_HANDOFF_WAIT: if (ctl_valid_reg == 0) ex_state_next = X_JOB;

      X_STOP_OWN: begin
        due_next = ex_channel_state != `DGN_STATE_IDLE;
        if (ctl_free) ex_state_next = X_STOP_CARRIER;
      end
      X_STOP_CARRIER: if (m_ram_grant) ex_state_next = X_STOP_CODE;
      X_STOP_CODE: if (m_ram_grant) ex_state_next = X_STOP_WAIT;
      X_STOP_WAIT: if (ctl_valid_reg == 0) ex_state_next = X_JOB;

      X_JOB: if (job_done) ex_state_next = X_STATUS;
      X_STATUS: ex_state_next = X_IDLE;

      default: ex_state_next = X_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ex_state_reg <= X_IDLE;
      ex_op_reg <= OP_NONE;
      ex_channel_reg <= {`DGN_CHANNEL_W{1'b0}};
      ex_lane_reg <= 0;
      step_reg <= 3'd0;
      due_reg <= 1'b0;
    end else begin
      ex_state_reg <= ex_state_next;
      ex_op_reg <= ex_op_next;
      ex_channel_reg <= ex_channel_next;
      ex_lane_reg <= ex_lane_next;
      step_reg <= step_next;
      due_reg <= due_next;
    end
  end

  assign s_command_ready = ex_idle_free && !event_found && !s_result_valid;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_event_ready
      assign s_event_ready[g] = (ex_state_reg == X_EVENT_DONE) && (ex_lane_reg == g[LANE_W-1:0]);
    end
  endgenerate

  assign s_result_ready = ex_state_reg == X_RESULT_DONE;

  // staging memory accesses
  reg ram_request;
  reg ram_write;
  reg [3:0] ram_word;
  reg [`DGN_DATA_W-1:0] ram_wdata;
  reg [3:0] ram_dest;
  reg [3:0] handoff_read_word;
  reg [3:0] handoff_write_word;
  reg [`DGN_DATA_W-1:0] handoff_write_data;

  always @(*) begin
    case (step_reg)
      3'd0: handoff_read_word = WORD_CONFIG;
      3'd1: handoff_read_word = WORD_ARM_TIME;
      3'd2: handoff_read_word = WORD_INIT_CARRIER;
      3'd3: handoff_read_word = WORD_INIT_CODE_RATE;
      3'd4: handoff_read_word = WORD_INIT_CODE_PHASE;
      3'd5: handoff_read_word = WORD_INIT_DATA;
      3'd6: handoff_read_word = WORD_INIT_PILOT;
      default: handoff_read_word = WORD_INIT_SECONDARY;
    endcase

    case (step_reg)
      3'd0: begin
        handoff_write_word = WORD_START_CARRIER;
        handoff_write_data = ctl_carrier_reg;
      end
      3'd1: begin
        handoff_write_word = WORD_START_CODE;
        handoff_write_data = ctl_code_reg;
      end
      3'd2: begin
        handoff_write_word = WORD_ARMED_TIME;
        handoff_write_data = ctl_arm_reg;
      end
      3'd3: begin
        handoff_write_word = WORD_STATUS_CARRIER;
        handoff_write_data = ctl_carrier_reg;
      end
      3'd4: begin
        handoff_write_word = WORD_STATUS_CODE;
        handoff_write_data = ctl_code_reg;
      end
      default: begin
        handoff_write_word = WORD_COUNT;
        handoff_write_data = {`DGN_DATA_W{1'b0}};
      end
    endcase
  end

  always @(*) begin
    ram_request = 1'b1;
    ram_write = 1'b0;
    ram_word = WORD_COUNT;
    ram_wdata = {`DGN_DATA_W{1'b0}};
    ram_dest = DEST_NONE;
    case (ex_state_reg)
      X_START_ARM: begin
        ram_word = WORD_ARMED_TIME;
        ram_dest = DEST_STATUS_PERIOD;
      end
      X_START_CARRIER: begin
        ram_word = WORD_START_CARRIER;
        ram_dest = DEST_STATUS_CARRIER;
      end
      X_START_CODE: begin
        ram_word = WORD_START_CODE;
        ram_dest = DEST_STATUS_CODE;
      end
      X_MISSED_CARRIER, X_STOP_CARRIER: begin
        ram_word = WORD_STATUS_CARRIER;
        ram_dest = DEST_STATUS_CARRIER;
      end
      X_MISSED_CODE, X_STOP_CODE: begin
        ram_word = WORD_STATUS_CODE;
        ram_dest = DEST_STATUS_CODE;
      end
      X_RESULT_COUNT: begin
        ram_word = WORD_COUNT;
        ram_dest = DEST_COUNT;
      end
      X_RESULT_INTERVAL: begin
        ram_word = WORD_STATUS_INTERVAL;
        ram_dest = DEST_INTERVAL;
      end
      X_RESULT_STORE_COUNT: begin
        ram_write = 1'b1;
        ram_word = WORD_COUNT;
        ram_wdata = (status_interval_reg == 0) || (count_plus >= status_interval_reg) ?
            {`DGN_DATA_W{1'b0}} : {{(`DGN_DATA_W - `DGN_PERIOD_LOW_W) {1'b0}}, count_plus};
      end
      X_RESULT_STORE_CARRIER: begin
        ram_write = 1'b1;
        ram_word  = WORD_STATUS_CARRIER;
        ram_wdata = s_result_carrier_rate;
      end
      X_RESULT_STORE_CODE: begin
        ram_write = 1'b1;
        ram_word  = WORD_STATUS_CODE;
        ram_wdata = s_result_code_rate;
      end
      X_HANDOFF_READ: begin
        ram_word = handoff_read_word;
        ram_dest = handoff_read_word;
      end
      X_HANDOFF_WRITE: begin
        ram_write = 1'b1;
        ram_word  = handoff_write_word;
        ram_wdata = handoff_write_data;
      end
      default: ram_request = 1'b0;
    endcase
  end

  assign m_ram_request = ram_request;
  assign m_ram_write = ram_write;
  assign m_ram_row = {ex_channel_reg, ram_word};
  assign m_ram_wdata = ram_wdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg <= 1'b0;
      cap_dest_reg  <= DEST_NONE;
    end else begin
      cap_valid_reg <= m_ram_grant && !ram_write;
      cap_dest_reg  <= ram_dest;
    end
  end

  // read data capture
  always @(posedge clk) begin
    if (cap_valid_reg) begin
      case (cap_dest_reg)
        WORD_CONFIG: ctl_spacing_reg <= ram_rdata[`DGN_CONFIG_SPACING];
        WORD_ARM_TIME: ctl_arm_reg <= ram_rdata;
        WORD_INIT_CARRIER: ctl_carrier_reg <= ram_rdata;
        WORD_INIT_CODE_RATE: ctl_code_reg <= ram_rdata;
        WORD_INIT_CODE_PHASE: ctl_phase_reg <= ram_rdata;
        WORD_INIT_DATA: ctl_data_reg <= {ram_rdata[16+:`DGN_LFSR_W], ram_rdata[0+:`DGN_LFSR_W]};
        WORD_INIT_PILOT: ctl_pilot_reg <= {ram_rdata[16+:`DGN_LFSR_W], ram_rdata[0+:`DGN_LFSR_W]};
        WORD_INIT_SECONDARY:
        ctl_secondary_reg <= {ram_rdata[8+:`DGN_SEC_INDEX_W], ram_rdata[0+:`DGN_SEC_INDEX_W]};
        DEST_STATUS_PERIOD: st_period_reg <= ram_rdata[31:16];
        DEST_STATUS_CARRIER: st_carrier_reg <= ram_rdata;
        DEST_STATUS_CODE: st_code_reg <= ram_rdata;
        DEST_COUNT: count_reg <= ram_rdata[`DGN_PERIOD_LOW_W-1:0];
        DEST_INTERVAL: status_interval_reg <= ram_rdata[`DGN_PERIOD_LOW_W-1:0];
        default: ;
      endcase
    end

    // rate write from the host
    if ((ctl_owner_reg == OWNER_NONE) && s_rate_valid) begin
      ctl_carrier_reg <= s_rate_carrier;
      ctl_code_reg <= s_rate_code;
    end

    // the handoff's Armed record carries the start rates
    if ((ex_state_reg == X_HANDOFF_WAIT) && (ctl_valid_reg == 0)) begin
      st_carrier_reg <= ctl_carrier_reg;
      st_code_reg <= ctl_code_reg;
    end

    if ((ex_state_reg == X_IDLE) && !st_valid_reg && event_found) begin
      st_period_reg <= s_frame_period;
    end

    if (((ex_state_reg == X_HANDOFF_OWN) || (ex_state_reg == X_STOP_OWN)) && ctl_free) begin
      st_period_reg <= s_frame_period;
    end

    if ((ex_state_reg == X_RESULT_DONE) && (ex_op_reg == OP_RESULT)) begin
      st_carrier_reg <= s_result_carrier_rate;
      st_code_reg <= s_result_code_rate;
    end
  end

  // status record staging
  always @(*) begin
    st_valid_next = st_valid_reg;
    if (m_status_ready) st_valid_next = 1'b0;
    case (ex_state_reg)
      X_EVENT_DONE: if (ex_op_reg != OP_NONE) st_valid_next = 1'b1;
      X_RESULT_DONE: if ((ex_op_reg == OP_RESULT) && due_reg) st_valid_next = 1'b1;
      X_STATUS: st_valid_next = due_reg;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid_reg <= 1'b0;
    end else begin
      st_valid_reg <= st_valid_next;
    end
  end

  always @(posedge clk) begin
    case (ex_state_reg)
      X_EVENT_DONE: begin
        st_channel_reg <= ex_channel_reg;
        st_word_reg <= (ex_op_reg == OP_START) ? status_word(
            st_period_reg,
            `DGN_STATE_TRACK,
            ex_generation,
            missed_reg[ex_channel_reg],
            late_reg[ex_channel_reg]
        ) : status_word(
            st_period_reg, `DGN_STATE_IDLE, ex_generation, 1'b1, late_reg[ex_channel_reg]
        );
      end
      X_RESULT_DONE: begin
        st_channel_reg <= ex_channel_reg;
        st_word_reg <= status_word(
            job_period_reg[ex_channel_reg],
            `DGN_STATE_TRACK,
            ex_generation,
            missed_reg[ex_channel_reg],
            late_reg[ex_channel_reg]
        );
      end
      X_STATUS: begin
        st_channel_reg <= ex_channel_reg;
        st_word_reg <= status_word(
            st_period_reg,
            ex_channel_state,
            ex_generation,
            missed_reg[ex_channel_reg],
            late_reg[ex_channel_reg]
        );
      end
      default: ;
    endcase
  end

  assign m_status_valid = st_valid_reg;
  assign m_status_channel = st_channel_reg;
  assign m_status_word = st_word_reg;
  assign m_status_carrier = st_carrier_reg;
  assign m_status_code = st_code_reg;

  // lane control port
  wire exec_takes_ctl = ((ex_state_reg == X_HANDOFF_OWN) || (ex_state_reg == X_STOP_OWN)) &&
      ctl_free;
  wire rate_takes_ctl = (ctl_owner_reg == OWNER_NONE) && s_rate_valid;
  integer lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_owner_reg <= OWNER_NONE;
      ctl_valid_reg <= {LANES{1'b0}};
    end else begin
      if (rate_takes_ctl) begin
        ctl_owner_reg <= OWNER_RATE;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          ctl_valid_reg[lane] <= rate_lane == lane[LANE_W-1:0];
        end
      end else if (exec_takes_ctl) begin
        ctl_owner_reg <= OWNER_EXEC;
        if (ex_state_reg == X_STOP_OWN) begin
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            ctl_valid_reg[lane] <= ex_channel_lane == lane[LANE_W-1:0];
          end
        end
      end else if (ex_state_reg == X_HANDOFF_ARM) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          ctl_valid_reg[lane] <= ex_channel_lane == lane[LANE_W-1:0];
        end
      end else if (ctl_done) begin
        ctl_valid_reg <= {LANES{1'b0}};
        if (ctl_owner_reg == OWNER_RATE) ctl_owner_reg <= OWNER_NONE;
      end else if ((ctl_owner_reg == OWNER_EXEC) && (ctl_valid_reg == 0) &&
                   ((ex_state_reg == X_HANDOFF_WAIT) || (ex_state_reg == X_STOP_WAIT))) begin
        ctl_owner_reg <= OWNER_NONE;
      end
    end
  end

  always @(posedge clk) begin
    if (rate_takes_ctl) begin
      ctl_op_reg <= `DGN_LANE_OP_RATE;
      ctl_slot_reg <= s_rate_channel[`DGN_SLOT_W-1:0] & SLOT_MASK;
      ctl_generation_reg <= generation_reg[s_rate_channel];
    end else if (exec_takes_ctl) begin
      ctl_op_reg <= (ex_state_reg == X_STOP_OWN) ? `DGN_LANE_OP_STOP : `DGN_LANE_OP_ARM;
      ctl_slot_reg <= ex_channel_reg[`DGN_SLOT_W-1:0] & SLOT_MASK;
      ctl_generation_reg <= ex_generation_next;
    end
  end

  assign s_rate_ready = (ctl_owner_reg == OWNER_RATE) && ctl_done;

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

  // loop job request, a handoff without LOOP still sends STOP so the loop processor
  // drops jobs of the old generation
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
      job_type_reg  <= `DGN_JOB_STOP;
    end else begin
      if (job_done) job_valid_reg <= 1'b0;
      if ((ex_state_reg == X_HANDOFF_WAIT) && (ctl_valid_reg == 0)) begin
        job_valid_reg <= 1'b1;
        job_type_reg  <= loop_reg[ex_channel_reg] ? `DGN_JOB_INIT : `DGN_JOB_STOP;
      end
      if ((ex_state_reg == X_STOP_WAIT) && (ctl_valid_reg == 0)) begin
        job_valid_reg <= 1'b1;
        job_type_reg  <= `DGN_JOB_STOP;
      end
    end
  end

  assign m_job_valid = job_valid_reg;
  assign m_job_type = job_type_reg;
  assign m_job_channel = ex_channel_reg;
  assign m_job_generation = ex_generation;
  assign m_job_flags = flags_reg[ex_channel_reg];
  assign m_job_init_carrier = st_carrier_reg;
  assign m_job_init_code = st_code_reg;

  // per-channel updates
  wire gen_advance = exec_takes_ctl && !rate_takes_ctl;
  wire [`DGN_STATE_W-1:0] own_state =
      (ex_state_reg == X_STOP_OWN) ? `DGN_STATE_IDLE : `DGN_STATE_ARMED;
  wire event_done_state = (ex_state_reg == X_EVENT_DONE) && (ex_op_reg != OP_NONE);
  wire late_set = (ex_state_reg == X_IDLE) && !st_valid_reg && event_found && event_current &&
      (event_type == `DGN_LANE_EVENT_LATE);
  integer channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        state_reg[channel] <= `DGN_STATE_IDLE;
        generation_reg[channel] <= {`DGN_GEN_W{1'b0}};
        interval_reg[channel] <= {`DGN_TP_W{1'b0}};
        flags_reg[channel] <= {`DGN_JOB_FLAGS_W{1'b0}};
        job_period_reg[channel] <= {`DGN_PERIOD_LOW_W{1'b0}};
      end
      missed_reg <= {CHANNELS{1'b0}};
      late_reg <= {CHANNELS{1'b0}};
      records_reg <= {CHANNELS{1'b0}};
      loop_reg <= {CHANNELS{1'b0}};
      state_change_reg <= 1'b0;
      missed_event_reg <= 1'b0;
      clear_valid_reg <= 1'b0;
    end else begin
      state_change_reg <= 1'b0;
      missed_event_reg <= 1'b0;
      clear_valid_reg  <= 1'b0;

      if (gen_advance) begin
        generation_reg[ex_channel_reg] <= ex_generation_next;
        state_reg[ex_channel_reg] <= own_state;
        state_change_reg <= ex_channel_state != own_state;
        clear_valid_reg <= 1'b1;
        if (ex_state_reg == X_HANDOFF_OWN) begin
          missed_reg[ex_channel_reg] <= 1'b0;
          late_reg[ex_channel_reg]   <= 1'b0;
        end
      end

      if (event_done_state) begin
        state_change_reg <= 1'b1;
        if (ex_op_reg == OP_START) begin
          state_reg[ex_channel_reg] <= `DGN_STATE_TRACK;
        end else begin
          state_reg[ex_channel_reg] <= `DGN_STATE_IDLE;
          missed_reg[ex_channel_reg] <= 1'b1;
          missed_event_reg <= 1'b1;
        end
      end

      if (late_set) late_reg[event_channel] <= 1'b1;

      if (cap_valid_reg && (cap_dest_reg == WORD_CONFIG)) begin
        interval_reg[ex_channel_reg] <= ram_rdata[`DGN_CONFIG_TP];
        records_reg[ex_channel_reg] <= ram_rdata[`DGN_CONFIG_RECORDS];
        loop_reg[ex_channel_reg] <= ram_rdata[`DGN_CONFIG_LOOP];
        flags_reg[ex_channel_reg] <= {
          ram_rdata[`DGN_CONFIG_TRACK_MODE],
          ram_rdata[`DGN_CONFIG_CODE_ORDER2],
          ram_rdata[`DGN_CONFIG_CARRIER_ORDER3],
          ram_rdata[`DGN_CONFIG_CARRIER_AIDED]
        };
      end

      if (track_job_done) job_period_reg[track_job_channel] <= track_job_period;
    end
  end

  assign m_clear_valid = clear_valid_reg;
  assign m_clear_channel = ex_channel_reg;
  assign state_change_event = state_change_reg;
  assign missed_arm_event = missed_event_reg;

endmodule
