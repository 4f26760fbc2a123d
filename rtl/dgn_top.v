`include "dgn_defs.vh"

module dgn_top #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire fe_clk,
    input wire fe_rst_n,
    input wire core_clk,
    input wire core_rst_n,

    input wire                     s_sample_valid,
    input wire [`DGN_SAMPLE_W-1:0] s_sample_i,
    input wire [`DGN_SAMPLE_W-1:0] s_sample_q,
    input wire                     tic_in,

    input  wire                   s_apb_psel,
    input  wire                   s_apb_penable,
    input  wire                   s_apb_pwrite,
    input  wire [`DGN_ADDR_W-1:0] s_apb_paddr,
    input  wire [`DGN_DATA_W-1:0] s_apb_pwdata,
    input  wire [            3:0] s_apb_pstrb,
    input  wire [            2:0] s_apb_pprot,
    output wire [`DGN_DATA_W-1:0] s_apb_prdata,
    output wire                   s_apb_pready,
    output wire                   s_apb_pslverr,

    output wire irq
);

  // resets
  wire fe_rst_sync_n;
  wire core_rst_sync_n;

  dgn_reset_sync u_fe_reset_sync (
      .clk      (fe_clk),
      .rst_in_n (fe_rst_n),
      .rst_out_n(fe_rst_sync_n)
  );

  dgn_reset_sync u_core_reset_sync (
      .clk      (core_clk),
      .rst_in_n (core_rst_n),
      .rst_out_n(core_rst_sync_n)
  );

  // global configuration
  wire [            `DGN_LFSR_W-1:0] data_taps_a;
  wire [            `DGN_LFSR_W-1:0] data_taps_b;
  wire [            `DGN_LFSR_W-1:0] pilot_taps_a;
  wire [            `DGN_LFSR_W-1:0] pilot_taps_b;
  wire [            `DGN_CHIP_W-1:0] code_length;
  wire [            `DGN_CHIP_W-1:0] short_cycle;
  wire [             `DGN_SEC_W-1:0] sec_data;
  wire [      `DGN_SEC_LENGTH_W-1:0] sec_data_length;
  wire [             `DGN_SEC_W-1:0] sec_pilot;
  wire [      `DGN_SEC_LENGTH_W-1:0] sec_pilot_length;
  wire [            `DGN_RATE_W-1:0] code_nominal;

  // configuration bus
  wire                               cfg_write;
  wire [            `DGN_ADDR_W-1:0] cfg_addr;
  wire [            `DGN_DATA_W-1:0] cfg_wdata;
  wire                               cfg_front_valid;
  wire                               cfg_front_ack;
  wire                               cfg_front_error;
  wire [            `DGN_DATA_W-1:0] cfg_front_rdata;
  wire                               cfg_seq_valid;
  wire                               cfg_seq_ack;
  wire                               cfg_seq_error;
  wire [            `DGN_DATA_W-1:0] cfg_seq_rdata;
  wire                               cfg_loop_valid;
  wire                               cfg_loop_ack;
  wire                               cfg_loop_error;
  wire [            `DGN_DATA_W-1:0] cfg_loop_rdata;
  wire                               cfg_engine_valid;
  wire                               cfg_engine_ack;
  wire                               cfg_engine_error;
  wire [            `DGN_DATA_W-1:0] cfg_engine_rdata;

  // sample frame
  wire                               frame_valid;
  wire [          `DGN_SAMPLE_W-1:0] frame_i;
  wire [          `DGN_SAMPLE_W-1:0] frame_q;
  wire                               frame_tic;
  wire [        `DGN_POSITION_W-1:0] frame_position;
  wire [          `DGN_PERIOD_W-1:0] frame_period;
  wire                               tic_block;

  // events
  wire                               sample_drop_event;
  wire                               sample_gap_event;
  wire                               tic_overrun_event;
  wire [                  LANES-1:0] dump_overrun_event;
  wire [                  LANES-1:0] loop_late_event;
  wire                               state_change_event;
  wire                               lock_change_event;
  wire                               missed_arm_event;

  // lane control from the sequencer, payload shared by the lanes
  wire [                  LANES-1:0] ctl_valid;
  wire [                  LANES-1:0] ctl_ready;
  wire [            `DGN_WORD_W-1:0] ctl_data;
  wire                               ctl_last;

  // rate writes from the loop processor
  wire [            `DGN_SLOT_W-1:0] rate_slot;
  wire [             `DGN_GEN_W-1:0] rate_generation;
  wire [            `DGN_RATE_W-1:0] rate_carrier;
  wire [            `DGN_RATE_W-1:0] rate_code;
  wire [      `DGN_PERIOD_LOW_W-1:0] rate_period;
  wire [                  LANES-1:0] lane_rate_valid;
  wire [                  LANES-1:0] lane_rate_ready;

  // dumps, events and tic readout from the lanes
  wire [                  LANES-1:0] dump_valid;
  wire [                  LANES-1:0] dump_ready;
  wire [      LANES*`DGN_SLOT_W-1:0] dump_channel;
  wire [       LANES*`DGN_GEN_W-1:0] dump_generation;
  wire [                  LANES-1:0] dump_half;
  wire [ LANES*`DGN_DUMP_SUMS_W-1:0] dump_sums;
  wire [                  LANES-1:0] dump_data_chip;
  wire [                  LANES-1:0] dump_pilot_chip;
  wire [ LANES*`DGN_SEC_INDEX_W-1:0] dump_data_index;
  wire [ LANES*`DGN_SEC_INDEX_W-1:0] dump_pilot_index;
  wire [  LANES*`DGN_POSITION_W-1:0] dump_position;
  wire [LANES*`DGN_PERIOD_LOW_W-1:0] dump_period;

  wire [                  LANES-1:0] lane_event_valid;
  wire [                  LANES-1:0] lane_event_ready;
  wire [LANES*`DGN_LANE_EVENT_W-1:0] lane_event_type;
  wire [      LANES*`DGN_SLOT_W-1:0] lane_event_channel;
  wire [       LANES*`DGN_GEN_W-1:0] lane_event_generation;

  wire [                  LANES-1:0] tic_valid;
  wire [                  LANES-1:0] tic_ready;
  wire [      LANES*`DGN_SLOT_W-1:0] tic_channel;
  wire [                  LANES-1:0] tic_active;
  wire [                  LANES-1:0] tic_last;
  wire [      LANES*`DGN_CHIP_W-1:0] tic_chip;
  wire [     LANES*`DGN_PHASE_W-1:0] tic_fraction;
  wire [     LANES*`DGN_PHASE_W-1:0] tic_phase;
  wire [    LANES*`DGN_CYCLES_W-1:0] tic_cycles;
  wire [ LANES*`DGN_SEC_INDEX_W-1:0] tic_data_index;
  wire [ LANES*`DGN_SEC_INDEX_W-1:0] tic_pilot_index;
  wire [    LANES*`DGN_SYMBOL_W-1:0] tic_symbols;
  wire [       LANES*`DGN_GEN_W-1:0] tic_generation;

  // loop jobs and results
  wire                               job_valid;
  wire                               job_ready;
  wire [            `DGN_WORD_W-1:0] job_data;
  wire                               job_last;

  wire                               result_valid;
  wire                               result_ready;
  wire [         `DGN_CHANNEL_W-1:0] result_channel;
  wire [             `DGN_GEN_W-1:0] result_generation;
  wire [            `DGN_RATE_W-1:0] result_carrier_rate;
  wire [            `DGN_RATE_W-1:0] result_code_rate;
  wire [      `DGN_PERIOD_LOW_W-1:0] result_period;
  wire                               result_lock;
  wire                               result_lock_change;
  wire [             `DGN_CN0_W-1:0] result_cn0;

  // commands against the commit of a loop job
  wire                               command_held;
  wire [         `DGN_CHANNEL_W-1:0] command_channel;
  wire                               commit_valid;
  wire [         `DGN_CHANNEL_W-1:0] commit_channel;

  // records
  wire                               seq_rec_valid;
  wire                               seq_rec_ready;
  wire [            `DGN_DATA_W-1:0] seq_rec_data;
  wire                               seq_rec_last;

  // reacquisition requests and automatic handoffs
  wire [LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] channel_generation;
  wire                               reacq_valid;
  wire                               reacq_ready;
  wire [            `DGN_WORD_W-1:0] reacq_data;
  wire                               reacq_last;
  wire                               handoff_valid;
  wire                               handoff_ready;
  wire [         `DGN_CHANNEL_W-1:0] handoff_channel;
  wire [             `DGN_GEN_W-1:0] handoff_generation;
  wire                               handoff_detected;
  wire [            `DGN_RATE_W-1:0] handoff_carrier_rate;
  wire [            `DGN_RATE_W-1:0] handoff_code_rate;
  wire [        `DGN_ARM_TIME_W-1:0] handoff_arm_time;
  wire [          2*`DGN_LFSR_W-1:0] handoff_data_states;
  wire [          2*`DGN_LFSR_W-1:0] handoff_pilot_states;

  // search records and events
  wire                               engine_rec_valid;
  wire                               engine_rec_ready;
  wire [            `DGN_DATA_W-1:0] engine_rec_data;
  wire                               engine_rec_last;
  wire                               search_done_event;
  wire                               search_skip_event;
  wire                               job_refused_event;

  dgn_sample_front u_sample_front (
      .fe_clk           (fe_clk),
      .fe_rst_n         (fe_rst_sync_n),
      .fe_rst_raw_n     (fe_rst_n),
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_sync_n),
      .core_rst_raw_n   (core_rst_n),
      .s_sample_valid   (s_sample_valid),
      .s_sample_i       (s_sample_i),
      .s_sample_q       (s_sample_q),
      .tic_in           (tic_in),
      .code_length      (code_length),
      .tic_block        (tic_block),
      .s_cfg_valid      (cfg_front_valid),
      .s_cfg_write      (cfg_write),
      .s_cfg_addr       (cfg_addr),
      .s_cfg_wdata      (cfg_wdata),
      .s_cfg_ack        (cfg_front_ack),
      .s_cfg_error      (cfg_front_error),
      .s_cfg_rdata      (cfg_front_rdata),
      .m_frame_valid    (frame_valid),
      .m_frame_i        (frame_i),
      .m_frame_q        (frame_q),
      .m_frame_tic      (frame_tic),
      .m_frame_position (frame_position),
      .m_frame_period   (frame_period),
      .sample_drop_event(sample_drop_event),
      .sample_gap_event (sample_gap_event),
      .tic_overrun_event(tic_overrun_event)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      dgn_lane #(
          .LANE    (lane),
          .CHANNELS(LANE_CHANNELS)
      ) u_lane (
          .clk                 (core_clk),
          .rst_n               (core_rst_sync_n),
          .s_frame_valid       (frame_valid),
          .s_frame_i           (frame_i),
          .s_frame_q           (frame_q),
          .s_frame_tic         (frame_tic),
          .s_frame_position    (frame_position),
          .s_frame_period      (frame_period[`DGN_PERIOD_LOW_W-1:0]),
          .data_taps_a         (data_taps_a),
          .data_taps_b         (data_taps_b),
          .pilot_taps_a        (pilot_taps_a),
          .pilot_taps_b        (pilot_taps_b),
          .code_length         (code_length),
          .short_cycle         (short_cycle),
          .sec_data            (sec_data),
          .sec_data_length     (sec_data_length),
          .sec_pilot           (sec_pilot),
          .sec_pilot_length    (sec_pilot_length),
          .s_ctl_valid         (ctl_valid[lane]),
          .s_ctl_ready         (ctl_ready[lane]),
          .s_ctl_data          (ctl_data),
          .s_ctl_last          (ctl_last),
          .s_rate_valid        (lane_rate_valid[lane]),
          .s_rate_ready        (lane_rate_ready[lane]),
          .s_rate_channel      (rate_slot),
          .s_rate_generation   (rate_generation),
          .s_rate_carrier      (rate_carrier),
          .s_rate_code         (rate_code),
          .s_rate_period       (rate_period),
          .m_dump_valid        (dump_valid[lane]),
          .m_dump_ready        (dump_ready[lane]),
          .m_dump_channel      (dump_channel[lane*`DGN_SLOT_W+:`DGN_SLOT_W]),
          .m_dump_generation   (dump_generation[lane*`DGN_GEN_W+:`DGN_GEN_W]),
          .m_dump_half         (dump_half[lane]),
          .m_dump_sums         (dump_sums[lane*`DGN_DUMP_SUMS_W+:`DGN_DUMP_SUMS_W]),
          .m_dump_data_chip    (dump_data_chip[lane]),
          .m_dump_pilot_chip   (dump_pilot_chip[lane]),
          .m_dump_data_index   (dump_data_index[lane*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W]),
          .m_dump_pilot_index  (dump_pilot_index[lane*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W]),
          .m_dump_position     (dump_position[lane*`DGN_POSITION_W+:`DGN_POSITION_W]),
          .m_dump_period       (dump_period[lane*`DGN_PERIOD_LOW_W+:`DGN_PERIOD_LOW_W]),
          .m_event_valid       (lane_event_valid[lane]),
          .m_event_ready       (lane_event_ready[lane]),
          .m_event_type        (lane_event_type[lane*`DGN_LANE_EVENT_W+:`DGN_LANE_EVENT_W]),
          .m_event_channel     (lane_event_channel[lane*`DGN_SLOT_W+:`DGN_SLOT_W]),
          .m_event_generation  (lane_event_generation[lane*`DGN_GEN_W+:`DGN_GEN_W]),
          .m_tic_valid         (tic_valid[lane]),
          .m_tic_ready         (tic_ready[lane]),
          .m_tic_channel       (tic_channel[lane*`DGN_SLOT_W+:`DGN_SLOT_W]),
          .m_tic_active        (tic_active[lane]),
          .m_tic_last          (tic_last[lane]),
          .m_tic_chip          (tic_chip[lane*`DGN_CHIP_W+:`DGN_CHIP_W]),
          .m_tic_fraction      (tic_fraction[lane*`DGN_PHASE_W+:`DGN_PHASE_W]),
          .m_tic_phase         (tic_phase[lane*`DGN_PHASE_W+:`DGN_PHASE_W]),
          .m_tic_cycles        (tic_cycles[lane*`DGN_CYCLES_W+:`DGN_CYCLES_W]),
          .m_tic_data_index    (tic_data_index[lane*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W]),
          .m_tic_pilot_index   (tic_pilot_index[lane*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W]),
          .m_tic_symbols       (tic_symbols[lane*`DGN_SYMBOL_W+:`DGN_SYMBOL_W]),
          .m_tic_generation    (tic_generation[lane*`DGN_GEN_W+:`DGN_GEN_W]),
          .overrun_event       (dump_overrun_event[lane]),
          .late_event          (loop_late_event[lane])
      );
    end
  endgenerate

  dgn_chan_seq #(
      .LANES        (LANES),
      .LANE_CHANNELS(LANE_CHANNELS)
  ) u_chan_seq (
      .clk                  (core_clk),
      .rst_n                (core_rst_sync_n),
      .s_frame_period       (frame_period[`DGN_PERIOD_LOW_W-1:0]),
      .s_frame_position     (frame_position),
      .sec_data             (sec_data),
      .sec_data_length      (sec_data_length),
      .sec_pilot            (sec_pilot),
      .sec_pilot_length     (sec_pilot_length),
      .s_cfg_valid          (cfg_seq_valid),
      .s_cfg_write          (cfg_write),
      .s_cfg_addr           (cfg_addr),
      .s_cfg_wdata          (cfg_wdata),
      .s_cfg_ack            (cfg_seq_ack),
      .s_cfg_error          (cfg_seq_error),
      .s_cfg_rdata          (cfg_seq_rdata),
      .s_dump_valid         (dump_valid),
      .s_dump_ready         (dump_ready),
      .s_dump_channel       (dump_channel),
      .s_dump_generation    (dump_generation),
      .s_dump_half          (dump_half),
      .s_dump_sums          (dump_sums),
      .s_dump_data_chip     (dump_data_chip),
      .s_dump_pilot_chip    (dump_pilot_chip),
      .s_dump_data_index    (dump_data_index),
      .s_dump_pilot_index   (dump_pilot_index),
      .s_dump_position      (dump_position),
      .s_dump_period        (dump_period),
      .s_event_valid        (lane_event_valid),
      .s_event_ready        (lane_event_ready),
      .s_event_type         (lane_event_type),
      .s_event_channel      (lane_event_channel),
      .s_event_generation   (lane_event_generation),
      .m_ctl_valid          (ctl_valid),
      .m_ctl_ready          (ctl_ready),
      .m_ctl_data           (ctl_data),
      .m_ctl_last           (ctl_last),
      .m_job_valid          (job_valid),
      .m_job_ready          (job_ready),
      .m_job_data           (job_data),
      .m_job_last           (job_last),
      .s_result_valid       (result_valid),
      .s_result_ready       (result_ready),
      .s_result_channel     (result_channel),
      .s_result_generation  (result_generation),
      .s_result_carrier_rate(result_carrier_rate),
      .s_result_code_rate   (result_code_rate),
      .s_result_period      (result_period),
      .s_result_lock        (result_lock),
      .s_result_lock_change (result_lock_change),
      .s_result_cn0         (result_cn0),
      .channel_generation   (channel_generation),
      .command_held         (command_held),
      .command_channel      (command_channel),
      .commit_valid         (commit_valid),
      .commit_channel       (commit_channel),
      .m_reacq_valid        (reacq_valid),
      .m_reacq_ready        (reacq_ready),
      .m_reacq_data         (reacq_data),
      .m_reacq_last         (reacq_last),
      .s_handoff_valid       (handoff_valid),
      .s_handoff_ready       (handoff_ready),
      .s_handoff_channel     (handoff_channel),
      .s_handoff_generation  (handoff_generation),
      .s_handoff_detected    (handoff_detected),
      .s_handoff_carrier_rate(handoff_carrier_rate),
      .s_handoff_code_rate   (handoff_code_rate),
      .s_handoff_arm_time    (handoff_arm_time),
      .s_handoff_data_states (handoff_data_states),
      .s_handoff_pilot_states(handoff_pilot_states),
      .m_rec_valid          (seq_rec_valid),
      .m_rec_ready          (seq_rec_ready),
      .m_rec_data           (seq_rec_data),
      .m_rec_last           (seq_rec_last),
      .state_change_event   (state_change_event),
      .lock_change_event    (lock_change_event),
      .missed_arm_event     (missed_arm_event)
  );

  dgn_loop_proc #(
      .CHANNELS(LANES * LANE_CHANNELS),
      .LANES   (LANES)
  ) u_loop_proc (
      .clk                  (core_clk),
      .rst_n                (core_rst_sync_n),
      .code_nominal         (code_nominal),
      .channel_generation   (channel_generation),
      .command_held         (command_held),
      .command_channel      (command_channel),
      .s_cfg_valid          (cfg_loop_valid),
      .s_cfg_write          (cfg_write),
      .s_cfg_addr           (cfg_addr),
      .s_cfg_wdata          (cfg_wdata),
      .s_cfg_ack            (cfg_loop_ack),
      .s_cfg_error          (cfg_loop_error),
      .s_cfg_rdata          (cfg_loop_rdata),
      .s_job_valid          (job_valid),
      .s_job_ready          (job_ready),
      .s_job_data           (job_data),
      .s_job_last           (job_last),
      .m_rate_valid         (lane_rate_valid),
      .m_rate_ready         (lane_rate_ready),
      .m_rate_slot          (rate_slot),
      .m_rate_generation    (rate_generation),
      .m_rate_carrier       (rate_carrier),
      .m_rate_code          (rate_code),
      .m_rate_period        (rate_period),
      .m_result_valid       (result_valid),
      .m_result_ready       (result_ready),
      .m_result_channel     (result_channel),
      .m_result_generation  (result_generation),
      .m_result_carrier_rate(result_carrier_rate),
      .m_result_code_rate   (result_code_rate),
      .m_result_period      (result_period),
      .m_result_lock        (result_lock),
      .m_result_lock_change (result_lock_change),
      .m_result_cn0         (result_cn0),
      .commit_valid         (commit_valid),
      .commit_channel       (commit_channel)
  );

  dgn_acq_engine #(
      .CHANNELS(LANES * LANE_CHANNELS)
  ) u_acq_engine (
      .clk              (core_clk),
      .rst_n            (core_rst_sync_n),
      .s_frame_valid    (frame_valid),
      .s_frame_i        (frame_i),
      .s_frame_q        (frame_q),
      .s_frame_tic      (frame_tic),
      .s_frame_position (frame_position),
      .s_frame_period   (frame_period),
      .data_taps_a      (data_taps_a),
      .data_taps_b      (data_taps_b),
      .pilot_taps_a     (pilot_taps_a),
      .pilot_taps_b     (pilot_taps_b),
      .code_length      (code_length),
      .short_cycle      (short_cycle),
      .sec_pilot        (sec_pilot),
      .sec_pilot_length (sec_pilot_length),
      .code_nominal     (code_nominal),
      .channel_generation(channel_generation),
      .s_reacq_valid        (reacq_valid),
      .s_reacq_ready        (reacq_ready),
      .s_reacq_data         (reacq_data),
      .s_reacq_last         (reacq_last),
      .m_handoff_valid       (handoff_valid),
      .m_handoff_ready       (handoff_ready),
      .m_handoff_channel     (handoff_channel),
      .m_handoff_generation  (handoff_generation),
      .m_handoff_detected    (handoff_detected),
      .m_handoff_carrier_rate(handoff_carrier_rate),
      .m_handoff_code_rate   (handoff_code_rate),
      .m_handoff_arm_time    (handoff_arm_time),
      .m_handoff_data_states (handoff_data_states),
      .m_handoff_pilot_states(handoff_pilot_states),
      .s_cfg_valid      (cfg_engine_valid),
      .s_cfg_write      (cfg_write),
      .s_cfg_addr       (cfg_addr),
      .s_cfg_wdata      (cfg_wdata),
      .s_cfg_ack        (cfg_engine_ack),
      .s_cfg_error      (cfg_engine_error),
      .s_cfg_rdata      (cfg_engine_rdata),
      .m_rec_valid      (engine_rec_valid),
      .m_rec_ready      (engine_rec_ready),
      .m_rec_data       (engine_rec_data),
      .m_rec_last       (engine_rec_last),
      .search_done_event(search_done_event),
      .search_skip_event(search_skip_event),
      .job_refused_event(job_refused_event)
  );

  dgn_host_port #(
      .LANES (LANES),
      .ENGINE(1)
  ) u_host_port (
      .clk               (core_clk),
      .rst_n             (core_rst_sync_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .m_cfg_write       (cfg_write),
      .m_cfg_addr        (cfg_addr),
      .m_cfg_wdata       (cfg_wdata),
      .m_cfg_front_valid (cfg_front_valid),
      .m_cfg_front_ack   (cfg_front_ack),
      .m_cfg_front_error (cfg_front_error),
      .m_cfg_front_rdata (cfg_front_rdata),
      .m_cfg_seq_valid   (cfg_seq_valid),
      .m_cfg_seq_ack     (cfg_seq_ack),
      .m_cfg_seq_error   (cfg_seq_error),
      .m_cfg_seq_rdata   (cfg_seq_rdata),
      .m_cfg_loop_valid  (cfg_loop_valid),
      .m_cfg_loop_ack    (cfg_loop_ack),
      .m_cfg_loop_error  (cfg_loop_error),
      .m_cfg_loop_rdata  (cfg_loop_rdata),
      .m_cfg_engine_valid(cfg_engine_valid),
      .m_cfg_engine_ack  (cfg_engine_ack),
      .m_cfg_engine_error(cfg_engine_error),
      .m_cfg_engine_rdata(cfg_engine_rdata),
      .data_taps_a       (data_taps_a),
      .data_taps_b       (data_taps_b),
      .pilot_taps_a      (pilot_taps_a),
      .pilot_taps_b      (pilot_taps_b),
      .code_length       (code_length),
      .short_cycle       (short_cycle),
      .sec_data          (sec_data),
      .sec_data_length   (sec_data_length),
      .sec_pilot         (sec_pilot),
      .sec_pilot_length  (sec_pilot_length),
      .code_nominal      (code_nominal),
      .s_frame_valid     (frame_valid),
      .s_frame_tic       (frame_tic),
      .s_frame_position  (frame_position),
      .s_frame_period    (frame_period),
      .tic_block         (tic_block),
      .s_tic_valid       (tic_valid),
      .s_tic_ready       (tic_ready),
      .s_tic_channel     (tic_channel),
      .s_tic_active      (tic_active),
      .s_tic_last        (tic_last),
      .s_tic_chip        (tic_chip),
      .s_tic_fraction    (tic_fraction),
      .s_tic_phase       (tic_phase),
      .s_tic_cycles      (tic_cycles),
      .s_tic_data_index  (tic_data_index),
      .s_tic_pilot_index (tic_pilot_index),
      .s_tic_symbols     (tic_symbols),
      .s_tic_generation  (tic_generation),
      .s_seq_rec_valid   (seq_rec_valid),
      .s_seq_rec_ready   (seq_rec_ready),
      .s_seq_rec_data    (seq_rec_data),
      .s_seq_rec_last    (seq_rec_last),
      .s_engine_rec_valid(engine_rec_valid),
      .s_engine_rec_ready(engine_rec_ready),
      .s_engine_rec_data (engine_rec_data),
      .s_engine_rec_last (engine_rec_last),
      .sample_drop_event (sample_drop_event),
      .sample_gap_event  (sample_gap_event),
      .tic_overrun_event (tic_overrun_event),
      .dump_overrun_event(dump_overrun_event),
      .loop_late_event   (loop_late_event),
      .state_change_event(state_change_event),
      .lock_change_event (lock_change_event),
      .missed_arm_event  (missed_arm_event),
      .search_done_event (search_done_event),
      .search_skip_event (search_skip_event),
      .job_refused_event (job_refused_event)
  );

endmodule
