`include "dgn_defs.vh"

module dgn_acq_engine #(
    parameter CHANNELS = `DGN_CHANNELS
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           s_frame_valid,
    input wire [      `DGN_SAMPLE_W-1:0] s_frame_i,
    input wire [      `DGN_SAMPLE_W-1:0] s_frame_q,
    input wire                           s_frame_tic,
    input wire [    `DGN_POSITION_W-1:0] s_frame_position,
    input wire [      `DGN_PERIOD_W-1:0] s_frame_period,
    input wire [        `DGN_LFSR_W-1:0] data_taps_a,
    input wire [        `DGN_LFSR_W-1:0] data_taps_b,
    input wire [        `DGN_LFSR_W-1:0] pilot_taps_a,
    input wire [        `DGN_LFSR_W-1:0] pilot_taps_b,
    input wire [        `DGN_CHIP_W-1:0] code_length,
    input wire [        `DGN_CHIP_W-1:0] short_cycle,
    input wire [         `DGN_SEC_W-1:0] sec_pilot,
    input wire [  `DGN_SEC_LENGTH_W-1:0] sec_pilot_length,
    input wire [        `DGN_RATE_W-1:0] code_nominal,
    input wire [CHANNELS*`DGN_GEN_W-1:0] channel_generation,

    input  wire                   s_reacq_valid,
    output wire                   s_reacq_ready,
    input  wire [`DGN_WORD_W-1:0] s_reacq_data,
    input  wire                   s_reacq_last,

    output wire                       m_handoff_valid,
    input  wire                       m_handoff_ready,
    output wire [ `DGN_CHANNEL_W-1:0] m_handoff_channel,
    output wire [     `DGN_GEN_W-1:0] m_handoff_generation,
    output wire                       m_handoff_detected,
    output wire [    `DGN_RATE_W-1:0] m_handoff_carrier_rate,
    output wire [    `DGN_RATE_W-1:0] m_handoff_code_rate,
    output wire [`DGN_ARM_TIME_W-1:0] m_handoff_arm_time,
    output wire [  2*`DGN_LFSR_W-1:0] m_handoff_data_states,
    output wire [  2*`DGN_LFSR_W-1:0] m_handoff_pilot_states,

    input  wire                   s_cfg_valid,
    input  wire                   s_cfg_write,
    input  wire [`DGN_ADDR_W-1:0] s_cfg_addr,
    input  wire [`DGN_DATA_W-1:0] s_cfg_wdata,
    output wire                   s_cfg_ack,
    output wire                   s_cfg_error,
    output wire [`DGN_DATA_W-1:0] s_cfg_rdata,
    output wire                   m_rec_valid,
    input  wire                   m_rec_ready,
    output wire [`DGN_DATA_W-1:0] m_rec_data,
    output wire                   m_rec_last,
    output wire                   search_done_event,
    output wire                   search_skip_event,
    output wire                   job_refused_event
);

  localparam ADDRESS_W = 15;
  localparam PAIR_W = 5;
  localparam TAG_W = 20;
  localparam ENERGY_W = 32;

  // job queue and registers
  wire [                 4:0] capture_threshold;
  wire                        cancel;
  wire                        busy;
  wire                        skip_seen;
  wire                        refused;
  wire [        CHANNELS-1:0] channel_advanced;
  wire                        job_load;
  wire                        job_start;
  wire                        job_reacq;
  wire                        reacq_refused;
  wire                        job_handoff;
  wire [  `DGN_CHANNEL_W-1:0] job_channel;
  wire [      `DGN_GEN_W-1:0] job_generation;
  wire [     `DGN_RATE_W-1:0] job_rate;
  wire [                15:0] job_first_bin;
  wire [                 7:0] job_bin_count;
  wire [                15:0] job_bin_step;
  wire [                10:0] job_first_block;
  wire [                 9:0] job_block_count;
  wire [                 4:0] job_pairs;
  wire [                 7:0] job_terms;
  wire [                 6:0] job_coherent;
  wire [                31:0] job_threshold;
  wire [                 1:0] job_mode;
  wire                        job_stop_enable;
  wire [`DGN_SEC_INDEX_W-1:0] job_nh_phase;
  wire [                 3:0] job_scale;
  wire [   2*`DGN_LFSR_W-1:0] job_data_states;
  wire [   2*`DGN_LFSR_W-1:0] job_pilot_states;
  wire [   `DGN_PERIOD_W-1:0] job_reference;
  wire [                 3:0] job_number;

  dgn_acq_jobs #(
      .CHANNELS(CHANNELS)
  ) u_jobs (
      .clk               (clk),
      .rst_n             (rst_n),
      .channel_generation(channel_generation),
      .channel_advanced  (channel_advanced),
      .s_reacq_valid     (s_reacq_valid),
      .s_reacq_ready     (s_reacq_ready),
      .s_reacq_data      (s_reacq_data),
      .s_reacq_last      (s_reacq_last),
      .job_load          (job_load),
      .job_reacq         (job_reacq),
      .reacq_refused     (reacq_refused),
      .job_handoff       (job_handoff),
      .job_channel       (job_channel),
      .job_generation    (job_generation),
      .job_rate          (job_rate),
      .s_cfg_valid       (s_cfg_valid),
      .s_cfg_write       (s_cfg_write),
      .s_cfg_addr        (s_cfg_addr),
      .s_cfg_wdata       (s_cfg_wdata),
      .s_cfg_ack         (s_cfg_ack),
      .s_cfg_error       (s_cfg_error),
      .s_cfg_rdata       (s_cfg_rdata),
      .capture_threshold (capture_threshold),
      .cancel            (cancel),
      .code_length       (code_length),
      .busy              (busy),
      .skip_seen         (skip_seen),
      .refused_event     (refused),
      .job_start         (job_start),
      .job_first_bin     (job_first_bin),
      .job_bin_count     (job_bin_count),
      .job_bin_step      (job_bin_step),
      .job_first_block   (job_first_block),
      .job_block_count   (job_block_count),
      .job_pairs         (job_pairs),
      .job_terms         (job_terms),
      .job_coherent      (job_coherent),
      .job_threshold     (job_threshold),
      .job_mode          (job_mode),
      .job_stop_enable   (job_stop_enable),
      .job_nh_phase      (job_nh_phase),
      .job_scale         (job_scale),
      .job_data_states   (job_data_states),
      .job_pilot_states  (job_pilot_states),
      .job_reference     (job_reference),
      .job_number        (job_number)
  );

  // the scheduler and the peak list take CODE_LENGTH a clock late, which
  // keeps the input port off their division and offset paths
  reg  [   `DGN_CHIP_W-1:0] code_length_reg;

  always @(posedge clk) code_length_reg <= code_length;

  // scheduler
  wire                      stop;
  wire                      withdraw;
  wire [     ADDRESS_W-1:0] offset_base;
  wire                      reacq;
  wire [`DGN_CHANNEL_W-1:0] channel;
  wire                      detected;
  wire [               7:0] best_bin;
  wire [              15:0] best_offset;
  wire                      done;
  wire                      done_cancelled;
  wire                      record_done;
  wire [ `DGN_PERIOD_W-1:0] captures;
  wire [ `DGN_PERIOD_W-1:0] group_period;
  wire                      replay_valid;
  wire                      replay_ready;
  wire [ `DGN_PERIOD_W-1:0] replay_period;
  wire [        PAIR_W-1:0] replay_pair;
  wire                      replay_first_term;
  wire                      replay_last_term;
  wire                      replay_block_first;
  wire                      replay_block_last;
  wire                      replay_coherent;
  wire                      replay_pilot_only;
  wire [               3:0] replay_scale;
  wire [         TAG_W-1:0] replay_tag;
  wire [     ADDRESS_W-1:0] replay_address;
  wire [   `DGN_RATE_W-1:0] replay_rate;
  wire [  `DGN_PHASE_W-1:0] replay_phase;
  wire [               2:0] replay_sec;
  wire [ 2*`DGN_LFSR_W-1:0] replay_data_states;
  wire [ 2*`DGN_LFSR_W-1:0] replay_pilot_states;
  wire                      skip_event;
  wire                      core_idle;

  dgn_acq_sched #(
      .ADDRESS_W(ADDRESS_W),
      .PAIR_W   (PAIR_W),
      .TAG_W    (TAG_W),
      .CHANNELS (CHANNELS)
  ) u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .code_nominal          (code_nominal),
      .channel_advanced      (channel_advanced),
      .job_load              (job_load),
      .job_reacq             (job_reacq),
      .reacq_refused         (reacq_refused),
      .job_handoff           (job_handoff),
      .job_channel           (job_channel),
      .job_generation        (job_generation),
      .job_rate              (job_rate),
      .withdraw              (withdraw),
      .offset_base           (offset_base),
      .reacq                 (reacq),
      .channel               (channel),
      .detected              (detected),
      .best_bin              (best_bin),
      .best_offset           (best_offset),
      .m_handoff_valid       (m_handoff_valid),
      .m_handoff_ready       (m_handoff_ready),
      .m_handoff_channel     (m_handoff_channel),
      .m_handoff_generation  (m_handoff_generation),
      .m_handoff_detected    (m_handoff_detected),
      .m_handoff_carrier_rate(m_handoff_carrier_rate),
      .m_handoff_code_rate   (m_handoff_code_rate),
      .m_handoff_arm_time    (m_handoff_arm_time),
      .m_handoff_data_states (m_handoff_data_states),
      .m_handoff_pilot_states(m_handoff_pilot_states),
      .code_length           (code_length_reg),
      .sec_pilot             (sec_pilot),
      .sec_pilot_length      (sec_pilot_length),
      .s_frame_valid         (s_frame_valid),
      .s_frame_period        (s_frame_period),
      .job_start             (job_start),
      .job_first_bin         (job_first_bin),
      .job_bin_count         (job_bin_count),
      .job_bin_step          (job_bin_step),
      .job_first_block       (job_first_block),
      .job_block_count       (job_block_count),
      .job_pairs             (job_pairs),
      .job_terms             (job_terms),
      .job_coherent          (job_coherent),
      .job_mode              (job_mode),
      .job_nh_phase          (job_nh_phase),
      .job_reference         (job_reference),
      .job_scale             (job_scale),
      .job_data_states       (job_data_states),
      .job_pilot_states      (job_pilot_states),
      .cancel                (cancel),
      .stop                  (stop),
      .busy                  (busy),
      .skip_seen_event       (skip_seen),
      .done_event            (done),
      .done_cancelled        (done_cancelled),
      .record_done           (record_done),
      .captures              (captures),
      .group_period          (group_period),
      .m_replay_valid        (replay_valid),
      .m_replay_ready        (replay_ready),
      .m_replay_period       (replay_period),
      .m_replay_pair         (replay_pair),
      .m_replay_first_term   (replay_first_term),
      .m_replay_last_term    (replay_last_term),
      .m_replay_block_first  (replay_block_first),
      .m_replay_block_last   (replay_block_last),
      .m_replay_coherent     (replay_coherent),
      .m_replay_pilot_only   (replay_pilot_only),
      .m_replay_scale        (replay_scale),
      .m_replay_data_states  (replay_data_states),
      .m_replay_pilot_states (replay_pilot_states),
      .m_replay_tag          (replay_tag),
      .m_replay_address      (replay_address),
      .m_replay_rate         (replay_rate),
      .m_replay_phase        (replay_phase),
      .m_replay_sec          (replay_sec),
      .skip_event            (skip_event),
      .core_idle             (core_idle)
  );

  // datapath
  wire                     capture_valid;
  wire [`DGN_PERIOD_W-1:0] capture_period;
  wire                     cell_valid;
  wire [       PAIR_W-1:0] cell_pair;
  wire [              5:0] cell_offset;
  wire [        TAG_W-1:0] cell_tag;
  wire [     ENERGY_W-1:0] cell_energy;
  wire                     cell_last;

  dgn_acq_core #(
      .ADDRESS_W(ADDRESS_W),
      .PAIR_W   (PAIR_W),
      .TAG_W    (TAG_W),
      .ENERGY_W (ENERGY_W)
  ) u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .data_taps_a          (data_taps_a),
      .data_taps_b          (data_taps_b),
      .pilot_taps_a         (pilot_taps_a),
      .pilot_taps_b         (pilot_taps_b),
      .code_length          (code_length),
      .short_cycle          (short_cycle),
      .capture_threshold    (capture_threshold),
      .s_frame_valid        (s_frame_valid),
      .s_frame_i            (s_frame_i),
      .s_frame_q            (s_frame_q),
      .s_frame_position     (s_frame_position),
      .s_frame_period       (s_frame_period),
      .capture_valid        (capture_valid),
      .capture_period       (capture_period),
      .s_replay_valid       (replay_valid),
      .s_replay_ready       (replay_ready),
      .s_replay_period      (replay_period),
      .s_replay_pair        (replay_pair),
      .s_replay_first_term  (replay_first_term),
      .s_replay_last_term   (replay_last_term),
      .s_replay_pilot_only  (replay_pilot_only),
      .s_replay_scale       (replay_scale),
      .s_replay_tag         (replay_tag),
      .s_replay_address     (replay_address),
      .s_replay_rate        (replay_rate),
      .s_replay_phase       (replay_phase),
      .s_replay_sec         (replay_sec),
      .s_replay_block_first (replay_block_first),
      .s_replay_block_last  (replay_block_last),
      .s_replay_coherent    (replay_coherent),
      .s_replay_data_states (replay_data_states),
      .s_replay_pilot_states(replay_pilot_states),
      .skip_event           (skip_event),
      .idle                 (core_idle),
      .m_cell_valid         (cell_valid),
      .m_cell_pair          (cell_pair),
      .m_cell_offset        (cell_offset),
      .m_cell_tag           (cell_tag),
      .m_cell_energy        (cell_energy),
      .m_cell_last          (cell_last)
  );

  // peak list and record, a channel's job under the channel's own source
  wire [4:0] record_source = reacq ? {1'b0, channel} : `DGN_SOURCE_HOST_JOB;

  dgn_acq_peaks #(
      .TAG_W   (TAG_W),
      .ENERGY_W(ENERGY_W)
  ) u_peaks (
      .clk            (clk),
      .rst_n          (rst_n),
      .code_length    (code_length_reg),
      .job_start      (job_start),
      .job_threshold  (job_threshold),
      .job_stop_enable(job_stop_enable),
      .job_number     (job_number),
      .source         (record_source),
      .offset_base    (offset_base),
      .cancel         (withdraw),
      .detected       (detected),
      .best_bin       (best_bin),
      .best_offset    (best_offset),
      .running        (busy),
      .s_cell_valid   (cell_valid),
      .s_cell_offset  (cell_offset),
      .s_cell_tag     (cell_tag),
      .s_cell_energy  (cell_energy),
      .s_cell_last    (cell_last),
      .stop           (stop),
      .record_start   (done && !done_cancelled),
      .group_period   (group_period),
      .captures       (captures),
      .record_done    (record_done),
      .m_rec_valid    (m_rec_valid),
      .m_rec_ready    (m_rec_ready),
      .m_rec_data     (m_rec_data),
      .m_rec_last     (m_rec_last)
  );

  wire unused_engine = ^{s_frame_tic, capture_valid, capture_period, cell_pair};

  assign search_done_event = record_done;
  assign search_skip_event = skip_event;
  assign job_refused_event = refused;

endmodule
