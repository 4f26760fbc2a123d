`include "dgn_defs.vh"

module dgn_chan_seq #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [`DGN_PERIOD_LOW_W-1:0] s_frame_period,

    input wire [       `DGN_SEC_W-1:0] sec_data,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input wire [       `DGN_SEC_W-1:0] sec_pilot,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,

    input  wire                   s_cfg_valid,
    input  wire                   s_cfg_write,
    input  wire [`DGN_ADDR_W-1:0] s_cfg_addr,
    input  wire [`DGN_DATA_W-1:0] s_cfg_wdata,
    output wire                   s_cfg_ack,
    output wire                   s_cfg_error,
    output wire [`DGN_DATA_W-1:0] s_cfg_rdata,

    input  wire [                  LANES-1:0] s_dump_valid,
    output wire [                  LANES-1:0] s_dump_ready,
    input  wire [      LANES*`DGN_SLOT_W-1:0] s_dump_channel,
    input  wire [       LANES*`DGN_GEN_W-1:0] s_dump_generation,
    input  wire [                  LANES-1:0] s_dump_half,
    input  wire [ LANES*`DGN_DUMP_SUMS_W-1:0] s_dump_sums,
    input  wire [                  LANES-1:0] s_dump_data_chip,
    input  wire [                  LANES-1:0] s_dump_pilot_chip,
    input  wire [ LANES*`DGN_SEC_INDEX_W-1:0] s_dump_data_index,
    input  wire [ LANES*`DGN_SEC_INDEX_W-1:0] s_dump_pilot_index,
    input  wire [  LANES*`DGN_POSITION_W-1:0] s_dump_position,
    input  wire [LANES*`DGN_PERIOD_LOW_W-1:0] s_dump_period,

    input  wire [                  LANES-1:0] s_event_valid,
    output wire [                  LANES-1:0] s_event_ready,
    input  wire [LANES*`DGN_LANE_EVENT_W-1:0] s_event_type,
    input  wire [      LANES*`DGN_SLOT_W-1:0] s_event_channel,
    input  wire [       LANES*`DGN_GEN_W-1:0] s_event_generation,

    output wire [      LANES-1:0] m_ctl_valid,
    input  wire [      LANES-1:0] m_ctl_ready,
    output wire [`DGN_WORD_W-1:0] m_ctl_data,
    output wire                   m_ctl_last,

    output wire                   m_job_valid,
    input  wire                   m_job_ready,
    output wire [`DGN_WORD_W-1:0] m_job_data,
    output wire                   m_job_last,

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

    output wire [LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] channel_generation,

    output wire                   m_reacq_valid,
    input  wire                   m_reacq_ready,
    output wire [`DGN_WORD_W-1:0] m_reacq_data,
    output wire                   m_reacq_last,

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

    output wire                   m_rec_valid,
    input  wire                   m_rec_ready,
    output wire [`DGN_DATA_W-1:0] m_rec_data,
    output wire                   m_rec_last,

    output wire state_change_event,
    output wire lock_change_event,
    output wire missed_arm_event
);

  localparam CHANNELS = LANES * LANE_CHANNELS;

  // job type and transition bits of the interval word are not part of the record
  localparam [`DGN_DATA_W-1:0] CORR_INDICES_MASK = 32'h1F1F_0F7F;

  // channel state shared by the units
  wire [    CHANNELS*`DGN_STATE_W-1:0] state;
  wire [      CHANNELS*`DGN_GEN_W-1:0] generation;
  wire [                 CHANNELS-1:0] missed_arm;
  wire [                 CHANNELS-1:0] loop_late;
  wire [       CHANNELS*`DGN_TP_W-1:0] interval;
  wire [                 CHANNELS-1:0] records_enable;
  wire [                 CHANNELS-1:0] loop_enable;
  wire [CHANNELS*`DGN_JOB_FLAGS_W-1:0] job_flags;
  wire [                 CHANNELS-1:0] job_pending;
  wire [                 CHANNELS-1:0] locked;
  wire [                 CHANNELS-1:0] inverted;
  wire [                 CHANNELS-1:0] pilot_synced;
  wire [                 CHANNELS-1:0] data_synced;
  wire [                 CHANNELS-1:0] symbols_enable;

  // registers to control
  // lane operations, streamed as words
  wire [                    LANES-1:0] lane_op_valid;
  wire [                    LANES-1:0] lane_op_ready;
  wire [           `DGN_LANE_OP_W-1:0] lane_op_op;
  wire [              `DGN_SLOT_W-1:0] lane_op_channel;
  wire [               `DGN_GEN_W-1:0] lane_op_generation;
  wire [              `DGN_RATE_W-1:0] lane_op_carrier_rate;
  wire [              `DGN_RATE_W-1:0] lane_op_code_rate;
  wire [             `DGN_PHASE_W-1:0] lane_op_code_phase;
  wire [            2*`DGN_LFSR_W-1:0] lane_op_data_states;
  wire [            2*`DGN_LFSR_W-1:0] lane_op_pilot_states;
  wire [       2*`DGN_SEC_INDEX_W-1:0] lane_op_secondary;
  wire [                         31:0] lane_op_arm_time;
  wire [           `DGN_SPACING_W-1:0] lane_op_spacing;
  wire                                 lane_op_half_dump;
  wire [                          1:0] lane_op_secondary_mask;
  wire [        `DGN_PERIOD_LOW_W-1:0] lane_op_period;

  dgn_seq_ctl_words #(
      .LANES(LANES)
  ) u_ctl_words (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_op_valid         (lane_op_valid),
      .s_op_ready         (lane_op_ready),
      .s_op_op            (lane_op_op),
      .s_op_channel       (lane_op_channel),
      .s_op_generation    (lane_op_generation),
      .s_op_carrier_rate  (lane_op_carrier_rate),
      .s_op_code_rate     (lane_op_code_rate),
      .s_op_code_phase    (lane_op_code_phase),
      .s_op_data_states   (lane_op_data_states),
      .s_op_pilot_states  (lane_op_pilot_states),
      .s_op_secondary     (lane_op_secondary),
      .s_op_arm_time      (lane_op_arm_time),
      .s_op_spacing       (lane_op_spacing),
      .s_op_half_dump     (lane_op_half_dump),
      .s_op_secondary_mask(lane_op_secondary_mask),
      .s_op_period        (lane_op_period),
      .m_ctl_valid        (m_ctl_valid),
      .m_ctl_ready        (m_ctl_ready),
      .m_ctl_data         (m_ctl_data),
      .m_ctl_last         (m_ctl_last)
  );

  wire                            command_valid;
  wire                            command_ready;
  wire [      `DGN_CHANNEL_W-1:0] command_channel;
  wire [                     1:0] command_kind;
  wire                            rate_valid;
  wire                            rate_ready;
  wire [      `DGN_CHANNEL_W-1:0] rate_channel;
  wire [         `DGN_RATE_W-1:0] rate_carrier;
  wire [         `DGN_RATE_W-1:0] rate_code;
  wire                            ram_request;
  wire                            ram_write;
  wire [    `DGN_CHANNEL_W+5-1:0] ram_row;
  wire [         `DGN_DATA_W-1:0] ram_wdata;
  wire                            ram_grant;
  wire [         `DGN_DATA_W-1:0] ram_rdata;
  wire                            control_ram_request;
  wire                            host_write;
  wire [    `DGN_CHANNEL_W+4-1:0] host_row;
  wire                            control_ram_write;
  wire [    `DGN_CHANNEL_W+5-1:0] control_ram_row;
  wire [         `DGN_DATA_W-1:0] control_ram_wdata;
  wire                            sync_ram_request;
  wire [    `DGN_CHANNEL_W+5-1:0] sync_ram_row;
  wire                            reacq_ram_request;
  wire [    `DGN_CHANNEL_W+5-1:0] reacq_ram_row;

  // Reacquire dumps to the request former
  wire                            reacq_dump;
  wire [      `DGN_CHANNEL_W-1:0] reacq_dump_channel;
  wire [         `DGN_DATA_W-1:0] reacq_dump_epoch;
  wire [    `DGN_SEC_INDEX_W-1:0] reacq_dump_pilot_index;

  // sums to the synchronization engine and back
  wire                            sync_valid;
  wire                            sync_done;
  wire [      `DGN_CHANNEL_W-1:0] sync_channel;
  wire                            sync_pullin;
  wire [          `DGN_SUM_W-1:0] sync_pilot;
  wire [          `DGN_SUM_W-1:0] sync_data;
  wire [   `DGN_PERIOD_LOW_W-1:0] sync_period;
  wire [     `DGN_JOB_TYPE_W-1:0] sync_type;
  wire [                     1:0] sync_transition;
  wire                            op_valid;
  wire                            op_ready;
  wire [      `DGN_CHANNEL_W-1:0] op_channel;
  wire [                     1:0] op_mask;
  wire [  2*`DGN_SEC_INDEX_W-1:0] op_indices;
  wire [   `DGN_PERIOD_LOW_W-1:0] op_period;
  wire                            flag_valid;
  wire [      `DGN_CHANNEL_W-1:0] flag_channel;
  wire                            flag_pilot;
  wire                            flag_data;
  wire                            flag_inverted;

  // soft symbols
  wire                            symbol_valid;
  wire                            symbol_ready;
  wire                            symbol_locked;
  wire [      `DGN_CHANNEL_W-1:0] symbol_channel;
  wire [         `DGN_DATA_W-1:0] symbol_word;
  wire [         `DGN_DATA_W-1:0] symbol_value;

  // control to sums and records
  wire                            clear_valid;
  wire [      `DGN_CHANNEL_W-1:0] clear_channel;
  wire                            status_valid;
  wire                            status_ready;
  wire [      `DGN_CHANNEL_W-1:0] status_channel;
  wire [         `DGN_DATA_W-1:0] status_word;
  wire [         `DGN_RATE_W-1:0] status_carrier;
  wire [         `DGN_RATE_W-1:0] status_code;
  wire [          `DGN_CN0_W-1:0] status_cn0;
  wire                            clear_skip;

  // job held for the loop processor until it is finished
  wire                                 held_job_valid;
  wire                                 held_job_ready;
  wire [          `DGN_JOB_TYPE_W-1:0] held_job_type;
  wire [           `DGN_CHANNEL_W-1:0] held_job_channel;
  wire [               `DGN_GEN_W-1:0] held_job_generation;
  wire [         `DGN_JOB_FLAGS_W-1:0] held_job_flags;
  wire [        `DGN_PERIOD_LOW_W-1:0] held_job_period;
  wire [     `DGN_COHERENT_SUMS_W-1:0] held_job_sums;
  wire [         `DGN_HALF_SUMS_W-1:0] held_job_half_sums;
  wire [              `DGN_RATE_W-1:0] held_job_init_carrier;
  wire [              `DGN_RATE_W-1:0] held_job_init_code;

  // loop jobs of the executor
  wire                            exec_job_valid;
  wire                            exec_job_ready;
  wire [     `DGN_JOB_TYPE_W-1:0] exec_job_type;
  wire [      `DGN_CHANNEL_W-1:0] exec_job_channel;
  wire [          `DGN_GEN_W-1:0] exec_job_generation;
  wire [    `DGN_JOB_FLAGS_W-1:0] exec_job_flags;
  wire [         `DGN_RATE_W-1:0] exec_job_init_carrier;
  wire [         `DGN_RATE_W-1:0] exec_job_init_code;

  // finished intervals
  wire                            track_valid;
  wire                            track_ready;
  wire                            track_locked;
  wire                            corr_valid;
  wire                            corr_ready;
  wire                            corr_locked;
  wire [      `DGN_CHANNEL_W-1:0] out_channel;
  wire [                     1:0] job_transition;
  wire [    `DGN_JOB_FLAGS_W-1:0] out_flags;
  wire [         `DGN_DATA_W-1:0] out_epoch;
  wire [         `DGN_DATA_W-1:0] out_indices;
  wire [`DGN_COHERENT_SUMS_W-1:0] out_sums;
  wire [    `DGN_HALF_SUMS_W-1:0] out_half_sums;

  dgn_seq_registers #(
      .CHANNELS(CHANNELS)
  ) u_registers (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cfg_valid      (s_cfg_valid),
      .s_cfg_write      (s_cfg_write),
      .s_cfg_addr       (s_cfg_addr),
      .s_cfg_wdata      (s_cfg_wdata),
      .s_cfg_ack        (s_cfg_ack),
      .s_cfg_error      (s_cfg_error),
      .s_cfg_rdata      (s_cfg_rdata),
      .state            (state),
      .generation       (generation),
      .missed_arm       (missed_arm),
      .loop_late        (loop_late),
      .locked           (locked),
      .inverted         (inverted),
      .pilot_synced     (pilot_synced),
      .data_synced      (data_synced),
      .m_command_valid  (command_valid),
      .m_command_ready  (command_ready),
      .m_command_channel(command_channel),
      .m_command_kind   (command_kind),
      .m_rate_valid     (rate_valid),
      .m_rate_ready     (rate_ready),
      .m_rate_channel   (rate_channel),
      .m_rate_carrier   (rate_carrier),
      .m_rate_code      (rate_code),
      .s_ram_request    (ram_request),
      .s_ram_write      (ram_write),
      .s_ram_row        (ram_row),
      .s_ram_wdata      (ram_wdata),
      .s_ram_host_write (host_write),
      .s_ram_host_row   (host_row),
      .s_ram_grant      (ram_grant),
      .ram_rdata        (ram_rdata)
  );

  dgn_seq_control #(
      .LANES        (LANES),
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_control (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_frame_period        (s_frame_period),
      .s_command_valid       (command_valid),
      .s_command_ready       (command_ready),
      .s_command_channel     (command_channel),
      .s_command_kind        (command_kind),
      .s_rate_valid          (rate_valid),
      .s_rate_ready          (rate_ready),
      .s_rate_channel        (rate_channel),
      .s_rate_carrier        (rate_carrier),
      .s_rate_code           (rate_code),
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
      .m_ram_request         (control_ram_request),
      .m_ram_write           (control_ram_write),
      .m_ram_host_write      (host_write),
      .m_ram_host_row        (host_row),
      .m_ram_row             (control_ram_row),
      .m_ram_wdata           (control_ram_wdata),
      .m_ram_grant           (ram_grant),
      .ram_rdata             (ram_rdata),
      .s_event_valid         (s_event_valid),
      .s_event_ready         (s_event_ready),
      .s_event_type          (s_event_type),
      .s_event_channel       (s_event_channel),
      .s_event_generation    (s_event_generation),
      .s_result_valid        (s_result_valid),
      .s_result_ready        (s_result_ready),
      .s_result_channel      (s_result_channel),
      .s_result_generation   (s_result_generation),
      .s_result_carrier_rate (s_result_carrier_rate),
      .s_result_code_rate    (s_result_code_rate),
      .s_result_period       (s_result_period),
      .s_result_lock         (s_result_lock),
      .s_result_lock_change  (s_result_lock_change),
      .s_result_cn0          (s_result_cn0),
      .result_transition     (job_transition),
      .s_op_valid            (op_valid),
      .s_op_ready            (op_ready),
      .s_op_channel          (op_channel),
      .s_op_mask             (op_mask),
      .s_op_indices          (op_indices),
      .s_op_period           (op_period),
      .flag_valid            (flag_valid),
      .flag_channel          (flag_channel),
      .flag_pilot            (flag_pilot),
      .flag_data             (flag_data),
      .flag_inverted         (flag_inverted),
      .m_ctl_valid           (lane_op_valid),
      .m_ctl_ready           (lane_op_ready),
      .m_ctl_op              (lane_op_op),
      .m_ctl_channel         (lane_op_channel),
      .m_ctl_generation      (lane_op_generation),
      .m_ctl_carrier_rate    (lane_op_carrier_rate),
      .m_ctl_code_rate       (lane_op_code_rate),
      .m_ctl_code_phase      (lane_op_code_phase),
      .m_ctl_data_states     (lane_op_data_states),
      .m_ctl_pilot_states    (lane_op_pilot_states),
      .m_ctl_secondary       (lane_op_secondary),
      .m_ctl_arm_time        (lane_op_arm_time),
      .m_ctl_spacing         (lane_op_spacing),
      .m_ctl_half_dump       (lane_op_half_dump),
      .m_ctl_secondary_mask  (lane_op_secondary_mask),
      .m_ctl_period          (lane_op_period),
      .m_job_valid           (exec_job_valid),
      .m_job_ready           (exec_job_ready),
      .m_job_type            (exec_job_type),
      .m_job_channel         (exec_job_channel),
      .m_job_generation      (exec_job_generation),
      .m_job_flags           (exec_job_flags),
      .m_job_init_carrier    (exec_job_init_carrier),
      .m_job_init_code       (exec_job_init_code),
      .m_status_valid        (status_valid),
      .m_status_ready        (status_ready),
      .m_status_channel      (status_channel),
      .m_status_word         (status_word),
      .m_status_carrier      (status_carrier),
      .m_status_code         (status_code),
      .m_status_cn0          (status_cn0),
      .m_clear_valid         (clear_valid),
      .m_clear_channel       (clear_channel),
      .m_clear_skip          (clear_skip),
      .state                 (state),
      .generation            (generation),
      .missed_arm            (missed_arm),
      .loop_late             (loop_late),
      .interval              (interval),
      .records_enable        (records_enable),
      .loop_enable           (loop_enable),
      .job_flags             (job_flags),
      .job_pending           (job_pending),
      .locked                (locked),
      .inverted              (inverted),
      .pilot_synced          (pilot_synced),
      .data_synced           (data_synced),
      .symbols_enable        (symbols_enable),
      .state_change_event    (state_change_event),
      .lock_change_event     (lock_change_event),
      .missed_arm_event      (missed_arm_event)
  );

  // staging memory: the control unit, the synchronization engine, then the request former
  assign ram_request = control_ram_request || sync_ram_request || reacq_ram_request;
  assign ram_write = control_ram_request && control_ram_write;
  assign ram_row = control_ram_request ? control_ram_row :
      sync_ram_request ? sync_ram_row : reacq_ram_row;
  assign ram_wdata = control_ram_wdata;
  wire sync_ram_grant = ram_grant && !control_ram_request;
  wire reacq_ram_grant = ram_grant && !control_ram_request && !sync_ram_request;

  dgn_seq_sync #(
      .CHANNELS(CHANNELS)
  ) u_sync (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_start_valid   (sync_valid),
      .s_start_done    (sync_done),
      .s_start_channel (sync_channel),
      .s_start_pullin  (sync_pullin),
      .s_start_pilot   (sync_pilot),
      .s_start_data    (sync_data),
      .s_start_period  (sync_period),
      .done_type       (sync_type),
      .done_transition (sync_transition),
      .sec_data        (sec_data),
      .sec_data_length (sec_data_length),
      .sec_pilot       (sec_pilot),
      .sec_pilot_length(sec_pilot_length),
      .m_ram_request   (sync_ram_request),
      .m_ram_row       (sync_ram_row),
      .m_ram_grant     (sync_ram_grant),
      .ram_rdata       (ram_rdata),
      .s_clear_valid   (clear_valid),
      .s_clear_channel (clear_channel),
      .m_op_valid      (op_valid),
      .m_op_ready      (op_ready),
      .m_op_channel    (op_channel),
      .m_op_mask       (op_mask),
      .m_op_indices    (op_indices),
      .m_op_period     (op_period),
      .flag_valid      (flag_valid),
      .flag_channel    (flag_channel),
      .flag_pilot      (flag_pilot),
      .flag_data       (flag_data),
      .flag_inverted   (flag_inverted)
  );

  dgn_seq_sums #(
      .LANES        (LANES),
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_sums (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_dump_valid      (s_dump_valid),
      .s_dump_ready      (s_dump_ready),
      .s_dump_channel    (s_dump_channel),
      .s_dump_generation (s_dump_generation),
      .s_dump_half       (s_dump_half),
      .s_dump_sums       (s_dump_sums),
      .s_dump_data_chip  (s_dump_data_chip),
      .s_dump_pilot_chip (s_dump_pilot_chip),
      .s_dump_data_index (s_dump_data_index),
      .s_dump_pilot_index(s_dump_pilot_index),
      .s_dump_position   (s_dump_position),
      .s_dump_period     (s_dump_period),
      .state             (state),
      .generation        (generation),
      .interval          (interval),
      .records_enable    (records_enable),
      .loop_enable       (loop_enable),
      .job_flags         (job_flags),
      .inverted          (inverted),
      .symbols_enable    (symbols_enable),
      .sec_data_length   (sec_data_length),
      .s_clear_valid     (clear_valid),
      .s_clear_channel   (clear_channel),
      .s_clear_skip      (clear_skip),
      .m_sync_valid      (sync_valid),
      .m_sync_done       (sync_done),
      .m_sync_channel    (sync_channel),
      .m_sync_pullin     (sync_pullin),
      .m_sync_pilot      (sync_pilot),
      .m_sync_data       (sync_data),
      .m_sync_period     (sync_period),
      .sync_type         (sync_type),
      .sync_transition   (sync_transition),
      .reacq_dump        (reacq_dump),
      .reacq_channel     (reacq_dump_channel),
      .reacq_epoch       (reacq_dump_epoch),
      .reacq_pilot_index (reacq_dump_pilot_index),
      .m_symbol_valid    (symbol_valid),
      .m_symbol_ready    (symbol_ready),
      .m_symbol_locked   (symbol_locked),
      .m_symbol_channel  (symbol_channel),
      .m_symbol_word     (symbol_word),
      .m_symbol_value    (symbol_value),
      .m_track_valid     (track_valid),
      .m_track_ready     (track_ready),
      .m_track_locked    (track_locked),
      .m_corr_valid      (corr_valid),
      .m_corr_ready      (corr_ready),
      .m_corr_locked     (corr_locked),
      .out_channel       (out_channel),
      .out_flags         (out_flags),
      .out_epoch         (out_epoch),
      .out_indices       (out_indices),
      .out_sums          (out_sums),
      .out_half_sums     (out_half_sums)
  );

  wire                         request_valid;
  wire                         request_ready;
  wire [   `DGN_CHANNEL_W-1:0] request_channel;
  wire [       `DGN_GEN_W-1:0] request_generation;
  wire [      `DGN_RATE_W-1:0] request_carrier_rate;
  wire [  `DGN_POSITION_W-1:0] request_position;
  wire [`DGN_PERIOD_LOW_W-1:0] request_period;
  wire [ `DGN_SEC_INDEX_W-1:0] request_pilot_index;
  wire [    2*`DGN_LFSR_W-1:0] request_data_states;
  wire [    2*`DGN_LFSR_W-1:0] request_pilot_states;

  dgn_seq_reacq #(
      .CHANNELS(CHANNELS)
  ) u_reacq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_dump_valid        (reacq_dump),
      .s_dump_channel      (reacq_dump_channel),
      .s_dump_epoch        (reacq_dump_epoch),
      .s_dump_pilot_index  (reacq_dump_pilot_index),
      .generation          (generation),
      .s_clear_valid       (clear_valid),
      .s_clear_channel     (clear_channel),
      .m_ram_request       (reacq_ram_request),
      .m_ram_row           (reacq_ram_row),
      .m_ram_grant         (reacq_ram_grant),
      .ram_rdata           (ram_rdata),
      .m_reacq_valid       (request_valid),
      .m_reacq_ready       (request_ready),
      .m_reacq_channel     (request_channel),
      .m_reacq_generation  (request_generation),
      .m_reacq_carrier_rate(request_carrier_rate),
      .m_reacq_position    (request_position),
      .m_reacq_period      (request_period),
      .m_reacq_pilot_index (request_pilot_index),
      .m_reacq_data_states (request_data_states),
      .m_reacq_pilot_states(request_pilot_states)
  );

  // the engine takes the request as words
  dgn_seq_reacq_words u_reacq_words (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_request_valid       (request_valid),
      .s_request_ready       (request_ready),
      .s_request_channel     (request_channel),
      .s_request_generation  (request_generation),
      .s_request_carrier_rate(request_carrier_rate),
      .s_request_position    (request_position),
      .s_request_period      (request_period),
      .s_request_pilot_index (request_pilot_index),
      .s_request_data_states (request_data_states),
      .s_request_pilot_states(request_pilot_states),
      .m_reacq_valid         (m_reacq_valid),
      .m_reacq_ready         (m_reacq_ready),
      .m_reacq_data          (m_reacq_data),
      .m_reacq_last          (m_reacq_last)
  );

  assign channel_generation = generation;

  dgn_seq_records u_records (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_status_valid  (status_valid),
      .s_status_ready  (status_ready),
      .s_status_channel(status_channel),
      .s_status_word   (status_word),
      .s_status_carrier(status_carrier),
      .s_status_code   (status_code),
      .s_status_cn0    (status_cn0),
      .s_corr_valid    (corr_valid),
      .s_corr_ready    (corr_ready),
      .s_corr_locked   (corr_locked),
      .s_corr_channel  (out_channel),
      .s_corr_epoch    (out_epoch),
      .s_corr_indices  (out_indices & CORR_INDICES_MASK),
      .s_corr_sums     (out_sums),
      .s_symbol_valid  (symbol_valid),
      .s_symbol_ready  (symbol_ready),
      .s_symbol_locked (symbol_locked),
      .s_symbol_channel(symbol_channel),
      .s_symbol_word   (symbol_word),
      .s_symbol_value  (symbol_value),
      .m_rec_valid     (m_rec_valid),
      .m_rec_ready     (m_rec_ready),
      .m_rec_data      (m_rec_data),
      .m_rec_last      (m_rec_last),
      .job_valid       (held_job_valid),
      .job_channel     (held_job_channel),
      .job_generation  (held_job_generation)
  );

  // loop job port, INIT, STOP and RESUME jobs go first and hold back the channel's
  // interval jobs
  localparam [1:0] JOB_NONE = 2'd0;
  localparam [1:0] JOB_EXEC = 2'd1;
  localparam [1:0] JOB_TRACK = 2'd2;

  reg [1:0] job_owner_reg;
  reg [1:0] job_owner_next;
  wire job_transfer = held_job_valid && held_job_ready;
  wire job_exec = job_owner_reg == JOB_EXEC;
  wire job_track = job_owner_reg == JOB_TRACK;

  always @(*) begin
    job_owner_next = job_owner_reg;
    if (job_owner_reg == JOB_NONE) begin
      if (exec_job_valid) job_owner_next = JOB_EXEC;
      else if (track_valid && !job_pending[out_channel]) job_owner_next = JOB_TRACK;
    end else if (job_transfer) begin
      job_owner_next = JOB_NONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_owner_reg <= JOB_NONE;
    end else begin
      job_owner_reg <= job_owner_next;
    end
  end

  assign held_job_valid = job_owner_reg != JOB_NONE;
  assign held_job_type = job_exec ? exec_job_type : out_indices[31:29];
  assign held_job_channel = job_exec ? exec_job_channel : out_channel;
  assign held_job_generation = job_exec ? exec_job_generation : out_indices[11:8];
  assign held_job_flags = job_exec ? exec_job_flags : out_flags;
  assign held_job_period = job_track ? out_epoch[31:16] : {`DGN_PERIOD_LOW_W{1'b0}};
  assign held_job_sums = job_track ? out_sums : {`DGN_COHERENT_SUMS_W{1'b0}};
  assign held_job_half_sums = job_track ? out_half_sums : {`DGN_HALF_SUMS_W{1'b0}};

  // a result belongs to the interval job still on the port
  assign job_transition = (job_track && (s_result_channel == out_channel)) ?
      out_indices[22:21] : 2'd0;
  assign held_job_init_carrier = job_exec ? exec_job_init_carrier : {`DGN_RATE_W{1'b0}};
  assign held_job_init_code = job_exec ? exec_job_init_code : {`DGN_RATE_W{1'b0}};

  assign exec_job_ready = job_exec && job_transfer;
  assign track_ready = job_track && job_transfer;
  assign track_locked = job_track;

  dgn_seq_job_words u_job_words (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_job_valid       (held_job_valid),
      .s_job_ready       (held_job_ready),
      .s_job_type        (held_job_type),
      .s_job_channel     (held_job_channel),
      .s_job_generation  (held_job_generation),
      .s_job_flags       (held_job_flags),
      .s_job_period      (held_job_period),
      .s_job_sums        (held_job_sums),
      .s_job_half_sums   (held_job_half_sums),
      .s_job_init_carrier(held_job_init_carrier),
      .s_job_init_code   (held_job_init_code),
      .result_fire       (s_result_valid && s_result_ready),
      .result_channel    (s_result_channel),
      .m_job_valid       (m_job_valid),
      .m_job_ready       (m_job_ready),
      .m_job_data        (m_job_data),
      .m_job_last        (m_job_last)
  );

endmodule
