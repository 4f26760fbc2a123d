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

    output wire                        m_ram_request,
    output wire                        m_ram_write,
    output wire                        m_ram_host_write,
    output wire [`DGN_CHANNEL_W+4-1:0] m_ram_host_row,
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
  localparam RATES_W = 2 * `DGN_RATE_W;

  // per-channel state
  wire [CHANNELS-1:0] track_pending;
  wire [CHANNELS-1:0] pullin_start;
  wire [2*CHANNELS-1:0] job_kind;

  // command executor
  wire command_start;
  wire change_start;
  wire command_stop;
  wire [`DGN_CHANNEL_W-1:0] start_channel;
  wire executor_active;
  wire [`DGN_CHANNEL_W-1:0] executor_channel;
  wire mode_apply;
  wire command_done;
  wire command_arm;
  wire command_pullin;
  wire config_valid;
  wire ctl_done;
  wire rates_read;

  // background work
  wire [`DGN_CHANNEL_W-1:0] work_channel;
  wire track_done;
  wire job_load;
  wire lock_write;
  wire move_apply;
  wire move_track;
  wire fallback_apply;
  wire [1:0] fallback;
  wire fallback_read;
  wire op_request;
  wire op_stale;
  wire op_stop;
  wire op_half;
  wire op_accept;

  // staging memory requests, the executor goes first
  wire cmd_ram_request;
  wire cmd_ram_write;
  wire [`DGN_CHANNEL_W-1:0] cmd_ram_channel;
  wire [4:0] cmd_ram_word;
  wire [`DGN_DATA_W-1:0] cmd_ram_wdata;
  wire bg_ram_request;
  wire bg_ram_write;
  wire [4:0] bg_ram_word;
  wire [`DGN_DATA_W-1:0] bg_ram_wdata;
  wire bg_ram_grant = m_ram_grant && !cmd_ram_request;

  assign m_ram_request = cmd_ram_request || bg_ram_request;
  assign m_ram_write = cmd_ram_request ? cmd_ram_write : bg_ram_write;
  assign m_ram_row = cmd_ram_request ? {cmd_ram_channel, cmd_ram_word} :
      {work_channel, bg_ram_word};
  assign m_ram_wdata = cmd_ram_request ? cmd_ram_wdata : bg_ram_wdata;

  // read data capture
  reg cap_valid_reg;
  reg cap_command_reg;
  reg [4:0] cap_word_reg;
  reg [`DGN_CHANNEL_W-1:0] cap_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= m_ram_request && m_ram_grant && !m_ram_write;
    end
  end

  always @(posedge clk) begin
    cap_command_reg <= cmd_ram_request;
    cap_word_reg <= m_ram_row[4:0];
    cap_channel_reg <= m_ram_row[5+:`DGN_CHANNEL_W];
  end

  // status pushes, the executor goes first
  wire cmd_push;
  wire [`DGN_CHANNEL_W-1:0] cmd_push_channel;
  wire [`DGN_DATA_W-1:0] cmd_push_word;
  wire [`DGN_RATE_W-1:0] cmd_push_carrier;
  wire [`DGN_RATE_W-1:0] cmd_push_code;
  wire [`DGN_CN0_W-1:0] cmd_push_cn0;
  wire bg_push;
  wire [`DGN_DATA_W-1:0] bg_push_word;
  wire [`DGN_RATE_W-1:0] bg_push_carrier;
  wire [`DGN_RATE_W-1:0] bg_push_code;
  wire [`DGN_CN0_W-1:0] bg_push_cn0;
  wire [RATES_W-1:0] latest_rates;

  assign m_status_valid = cmd_push || bg_push;
  assign m_status_channel = cmd_push ? cmd_push_channel : work_channel;
  assign m_status_word = cmd_push ? cmd_push_word : bg_push_word;
  assign m_status_carrier = cmd_push ? cmd_push_carrier : bg_push_carrier;
  assign m_status_code = cmd_push ? cmd_push_code : bg_push_code;
  assign m_status_cn0 = cmd_push ? cmd_push_cn0 : bg_push_cn0;
  wire status_done = m_status_valid && m_status_ready;

  // latest status rates of each channel, read back by an Idle record. A macro, because
  // flops with their read mux cost about 3,000 cells.
  dgn_ram_1r1w #(
      .DEPTH (CHANNELS),
      .WIDTH (RATES_W),
      .ADDR_W(`DGN_CHANNEL_W),
      .MACROS(1)
  ) u_latest_rates (
      .clk    (clk),
      .rd_en  (rates_read || fallback_read),
      .rd_addr(rates_read ? executor_channel : work_channel),
      .rd_data(latest_rates),
      .wr_en  (status_done),
      .wr_addr(m_status_channel),
      .wr_data({m_status_code, m_status_carrier}),
      .wr_mask({RATES_W{1'b1}})
  );

  assign s_event_ready = s_event_valid;

  dgn_seq_command #(
      .LANES        (LANES),
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_command (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_frame_period        (s_frame_period),
      .s_command_valid       (s_command_valid),
      .s_command_ready       (s_command_ready),
      .s_command_channel     (s_command_channel),
      .s_command_kind        (s_command_kind),
      .s_rate_valid          (s_rate_valid),
      .s_rate_ready          (s_rate_ready),
      .s_rate_channel        (s_rate_channel),
      .s_rate_carrier        (s_rate_carrier),
      .s_rate_code           (s_rate_code),
      .s_handoff_valid       (s_handoff_valid),
      .s_handoff_ready       (s_handoff_ready),
      .s_handoff_channel     (s_handoff_channel),
      .s_handoff_generation  (s_handoff_generation),
      .s_handoff_detected    (s_handoff_detected),
      .s_handoff_carrier_rate(s_handoff_carrier_rate),
      .s_handoff_code_rate   (s_handoff_code_rate),
      .s_handoff_arm_time    (s_handoff_arm_time),
      .s_handoff_data_states (s_handoff_data_states),
      .s_handoff_pilot_states(s_handoff_pilot_states),
      .s_op_valid            (s_op_valid),
      .s_op_ready            (s_op_ready),
      .s_op_channel          (s_op_channel),
      .s_op_mask             (s_op_mask),
      .s_op_indices          (s_op_indices),
      .s_op_period           (s_op_period),
      .s_event_valid         (s_event_valid),
      .s_event_type          (s_event_type),
      .s_event_channel       (s_event_channel),
      .s_event_generation    (s_event_generation),
      .m_ctl_valid           (m_ctl_valid),
      .m_ctl_ready           (m_ctl_ready),
      .m_ctl_op              (m_ctl_op),
      .m_ctl_channel         (m_ctl_channel),
      .m_ctl_generation      (m_ctl_generation),
      .m_ctl_carrier_rate    (m_ctl_carrier_rate),
      .m_ctl_code_rate       (m_ctl_code_rate),
      .m_ctl_code_phase      (m_ctl_code_phase),
      .m_ctl_data_states     (m_ctl_data_states),
      .m_ctl_pilot_states    (m_ctl_pilot_states),
      .m_ctl_secondary       (m_ctl_secondary),
      .m_ctl_arm_time        (m_ctl_arm_time),
      .m_ctl_spacing         (m_ctl_spacing),
      .m_ctl_half_dump       (m_ctl_half_dump),
      .m_ctl_secondary_mask  (m_ctl_secondary_mask),
      .m_ctl_period          (m_ctl_period),
      .m_ram_request         (cmd_ram_request),
      .m_ram_write           (cmd_ram_write),
      .m_ram_channel         (cmd_ram_channel),
      .m_ram_word            (cmd_ram_word),
      .m_ram_wdata           (cmd_ram_wdata),
      .m_ram_grant           (m_ram_grant),
      .capture_valid         (cap_valid_reg),
      .capture_command       (cap_command_reg),
      .capture_word          (cap_word_reg),
      .ram_rdata             (ram_rdata),
      .m_push_valid          (cmd_push),
      .m_push_ready          (m_status_ready),
      .m_push_channel        (cmd_push_channel),
      .m_push_word           (cmd_push_word),
      .m_push_carrier        (cmd_push_carrier),
      .m_push_code           (cmd_push_code),
      .m_push_cn0            (cmd_push_cn0),
      .rates_read            (rates_read),
      .latest_rates          (latest_rates),
      .op_request            (op_request),
      .op_stale              (op_stale),
      .op_channel            (work_channel),
      .op_stop               (op_stop),
      .op_half               (op_half),
      .op_accept             (op_accept),
      .ctl_done              (ctl_done),
      .state                 (state),
      .generation            (generation),
      .missed_arm            (missed_arm),
      .loop_late             (loop_late),
      .locked                (locked),
      .pullin_start          (pullin_start),
      .command_start         (command_start),
      .change_start          (change_start),
      .command_stop          (command_stop),
      .start_channel         (start_channel),
      .executor_active       (executor_active),
      .executor_channel      (executor_channel),
      .mode_apply            (mode_apply),
      .command_done          (command_done),
      .command_arm           (command_arm),
      .command_pullin        (command_pullin),
      .host_row_write        (m_ram_host_write),
      .host_row              (m_ram_host_row),
      .config_valid          (config_valid)
  );

  dgn_seq_background #(
      .LANES        (LANES),
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_background (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_result_valid       (s_result_valid),
      .s_result_ready       (s_result_ready),
      .s_result_channel     (s_result_channel),
      .s_result_generation  (s_result_generation),
      .s_result_carrier_rate(s_result_carrier_rate),
      .s_result_code_rate   (s_result_code_rate),
      .s_result_period      (s_result_period),
      .s_result_lock        (s_result_lock),
      .s_result_lock_change (s_result_lock_change),
      .s_result_cn0         (s_result_cn0),
      .result_transition    (result_transition),
      .m_job_valid          (m_job_valid),
      .m_job_ready          (m_job_ready),
      .m_job_type           (m_job_type),
      .m_job_channel        (m_job_channel),
      .m_job_generation     (m_job_generation),
      .m_job_flags          (m_job_flags),
      .m_job_init_carrier   (m_job_init_carrier),
      .m_job_init_code      (m_job_init_code),
      .m_ram_request        (bg_ram_request),
      .m_ram_write          (bg_ram_write),
      .m_ram_word           (bg_ram_word),
      .m_ram_wdata          (bg_ram_wdata),
      .m_ram_grant          (bg_ram_grant),
      .capture_valid        (cap_valid_reg),
      .capture_command      (cap_command_reg),
      .capture_word         (cap_word_reg),
      .ram_rdata            (ram_rdata),
      .m_push_valid         (bg_push),
      .m_push_ready         (m_status_ready && !cmd_push),
      .m_push_word          (bg_push_word),
      .m_push_carrier       (bg_push_carrier),
      .m_push_code          (bg_push_code),
      .m_push_cn0           (bg_push_cn0),
      .rates_read           (rates_read),
      .fallback_read        (fallback_read),
      .latest_rates         (latest_rates),
      .op_request           (op_request),
      .op_stale             (op_stale),
      .op_stop              (op_stop),
      .op_half              (op_half),
      .op_accept            (op_accept),
      .ctl_done             (ctl_done),
      .command_start        (command_start),
      .start_channel        (start_channel),
      .executor_active      (executor_active),
      .executor_channel     (executor_channel),
      .state                (state),
      .generation           (generation),
      .job_flags            (job_flags),
      .missed_arm           (missed_arm),
      .loop_late            (loop_late),
      .locked               (locked),
      .track_pending        (track_pending),
      .job_pending          (job_pending),
      .job_kind             (job_kind),
      .work_channel         (work_channel),
      .track_done           (track_done),
      .job_load             (job_load),
      .lock_write           (lock_write),
      .move_apply           (move_apply),
      .move_track           (move_track),
      .fallback_apply       (fallback_apply),
      .fallback             (fallback)
  );

  wire [`DGN_JOB_FLAGS_W-1:0] config_flags = {
    ram_rdata[`DGN_CONFIG_TRACK_MODE],
    ram_rdata[`DGN_CONFIG_CODE_ORDER2],
    ram_rdata[`DGN_CONFIG_CARRIER_ORDER3],
    ram_rdata[`DGN_CONFIG_CARRIER_AIDED]
  };

  dgn_seq_channels #(
      .LANES        (LANES),
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_channels (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_event_valid     (s_event_valid),
      .s_event_type      (s_event_type),
      .s_event_channel   (s_event_channel),
      .s_event_generation(s_event_generation),
      .command_start     (change_start),
      .command_stop      (command_stop),
      .command_channel   (start_channel),
      .mode_apply        (mode_apply),
      .command_done      (command_done),
      .command_arm       (command_arm),
      .executor_channel  (executor_channel),
      .config_valid      (config_valid),
      .config_channel    (cap_channel_reg),
      .config_interval   (ram_rdata[`DGN_CONFIG_TP]),
      .config_flags      (config_flags),
      .config_records    (ram_rdata[`DGN_CONFIG_RECORDS]),
      .config_loop       (ram_rdata[`DGN_CONFIG_LOOP]),
      .config_pullin     (ram_rdata[`DGN_CONFIG_START_PULLIN] || command_pullin),
      .config_symbols    (ram_rdata[`DGN_CONFIG_SYMBOLS]),
      .work_channel      (work_channel),
      .track_done        (track_done),
      .job_load          (job_load),
      .lock_write        (lock_write),
      .lock_value        (s_result_lock),
      .move_apply        (move_apply),
      .move_track        (move_track),
      .fallback_apply    (fallback_apply),
      .fallback          (fallback),
      .flag_valid        (flag_valid),
      .flag_channel      (flag_channel),
      .flag_pilot        (flag_pilot),
      .flag_data         (flag_data),
      .flag_inverted     (flag_inverted),
      .state             (state),
      .generation        (generation),
      .missed_arm        (missed_arm),
      .loop_late         (loop_late),
      .interval          (interval),
      .records_enable    (records_enable),
      .loop_enable       (loop_enable),
      .job_flags         (job_flags),
      .track_pending     (track_pending),
      .job_pending       (job_pending),
      .job_kind          (job_kind),
      .locked            (locked),
      .inverted          (inverted),
      .pilot_synced      (pilot_synced),
      .data_synced       (data_synced),
      .pullin_start      (pullin_start),
      .symbols_enable    (symbols_enable),
      .m_clear_valid     (m_clear_valid),
      .m_clear_channel   (m_clear_channel),
      .m_clear_skip      (m_clear_skip),
      .state_change_event(state_change_event),
      .lock_change_event (lock_change_event),
      .missed_arm_event  (missed_arm_event)
  );

endmodule
