`include "dgn_defs.vh"

module dgn_chan_seq_checker #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS,
    parameter COMMAND_DEPTH = 1,
    parameter STATUS_DEPTH  = 32,
    parameter CFG_LIMIT     = 48,
    parameter HANDOFF_LIMIT = 1000
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_cfg_valid,
    input logic                   s_cfg_write,
    input logic [`DGN_ADDR_W-1:0] s_cfg_addr,
    input logic [`DGN_DATA_W-1:0] s_cfg_wdata,
    input logic                   s_cfg_ack,

    input logic [                  LANES-1:0] s_dump_valid,
    input logic [                  LANES-1:0] s_dump_ready,
    input logic [      LANES*`DGN_SLOT_W-1:0] s_dump_channel,
    input logic [       LANES*`DGN_GEN_W-1:0] s_dump_generation,
    input logic [                  LANES-1:0] s_dump_half,
    input logic [ LANES*`DGN_DUMP_SUMS_W-1:0] s_dump_sums,
    input logic [LANES*`DGN_PERIOD_LOW_W-1:0] s_dump_period,

    input logic [                  LANES-1:0] s_event_valid,
    input logic [                  LANES-1:0] s_event_ready,
    input logic [LANES*`DGN_LANE_EVENT_W-1:0] s_event_type,
    input logic [      LANES*`DGN_SLOT_W-1:0] s_event_channel,
    input logic [       LANES*`DGN_GEN_W-1:0] s_event_generation,

    input logic [             LANES-1:0] m_ctl_valid,
    input logic [             LANES-1:0] m_ctl_ready,
    input logic [    `DGN_LANE_OP_W-1:0] m_ctl_op,
    input logic [       `DGN_SLOT_W-1:0] m_ctl_channel,
    input logic [        `DGN_GEN_W-1:0] m_ctl_generation,
    input logic [       `DGN_RATE_W-1:0] m_ctl_carrier_rate,
    input logic [       `DGN_RATE_W-1:0] m_ctl_code_rate,
    input logic [                  31:0] m_ctl_arm_time,
    input logic                          m_ctl_half_dump,
    input logic [                   1:0] m_ctl_secondary_mask,
    input logic [ `DGN_PERIOD_LOW_W-1:0] m_ctl_period,
    input logic [2*`DGN_SEC_INDEX_W-1:0] m_ctl_secondary,

    input logic                            m_job_valid,
    input logic                            m_job_ready,
    input logic [     `DGN_JOB_TYPE_W-1:0] m_job_type,
    input logic [      `DGN_CHANNEL_W-1:0] m_job_channel,
    input logic [          `DGN_GEN_W-1:0] m_job_generation,
    input logic [    `DGN_JOB_FLAGS_W-1:0] m_job_flags,
    input logic [   `DGN_PERIOD_LOW_W-1:0] m_job_period,
    input logic [`DGN_COHERENT_SUMS_W-1:0] m_job_sums,
    input logic [    `DGN_HALF_SUMS_W-1:0] m_job_half_sums,
    input logic [         `DGN_RATE_W-1:0] m_job_init_carrier,
    input logic [         `DGN_RATE_W-1:0] m_job_init_code,

    input logic                      s_result_valid,
    input logic                      s_result_ready,
    input logic [`DGN_CHANNEL_W-1:0] s_result_channel,
    input logic [    `DGN_GEN_W-1:0] s_result_generation,
    input logic [   `DGN_RATE_W-1:0] s_result_carrier_rate,
    input logic [   `DGN_RATE_W-1:0] s_result_code_rate,

    input logic                         m_reacq_valid,
    input logic                         m_reacq_ready,
    input logic [   `DGN_CHANNEL_W-1:0] m_reacq_channel,
    input logic [       `DGN_GEN_W-1:0] m_reacq_generation,
    input logic [      `DGN_RATE_W-1:0] m_reacq_carrier_rate,
    input logic [  `DGN_POSITION_W-1:0] m_reacq_position,
    input logic [`DGN_PERIOD_LOW_W-1:0] m_reacq_period,
    input logic [ `DGN_SEC_INDEX_W-1:0] m_reacq_pilot_index,
    input logic [    2*`DGN_LFSR_W-1:0] m_reacq_data_states,
    input logic [    2*`DGN_LFSR_W-1:0] m_reacq_pilot_states,

    input logic s_handoff_valid,
    input logic s_handoff_ready,

    input logic                   m_rec_valid,
    input logic                   m_rec_ready,
    input logic [`DGN_DATA_W-1:0] m_rec_data,
    input logic                   m_rec_last,

    input logic [  LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] generation,
    input logic [LANES*LANE_CHANNELS*`DGN_STATE_W-1:0] state,
    input logic [             LANES*LANE_CHANNELS-1:0] inverted,
    input logic                                        lock_change_event,
    input logic [             LANES*LANE_CHANNELS-1:0] locked,
    input logic                                        sync_valid,
    input logic                                        sync_done,
    input logic [                  `DGN_CHANNEL_W-1:0] sync_channel,
    input logic                                        symbol_valid,
    input logic                                        symbol_ready,
    input logic [                     `DGN_DATA_W-1:0] symbol_word,
    input logic [                     `DGN_DATA_W-1:0] symbol_value,
    input logic                                        interval_other,
    input logic [             LANES*LANE_CHANNELS-1:0] records_enable,
    input logic [             LANES*LANE_CHANNELS-1:0] loop_enable,
    input logic [             LANES*LANE_CHANNELS-1:0] job_pending,
    input logic                                        interval_end,
    input logic [                  `DGN_CHANNEL_W-1:0] interval_end_channel,
    input logic [             $clog2(COMMAND_DEPTH):0] command_level,
    input logic [       $clog2(LANES*LANE_CHANNELS):0] interval_level,
    input logic [              $clog2(STATUS_DEPTH):0] status_level
);

  localparam int CHANNELS = LANES * LANE_CHANNELS;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes driven by the sequencer
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_ctl_stable :
    assert property (m_ctl_valid[lane] && !m_ctl_ready[lane] |=> m_ctl_valid[lane] && $stable(
        {m_ctl_op, m_ctl_channel, m_ctl_generation, m_ctl_carrier_rate,
                              m_ctl_code_rate, m_ctl_arm_time}
    ));

    a_dump_stable :
    assert property (s_dump_valid[lane] && !s_dump_ready[lane] |=> s_dump_valid[lane] && $stable(
        {s_dump_channel[lane*`DGN_SLOT_W+:`DGN_SLOT_W],
                              s_dump_generation[lane*`DGN_GEN_W+:`DGN_GEN_W],
                              s_dump_half[lane],
                              s_dump_sums[lane*`DGN_DUMP_SUMS_W+:`DGN_DUMP_SUMS_W],
                              s_dump_period[lane*`DGN_PERIOD_LOW_W+:`DGN_PERIOD_LOW_W]}
    ));

    a_event_stable :
    assert property (s_event_valid[lane] && !s_event_ready[lane] |=> s_event_valid[lane] && $stable(
        {s_event_type[lane*`DGN_LANE_EVENT_W+:`DGN_LANE_EVENT_W],
                              s_event_channel[lane*`DGN_SLOT_W+:`DGN_SLOT_W],
                              s_event_generation[lane*`DGN_GEN_W+:`DGN_GEN_W]}
    ));

    a_dump_ready_valid :
    assert property (s_dump_ready[lane] |-> s_dump_valid[lane]);
    a_event_ready_valid :
    assert property (s_event_ready[lane] |-> s_event_valid[lane]);
  end

  a_ctl_one_lane :
  assert property ($onehot0(m_ctl_valid));

  a_job_stable :
  assert property (m_job_valid && !m_job_ready |=> m_job_valid && $stable(
      {m_job_type, m_job_channel, m_job_generation, m_job_flags,
                            m_job_period, m_job_sums, m_job_init_carrier, m_job_init_code}
  ));
  a_job_half_stable :
  assert property (m_job_valid && !m_job_ready |=> $stable(m_job_half_sums));

  // second-part lane operations
  a_ctl_new_stable :
  assert property (|(m_ctl_valid & ~m_ctl_ready) |=> $stable(
      {m_ctl_half_dump, m_ctl_secondary_mask, m_ctl_period, m_ctl_secondary}
  ));
  a_secondary_mask :
  assert property (|m_ctl_valid && (m_ctl_op == `DGN_LANE_OP_SECONDARY) |->
                   m_ctl_secondary_mask != 2'b00);
  a_ctl_op_known :
  assert property (|m_ctl_valid |-> m_ctl_op <= `DGN_LANE_OP_SECONDARY);
  a_job_type_known :
  assert property (m_job_valid |-> m_job_type <= `DGN_JOB_RESUME);

  // the synchronization engine answers each dump once
  a_sync_done_started :
  assert property (sync_done |-> sync_valid);
  a_sync_held :
  assert property (sync_valid && !sync_done |=> sync_valid && $stable(sync_channel));

  // soft symbol port
  a_symbol_stable :
  assert property (symbol_valid && !symbol_ready |=> $stable({symbol_word, symbol_value}));
  a_symbol_ready_valid :
  assert property (symbol_ready |-> symbol_valid);

  a_result_stable :
  assert property (s_result_valid && !s_result_ready |=> s_result_valid && $stable(
      {s_result_channel, s_result_generation, s_result_carrier_rate, s_result_code_rate}
  ));

  a_rec_stable :
  assert property (m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      {m_rec_data, m_rec_last}
  ));

  // configuration bus
  a_cfg_stable :
  assert property (s_cfg_valid && !s_cfg_ack |=> s_cfg_valid && $stable(
      {s_cfg_write, s_cfg_addr, s_cfg_wdata}
  ));
  a_cfg_ack_valid :
  assert property (s_cfg_ack |-> s_cfg_valid);
  a_cfg_ack_pulse :
  assert property (s_cfg_ack |=> !s_cfg_ack);

  int unsigned cfg_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !s_cfg_valid || s_cfg_ack) cfg_wait <= 0;
    else cfg_wait <= cfg_wait + 1;
  end

  a_cfg_limit :
  assert property (cfg_wait < CFG_LIMIT);

  // reacquisition requests and automatic handoffs
  a_reacq_hold :
  assert property (m_reacq_valid && !m_reacq_ready |=> m_reacq_valid && $stable(
      {m_reacq_channel, m_reacq_generation, m_reacq_carrier_rate, m_reacq_position,
       m_reacq_period, m_reacq_pilot_index, m_reacq_data_states, m_reacq_pilot_states}
  ));
  a_handoff_ready_valid :
  assert property (s_handoff_ready |-> s_handoff_valid);

  int unsigned handoff_wait;
  int unsigned handoff_wait_worst;

  always_ff @(posedge clk) begin
    if (!rst_n || !s_handoff_valid || s_handoff_ready) handoff_wait <= 0;
    else handoff_wait <= handoff_wait + 1;
    if (!rst_n) handoff_wait_worst <= 0;
    else if (handoff_wait > handoff_wait_worst) handoff_wait_worst <= handoff_wait;
  end

  a_handoff_limit :
  assert property (handoff_wait < HANDOFF_LIMIT);

  // a request of the current generation comes from a channel in Reacquire, once
  wire reacq_transfer = m_reacq_valid && m_reacq_ready;
  wire reacq_current = m_reacq_generation == generation[m_reacq_channel*`DGN_GEN_W+:`DGN_GEN_W];
  logic [CHANNELS-1:0] requested;
  logic [`DGN_GEN_W-1:0] requested_generation[CHANNELS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (generation[channel*`DGN_GEN_W+:`DGN_GEN_W] != requested_generation[channel]) begin
          requested[channel] <= 1'b0;
        end
      end
      if (reacq_transfer && reacq_current) requested[m_reacq_channel] <= 1'b1;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      requested_generation[channel] <= generation[channel*`DGN_GEN_W+:`DGN_GEN_W];
    end
  end

  a_reacq_state :
  assert property (reacq_transfer && reacq_current |->
                   state[m_reacq_channel*`DGN_STATE_W+:`DGN_STATE_W] == `DGN_STATE_REACQUIRE);
  a_reacq_once :
  assert property (reacq_transfer && reacq_current |-> !requested[m_reacq_channel]);

  // a channel in Reacquire gets no interval job of its current generation
  a_reacq_no_jobs :
  assert property (m_job_valid && (m_job_type != `DGN_JOB_RESUME) &&
                   (state[m_job_channel*`DGN_STATE_W+:`DGN_STATE_W] == `DGN_STATE_REACQUIRE) |->
                   m_job_generation != generation[m_job_channel*`DGN_GEN_W+:`DGN_GEN_W]);

  // queues
  a_command_level :
  assert property (command_level <= COMMAND_DEPTH);
  // a COMMAND write stays open until its command is carried out
  a_command_open :
  assert property (command_level != 0 |-> s_cfg_valid && !s_cfg_ack);
  a_interval_level :
  assert property (int'(interval_level) <= CHANNELS);
  a_status_level :
  assert property (int'(status_level) <= STATUS_DEPTH);

  // a handoff settles its missed arm two clocks after the lane's ARM, so the event must
  // come exactly then
  for (genvar lane = 0; lane < LANES; lane++) begin : g_missed
    a_missed_after_arm :
    assert property (s_event_valid[lane] &&
                     (s_event_type[lane*`DGN_LANE_EVENT_W+:`DGN_LANE_EVENT_W] ==
                      `DGN_LANE_EVENT_MISSED) |->
                     $past(
        m_ctl_valid[lane] && m_ctl_ready[lane] && (m_ctl_op == `DGN_LANE_OP_ARM), 2
    ));
  end

  // record framing
  logic [6:0] rec_word;
  logic [6:0] rec_length;
  logic [3:0] rec_type;
  logic [`DGN_CHANNEL_W-1:0] rec_channel;
  logic rec_presented;
  wire rec_transfer = m_rec_valid && m_rec_ready;
  wire rec_header = m_rec_valid && (rec_word == 0);
  wire rec_header_start = rec_header && !rec_presented;
  wire [3:0] header_type = m_rec_data[`DGN_RECORD_TYPE];
  wire [6:0] header_length = m_rec_data[`DGN_RECORD_LENGTH];
  wire [4:0] header_source = m_rec_data[`DGN_RECORD_SOURCE];
  wire [`DGN_CHANNEL_W-1:0] header_channel = header_source[`DGN_CHANNEL_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_word <= 0;
      rec_presented <= 1'b0;
    end else begin
      rec_presented <= m_rec_valid && !m_rec_ready;
      if (rec_transfer) begin
        if (rec_word == 0) begin
          rec_length <= header_length;
          rec_type <= header_type;
          rec_channel <= header_channel;
        end
        rec_word <= m_rec_last ? 7'd0 : rec_word + 7'd1;
      end
    end
  end

  a_header_type :
  assert property (rec_header |->
                   ((header_type == `DGN_RECORD_CORRELATION) &&
                    (header_length == `DGN_LENGTH_CORRELATION)) ||
                   ((header_type == `DGN_RECORD_STATUS) &&
                    (header_length == `DGN_LENGTH_STATUS)) ||
                   ((header_type == `DGN_RECORD_SYMBOL) &&
                    (header_length == `DGN_LENGTH_SYMBOL)));
  a_header_source :
  assert property (rec_header |-> (int'(header_source) < CHANNELS) &&
                   (m_rec_data[`DGN_RECORD_SEQUENCE] == 16'd0));
  a_last_header :
  assert property (rec_header |-> !m_rec_last);
  a_last_word :
  assert property (m_rec_valid && (rec_word != 0) |-> m_rec_last == (rec_word == rec_length));

  // generation of each record, in status word 1 or correlation word 2
  wire rec_generation_word = m_rec_valid && (rec_word != 0) &&
      (((rec_type == `DGN_RECORD_STATUS) && (rec_word == 1)) ||
       ((rec_type == `DGN_RECORD_CORRELATION) && (rec_word == 2)));
  wire [`DGN_GEN_W-1:0] rec_generation = m_rec_data[7:4];
  wire [`DGN_GEN_W-1:0] corr_generation = m_rec_data[11:8];

  // nothing of an older generation after the Armed record of a handoff
  logic [CHANNELS-1:0] armed_seen;
  logic [`DGN_GEN_W-1:0] armed_generation[CHANNELS];
  logic [`DGN_GEN_W-1:0] last_generation[CHANNELS];

  function automatic logic older(input logic [`DGN_GEN_W-1:0] value,
                                 input logic [`DGN_GEN_W-1:0] reference);
    logic [`DGN_GEN_W-1:0] distance;
    distance = value - reference;
    return distance >= (`DGN_GEN_W'(1) << (`DGN_GEN_W - 1));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_seen <= '0;
    end else if (rec_generation_word && m_rec_ready && (rec_type == `DGN_RECORD_STATUS) &&
                 (m_rec_data[2:0] == `DGN_STATE_ARMED)) begin
      armed_seen[rec_channel] <= 1'b1;
      armed_generation[rec_channel] <= rec_generation;
    end
  end

  a_record_generation :
  assert property (rec_generation_word && armed_seen[rec_channel] |-> !older(
      (rec_type == `DGN_RECORD_STATUS) ? rec_generation : corr_generation,
      armed_generation[rec_channel]
  ));

  a_job_generation :
  assert property (m_job_valid && m_job_ready && armed_seen[m_job_channel] |-> !older(
      m_job_generation, armed_generation[m_job_channel]
  ));

  // correlation records and loop jobs against interval ends
  logic [1:0] record_credit[CHANNELS];
  logic [1:0] job_credit[CHANNELS];
  logic [CHANNELS-1:0] job_old;
  wire track_transfer = m_job_valid && m_job_ready && (m_job_type == `DGN_JOB_TRACK);
  wire track_current = m_job_generation == generation[m_job_channel*`DGN_GEN_W+:`DGN_GEN_W];
  wire corr_start = rec_header_start && (header_type == `DGN_RECORD_CORRELATION);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        record_credit[channel] <= '0;
        job_credit[channel] <= '0;
        last_generation[channel] <= '0;
      end
      job_old <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [1:0] records;
        logic [1:0] jobs;
        logic [`DGN_GEN_W-1:0] current;
        current = generation[channel*`DGN_GEN_W+:`DGN_GEN_W];
        records = record_credit[channel];
        jobs = job_credit[channel];
        if (corr_start && (int'(header_channel) == channel) && (records != 0)) records--;
        if (track_transfer && (int'(m_job_channel) == channel)) begin
          if (track_current && (jobs != 0)) jobs--;
          if (!track_current) job_old[channel] <= 1'b0;
        end
        if (interval_end && (int'(interval_end_channel) == channel)) begin
          if (records_enable[channel]) records++;
          if (loop_enable[channel]) jobs++;
        end
        if (current != last_generation[channel]) begin
          records = '0;
          jobs = '0;
          job_old[channel] <= m_job_valid && (m_job_type == `DGN_JOB_TRACK) &&
              (int'(m_job_channel) == channel);
        end
        record_credit[channel] <= records;
        job_credit[channel] <= jobs;
        last_generation[channel] <= current;
      end
    end
  end

  // channel states: only a start, a missed arm and the steps of pull-in and NH sync keep
  // the generation, every other change (handoff, stop, fallback, mode change) advances it
  logic [`DGN_STATE_W-1:0] last_state[CHANNELS];
  logic [CHANNELS-1:0] state_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_seen <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        last_state[channel] <= state[channel*`DGN_STATE_W+:`DGN_STATE_W];
        state_seen[channel] <= 1'b1;
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_state
    wire [`DGN_STATE_W-1:0] now = state[channel*`DGN_STATE_W+:`DGN_STATE_W];
    wire [`DGN_GEN_W-1:0] now_generation = generation[channel*`DGN_GEN_W+:`DGN_GEN_W];
    // NH sync is only entered at the end of pull-in; Track after NH sync comes from the
    // synchronization or from a mode change, and an armed channel starts, misses its arm
    // or takes a command
    wire step = (last_state[channel] == `DGN_STATE_PULLIN) && (now == `DGN_STATE_NH_SYNC);
    wire kept = step || (last_state[channel] == `DGN_STATE_ARMED) ||
        ((last_state[channel] == `DGN_STATE_NH_SYNC) && (now == `DGN_STATE_TRACK));
    a_state_known :
    assert property (now <= `DGN_STATE_REACQUIRE);
    // compare with the registered generation rather than $past(now_generation), because
    // $past of a wire declared in a generate loop shares one register across iterations
    // in Verilator 5.052, which compared every channel with channel 0
    a_state_generation :
    assert property (state_seen[channel] && (now != last_state[channel]) && !kept |->
                     now_generation != last_generation[channel]);
    a_state_step :
    assert property (state_seen[channel] && (now != last_state[channel]) && step |->
                     now_generation == last_generation[channel]);
    // a failed NH sync has no pilot index, so its fallback 2 pulls in again
    a_nh_sync_not_reacquired :
    assert property (state_seen[channel] && (last_state[channel] == `DGN_STATE_NH_SYNC) |->
                     now != `DGN_STATE_REACQUIRE);
    // only Track and NH sync of a synchronized pilot negate the sums
    a_inverted_state :
    assert property (inverted[channel] |-> (now != `DGN_STATE_PULLIN) && (now != `DGN_STATE_ARMED));
  end

  // one FLL or Costas job per pull-in or NH sync period
  logic [1:0] other_credit[CHANNELS];
  logic [`DGN_GEN_W-1:0] other_generation[CHANNELS];
  wire other_transfer = m_job_valid && m_job_ready &&
      ((m_job_type == `DGN_JOB_FLL) || (m_job_type == `DGN_JOB_COSTAS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        other_credit[channel] <= '0;
        other_generation[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [1:0] credit;
        logic [`DGN_GEN_W-1:0] current;
        current = generation[channel*`DGN_GEN_W+:`DGN_GEN_W];
        credit  = other_credit[channel];
        if (other_transfer && (int'(m_job_channel) == channel) && track_current &&
            (credit != 0)) begin
          credit--;
        end
        if (interval_other && (int'(interval_end_channel) == channel)) credit++;
        if (current != other_generation[channel]) credit = '0;
        other_credit[channel] <= credit;
        other_generation[channel] <= current;
      end
    end
  end

  a_other_job_per_period :
  assert property (other_transfer && track_current |-> other_credit[m_job_channel] != 0);
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_other
    a_other_backlog :
    assert property (other_credit[channel] <= 2'd2);
  end

  // every lock change raises LOCK_CHANGE, and only Track holds a lock
  a_lock_event :
  assert property (locked != $past(locked) |-> lock_change_event);
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_lock
    a_lock_in_track :
    assert property (locked[channel] |->
                     state[channel*`DGN_STATE_W+:`DGN_STATE_W] == `DGN_STATE_TRACK);
  end

  a_corr_at_interval_end :
  assert property (corr_start |-> record_credit[header_channel] != 0);

  // a channel's INIT or STOP job reaches the loop processor before its TRACK jobs
  a_track_after_init :
  assert property (m_job_valid && (m_job_type == `DGN_JOB_TRACK) && track_current |->
                   !job_pending[m_job_channel]);

  a_one_job_per_interval :
  assert property (track_transfer |->
                   (track_current ? job_credit[m_job_channel] != 0 : job_old[m_job_channel]));

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_credit
    a_job_backlog :
    assert property (job_credit[channel] <= 2'd2);
    a_record_backlog :
    assert property (record_credit[channel] <= 2'd2);
  end

  // worst clocks from valid to ready of a dump and of a loop result, printed at the end
  int unsigned dump_wait[LANES];
  int unsigned dump_wait_worst;
  int unsigned result_wait;
  int unsigned result_wait_worst;

  always @(posedge clk) begin
    int unsigned worst;
    worst = dump_wait_worst;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n || !s_dump_valid[lane] || s_dump_ready[lane]) dump_wait[lane] <= 0;
      else dump_wait[lane] <= dump_wait[lane] + 1;
      if (rst_n && s_dump_valid[lane] && s_dump_ready[lane] && (dump_wait[lane] + 1 > worst)) begin
        worst = dump_wait[lane] + 1;
      end
    end
    dump_wait_worst <= worst;
    if (!rst_n || !s_result_valid || s_result_ready) result_wait <= 0;
    else result_wait <= result_wait + 1;
    if (rst_n && s_result_valid && s_result_ready && (result_wait + 1 > result_wait_worst)) begin
      result_wait_worst <= result_wait + 1;
    end
  end

  initial begin
    dump_wait_worst   = 0;
    result_wait_worst = 0;
  end

  final
    $display(
        "dgn_chan_seq: worst dump wait %0d clocks, worst loop result wait %0d clocks, worst handoff wait %0d clocks",
        dump_wait_worst,
        result_wait_worst,
        handoff_wait_worst
    );

endmodule

bind dgn_chan_seq dgn_chan_seq_checker #(
    .LANES        (LANES),
    .LANE_CHANNELS(LANE_CHANNELS)
) u_chan_seq_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_cfg_valid          (s_cfg_valid),
    .s_cfg_write          (s_cfg_write),
    .s_cfg_addr           (s_cfg_addr),
    .s_cfg_wdata          (s_cfg_wdata),
    .s_cfg_ack            (s_cfg_ack),
    .s_dump_valid         (s_dump_valid),
    .s_dump_ready         (s_dump_ready),
    .s_dump_channel       (s_dump_channel),
    .s_dump_generation    (s_dump_generation),
    .s_dump_half          (s_dump_half),
    .s_dump_sums          (s_dump_sums),
    .s_dump_period        (s_dump_period),
    .s_event_valid        (s_event_valid),
    .s_event_ready        (s_event_ready),
    .s_event_type         (s_event_type),
    .s_event_channel      (s_event_channel),
    .s_event_generation   (s_event_generation),
    .m_ctl_valid          (lane_op_valid),
    .m_ctl_ready          (lane_op_ready),
    .m_ctl_op             (lane_op_op),
    .m_ctl_channel        (lane_op_channel),
    .m_ctl_generation     (lane_op_generation),
    .m_ctl_carrier_rate   (lane_op_carrier_rate),
    .m_ctl_code_rate      (lane_op_code_rate),
    .m_ctl_arm_time       (lane_op_arm_time),
    .m_ctl_half_dump      (lane_op_half_dump),
    .m_ctl_secondary_mask (lane_op_secondary_mask),
    .m_ctl_period         (lane_op_period),
    .m_ctl_secondary      (lane_op_secondary),
    .m_job_valid          (held_job_valid),
    .m_job_ready          (held_job_ready),
    .m_job_type           (held_job_type),
    .m_job_channel        (held_job_channel),
    .m_job_generation     (held_job_generation),
    .m_job_flags          (held_job_flags),
    .m_job_period         (held_job_period),
    .m_job_sums           (held_job_sums),
    .m_job_half_sums      (held_job_half_sums),
    .m_job_init_carrier   (held_job_init_carrier),
    .m_job_init_code      (held_job_init_code),
    .s_result_valid       (s_result_valid),
    .s_result_ready       (s_result_ready),
    .s_result_channel     (s_result_channel),
    .s_result_generation  (s_result_generation),
    .s_result_carrier_rate(s_result_carrier_rate),
    .s_result_code_rate   (s_result_code_rate),
    .m_reacq_valid        (request_valid),
    .m_reacq_ready        (request_ready),
    .m_reacq_channel      (request_channel),
    .m_reacq_generation   (request_generation),
    .m_reacq_carrier_rate (request_carrier_rate),
    .m_reacq_position     (request_position),
    .m_reacq_period       (request_period),
    .m_reacq_pilot_index  (request_pilot_index),
    .m_reacq_data_states  (request_data_states),
    .m_reacq_pilot_states (request_pilot_states),
    .s_handoff_valid      (s_handoff_valid),
    .s_handoff_ready      (s_handoff_ready),
    .m_rec_valid          (m_rec_valid),
    .m_rec_ready          (m_rec_ready),
    .m_rec_data           (m_rec_data),
    .m_rec_last           (m_rec_last),
    .generation           (generation),
    .state                (state),
    .inverted             (inverted),
    .lock_change_event    (lock_change_event),
    .locked               (locked),
    .sync_valid           (sync_valid),
    .sync_done            (sync_done),
    .sync_channel         (sync_channel),
    .symbol_valid         (symbol_valid),
    .symbol_ready         (symbol_ready),
    .symbol_word          (symbol_word),
    .symbol_value         (symbol_value),
    .interval_other       (u_sums.interval_end && (u_sums.kind_reg != 2'd0)),
    .records_enable       (records_enable),
    .loop_enable          (loop_enable),
    .job_pending          (job_pending),
    .interval_end         (u_sums.interval_end && (u_sums.kind_reg == 2'd0)),
    .interval_end_channel (u_sums.channel_reg),
    .command_level        (u_registers.command_level_reg),
    .interval_level       (u_sums.fifo_level_reg),
    .status_level         (u_records.stored_reg)
);
