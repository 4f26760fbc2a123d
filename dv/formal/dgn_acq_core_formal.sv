`include "dgn_defs.vh"

module dgn_acq_core_formal #(
    parameter PAIR_W    = 5,
    parameter TAG_W     = 18,
    parameter ADDRESS_W = 15
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [    `DGN_LFSR_W-1:0] data_taps_a,
    input wire [    `DGN_LFSR_W-1:0] data_taps_b,
    input wire [    `DGN_LFSR_W-1:0] pilot_taps_a,
    input wire [    `DGN_LFSR_W-1:0] pilot_taps_b,
    input wire [    `DGN_CHIP_W-1:0] code_length,
    input wire [    `DGN_CHIP_W-1:0] short_cycle,
    input wire [                4:0] capture_threshold,
    input wire                       s_frame_valid,
    input wire [  `DGN_SAMPLE_W-1:0] s_frame_i,
    input wire [  `DGN_SAMPLE_W-1:0] s_frame_q,
    input wire [`DGN_POSITION_W-1:0] s_frame_position,
    input wire [  `DGN_PERIOD_W-1:0] s_frame_period,
    input wire                       s_replay_valid,
    input wire [  `DGN_PERIOD_W-1:0] s_replay_period,
    input wire [         PAIR_W-1:0] s_replay_pair,
    input wire                       s_replay_first_term,
    input wire                       s_replay_last_term,
    input wire                       s_replay_pilot_only,
    input wire [                3:0] s_replay_scale,
    input wire [          TAG_W-1:0] s_replay_tag,
    input wire [      ADDRESS_W-1:0] s_replay_address,
    input wire [    `DGN_RATE_W-1:0] s_replay_rate,
    input wire [   `DGN_PHASE_W-1:0] s_replay_phase,
    input wire [                2:0] s_replay_sec,
    input wire                       s_replay_block_first,
    input wire                       s_replay_block_last,
    input wire                       s_replay_coherent,
    input wire [  2*`DGN_LFSR_W-1:0] s_replay_data_states,
    input wire [  2*`DGN_LFSR_W-1:0] s_replay_pilot_states
);

  wire s_replay_ready;

  dgn_acq_core #(
      .PAIR_W   (PAIR_W),
      .TAG_W    (TAG_W),
      .ADDRESS_W(ADDRESS_W)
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
      .capture_valid        (),
      .capture_period       (),
      .s_replay_valid       (s_replay_valid),
      .s_replay_ready       (s_replay_ready),
      .s_replay_period      (s_replay_period),
      .s_replay_pair        (s_replay_pair),
      .s_replay_first_term  (s_replay_first_term),
      .s_replay_last_term   (s_replay_last_term),
      .s_replay_pilot_only  (s_replay_pilot_only),
      .s_replay_scale       (s_replay_scale),
      .s_replay_tag         (s_replay_tag),
      .s_replay_address     (s_replay_address),
      .s_replay_rate        (s_replay_rate),
      .s_replay_phase       (s_replay_phase),
      .s_replay_sec         (s_replay_sec),
      .s_replay_block_first (s_replay_block_first),
      .s_replay_block_last  (s_replay_block_last),
      .s_replay_coherent    (s_replay_coherent),
      .s_replay_data_states (s_replay_data_states),
      .s_replay_pilot_states(s_replay_pilot_states),
      .skip_event           (),
      .idle                 (),
      .m_cell_valid         (),
      .m_cell_pair          (),
      .m_cell_offset        (),
      .m_cell_tag           (),
      .m_cell_energy        (),
      .m_cell_last          ()
  );

  // reference copy of the latest capture's period, reset to zero
  reg [`DGN_PERIOD_W-1:0] reference_period_reg;

  always @(posedge clk) begin
    if (!rst_n) reference_period_reg <= {`DGN_PERIOD_W{1'b0}};
    else if (u_core.done_valid) reference_period_reg <= u_core.done_period;
  end

  wire reference_ready = u_core.capture_next && u_core.latest_valid_reg &&
      (reference_period_reg == s_replay_period);

  // checked from the first reset on, as every register starts unknown
  reg reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  // the period register's only reader agrees with the reference copy
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) assert (u_core.capture_ready == reference_ready);
  end

endmodule
