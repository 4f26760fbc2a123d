`include "dgn_defs.vh"

module dgn_acq_core #(
    parameter TAPS      = 64,
    parameter ADDRESS_W = 15,
    parameter WORD_W    = 12,
    parameter PAIR_W    = 5,
    parameter TAG_W     = 18,
    parameter ENERGY_W  = 32
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [    `DGN_LFSR_W-1:0] data_taps_a,
    input  wire [    `DGN_LFSR_W-1:0] data_taps_b,
    input  wire [    `DGN_LFSR_W-1:0] pilot_taps_a,
    input  wire [    `DGN_LFSR_W-1:0] pilot_taps_b,
    input  wire [    `DGN_CHIP_W-1:0] code_length,
    input  wire [    `DGN_CHIP_W-1:0] short_cycle,
    input  wire [                4:0] capture_threshold,
    input  wire                       s_frame_valid,
    input  wire [  `DGN_SAMPLE_W-1:0] s_frame_i,
    input  wire [  `DGN_SAMPLE_W-1:0] s_frame_q,
    input  wire [`DGN_POSITION_W-1:0] s_frame_position,
    input  wire [  `DGN_PERIOD_W-1:0] s_frame_period,
    output wire                       capture_valid,
    output wire [  `DGN_PERIOD_W-1:0] capture_period,
    input  wire                       s_replay_valid,
    output wire                       s_replay_ready,
    input  wire [  `DGN_PERIOD_W-1:0] s_replay_period,
    input  wire [         PAIR_W-1:0] s_replay_pair,
    input  wire                       s_replay_first_term,
    input  wire                       s_replay_last_term,
    input  wire                       s_replay_pilot_only,
    input  wire [                3:0] s_replay_scale,
    input  wire [          TAG_W-1:0] s_replay_tag,
    input  wire [      ADDRESS_W-1:0] s_replay_address,
    input  wire [    `DGN_RATE_W-1:0] s_replay_rate,
    input  wire [   `DGN_PHASE_W-1:0] s_replay_phase,
    input  wire [                2:0] s_replay_sec,
    input  wire                       s_replay_block_first,
    input  wire                       s_replay_block_last,
    input  wire                       s_replay_coherent,
    input  wire [  2*`DGN_LFSR_W-1:0] s_replay_data_states,
    input  wire [  2*`DGN_LFSR_W-1:0] s_replay_pilot_states,
    output reg                        skip_event,
    output wire                       idle,
    output wire                       m_cell_valid,
    output wire [         PAIR_W-1:0] m_cell_pair,
    output wire [                5:0] m_cell_offset,
    output wire [          TAG_W-1:0] m_cell_tag,
    output wire [       ENERGY_W-1:0] m_cell_energy,
    output wire                       m_cell_last
);

  localparam VALUE_W = 5;
  localparam TERM_W = 4;
  localparam SUM_W = 18;
  localparam LANES = 20;
  localparam ROW_W = 4;
  localparam BUDGET_W = 20;
  // set-up, pre-roll and pipeline of one replay beyond its 2L reads
  localparam [BUDGET_W-1:0] REPLAY_EXTRA = 84;

  // capture
  wire                       read_enable;
  wire                       read_bank;
  wire [         WORD_W-1:0] read_address;
  wire [               31:0] read_data;
  wire                       done_valid;
  wire [  `DGN_PERIOD_W-1:0] done_period;
  wire [`DGN_POSITION_W-1:0] frames_left;
  wire [  `DGN_PERIOD_W-1:0] writing_period;

  dgn_acq_capture #(
      .WORD_W(WORD_W)
  ) u_capture (
      .clk             (clk),
      .rst_n           (rst_n),
      .code_length     (code_length),
      .threshold       (capture_threshold),
      .s_frame_valid   (s_frame_valid),
      .s_frame_i       (s_frame_i),
      .s_frame_q       (s_frame_q),
      .s_frame_position(s_frame_position),
      .s_frame_period  (s_frame_period),
      .read_enable     (read_enable),
      .read_bank       (read_bank),
      .read_address    (read_address),
      .read_data       (read_data),
      .done_valid      (done_valid),
      .done_period     (done_period),
      .writing_period  (writing_period),
      .frames_left     (frames_left)
  );

  assign capture_valid  = done_valid;
  assign capture_period = done_period;

  // latest complete capture
  reg                     latest_valid_reg;
  reg [`DGN_PERIOD_W-1:0] latest_period_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      latest_valid_reg  <= 1'b0;
      latest_period_reg <= {`DGN_PERIOD_W{1'b0}};
    end else if (done_valid) begin
      latest_valid_reg  <= 1'b1;
      latest_period_reg <= done_period;
    end
  end

  // clocks before the writer returns to the bank of the latest capture, at
  // ten clocks a frame at the most; counted from the frame, less two clocks
  // of latency
  reg                      frame_seen_reg;
  reg  [     BUDGET_W-1:0] budget_reg;

  wire [`DGN_POSITION_W:0] frames = {1'b0, frames_left} + 1'b1;
  wire [     BUDGET_W-1:0] frame_budget = {frames, 3'b000} + {2'b00, frames, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_seen_reg <= 1'b0;
      budget_reg     <= {BUDGET_W{1'b0}};
    end else begin
      frame_seen_reg <= s_frame_valid;
      if (frame_seen_reg) budget_reg <= frame_budget - {{(BUDGET_W - 2) {1'b0}}, 2'd2};
      else if (budget_reg != {BUDGET_W{1'b0}}) budget_reg <= budget_reg - 1'b1;
    end
  end

  wire [BUDGET_W-1:0] replay_need = {{(BUDGET_W - `DGN_CHIP_W - 1) {1'b0}}, code_length, 1'b0} +
      REPLAY_EXTRA;

  // replay requests: wait for the capture, skip one that cannot finish
  reg [1:0] flight_reg;
  wire replay_start_ready;
  wire drain_walking;
  reg drain_walking_reg;

  // a request waits while its period is being captured, runs in the next
  // period if its capture is complete and the budget allows, and is skipped
  // otherwise
  wire capture_filling = (writing_period == s_replay_period);
  wire capture_next = (writing_period == s_replay_period + 1'b1);
  wire capture_ready = capture_next && latest_valid_reg && (latest_period_reg == s_replay_period);
  wire room = replay_start_ready && (flight_reg != 2'd2) && !frame_seen_reg;
  wire fits = budget_reg >= replay_need;
  wire start = s_replay_valid && room && capture_ready && fits;
  wire skip = s_replay_valid && room && !capture_filling && !(capture_ready && fits);

  assign s_replay_ready = start || skip;

  wire drain_done = drain_walking_reg && !drain_walking;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg        <= 2'd0;
      drain_walking_reg <= 1'b0;
      skip_event        <= 1'b0;
    end else begin
      drain_walking_reg <= drain_walking;
      skip_event        <= skip;
      flight_reg        <= flight_reg + (start ? 2'd1 : 2'd0) - (drain_done ? 2'd1 : 2'd0);
    end
  end

  // replay
  wire                     tap_valid;
  wire                     tap_first;
  wire                     tap_last;
  wire                     tap_data_chip;
  wire                     tap_pilot_chip;
  wire [TAPS*2*TERM_W-1:0] tap_samples;

  dgn_acq_replay #(
      .TAPS     (TAPS),
      .ADDRESS_W(ADDRESS_W),
      .WORD_W   (WORD_W),
      .VALUE_W  (VALUE_W),
      .TERM_W   (TERM_W)
  ) u_replay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .data_taps_a         (data_taps_a),
      .data_taps_b         (data_taps_b),
      .pilot_taps_a        (pilot_taps_a),
      .pilot_taps_b        (pilot_taps_b),
      .code_length         (code_length),
      .short_cycle         (short_cycle),
      .s_start_valid       (start),
      .s_start_ready       (replay_start_ready),
      .s_start_bank        (s_replay_period[0]),
      .s_start_address     (s_replay_address),
      .s_start_rate        (s_replay_rate),
      .s_start_phase       (s_replay_phase),
      .s_start_data_states (s_replay_data_states),
      .s_start_pilot_states(s_replay_pilot_states),
      .s_start_wipe        (s_replay_pilot_only),
      .s_start_sec         (s_replay_sec),
      .read_enable         (read_enable),
      .read_bank           (read_bank),
      .read_address        (read_address),
      .read_data           (read_data),
      .m_tap_valid         (tap_valid),
      .m_tap_first         (tap_first),
      .m_tap_last          (tap_last),
      .m_tap_data_chip     (tap_data_chip),
      .m_tap_pilot_chip    (tap_pilot_chip),
      .m_tap_samples       (tap_samples)
  );

  // replay tags wait in a two-entry queue until their bank drains
  localparam ENTRY_W = PAIR_W + 6 + 4 + TAG_W;

  reg [ENTRY_W-1:0] entry_reg       [0:1];
  reg               entry_write_reg;
  reg               entry_read_reg;

  always @(posedge clk) begin
    if (!rst_n) entry_write_reg <= 1'b0;
    else if (start) entry_write_reg <= !entry_write_reg;
  end

  always @(posedge clk) begin
    if (start)
      entry_reg[entry_write_reg] <= {
        s_replay_pair,
        s_replay_first_term,
        s_replay_last_term,
        s_replay_block_first,
        s_replay_block_last,
        s_replay_coherent,
        s_replay_pilot_only,
        s_replay_scale,
        s_replay_tag
      };
  end

  wire [    ENTRY_W-1:0] entry = entry_reg[entry_read_reg];

  // tap sums
  wire                   taps_done;
  wire                   taps_done_bank;
  wire                   taps_busy;
  wire                   drain_read;
  wire                   drain_bank;
  wire [      ROW_W-1:0] drain_row;
  wire [LANES*SUM_W-1:0] drain_data;

  dgn_acq_taps #(
      .TAPS   (TAPS),
      .TERM_W (TERM_W),
      .SUM_W  (SUM_W),
      .LANES  (LANES),
      .ROW_W  (ROW_W),
      .LENGTH_W(`DGN_CHIP_W)
  ) u_taps (
      .clk             (clk),
      .rst_n           (rst_n),
      .code_length     (code_length),
      .s_tap_valid     (tap_valid),
      .s_tap_first     (tap_first),
      .s_tap_last      (tap_last),
      .s_tap_data_chip (tap_data_chip),
      .s_tap_pilot_chip(tap_pilot_chip),
      .s_tap_samples   (tap_samples),
      .done_valid      (taps_done),
      .done_bank       (taps_done_bank),
      .busy            (taps_busy),
      .drain_read      (drain_read),
      .drain_bank      (drain_bank),
      .drain_row       (drain_row),
      .drain_data      (drain_data)
  );

  // drain
  reg  pending_reg;
  reg  pending_bank_reg;
  wire drain_ready;
  wire drain_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg      <= 1'b0;
      pending_bank_reg <= 1'b0;
      entry_read_reg   <= 1'b0;
    end else begin
      if (taps_done) begin
        pending_reg      <= 1'b1;
        pending_bank_reg <= taps_done_bank;
      end else if (pending_reg && drain_ready) begin
        pending_reg <= 1'b0;
      end
      if (pending_reg && drain_ready) entry_read_reg <= !entry_read_reg;
    end
  end

  dgn_acq_drain #(
      .TAPS  (TAPS),
      .LANES (LANES),
      .ROW_W (ROW_W),
      .SUM_W (SUM_W),
      .PAIR_W(PAIR_W),
      .TAG_W (TAG_W)
  ) u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_bank_valid (pending_reg),
      .s_bank_ready (drain_ready),
      .s_bank       (pending_bank_reg),
      .s_pair       (entry[ENTRY_W-1-:PAIR_W]),
      .s_first_term (entry[TAG_W+4+5]),
      .s_last_term  (entry[TAG_W+4+4]),
      .s_block_first(entry[TAG_W+4+3]),
      .s_block_last (entry[TAG_W+4+2]),
      .s_coherent   (entry[TAG_W+4+1]),
      .s_pilot_only (entry[TAG_W+4]),
      .s_scale      (entry[TAG_W+:4]),
      .s_tag        (entry[TAG_W-1:0]),
      .busy         (drain_busy),
      .walking      (drain_walking),
      .sums_read    (drain_read),
      .sums_bank    (drain_bank),
      .sums_row     (drain_row),
      .sums_data    (drain_data),
      .m_cell_valid (m_cell_valid),
      .m_cell_pair  (m_cell_pair),
      .m_cell_offset(m_cell_offset),
      .m_cell_tag   (m_cell_tag),
      .m_cell_energy(m_cell_energy),
      .m_cell_last  (m_cell_last)
  );

  assign idle = replay_start_ready && !taps_busy && !pending_reg && !drain_busy &&
      (flight_reg == 2'd0);

endmodule
