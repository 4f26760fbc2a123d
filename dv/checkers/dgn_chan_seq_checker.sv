`include "dgn_defs.vh"

module dgn_chan_seq_checker #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS,
    parameter CFG_LIMIT     = 48,
    parameter HANDOFF_LIMIT = 1000
) (
    input logic clk,
    input logic rst_n,

    input logic s_cfg_valid,
    input logic s_cfg_write,
    input logic [`DGN_ADDR_W-1:0] s_cfg_addr,
    input logic [`DGN_DATA_W-1:0] s_cfg_wdata,
    input logic s_cfg_ack,

    input logic [LANES-1:0] s_dump_valid,
    input logic [LANES-1:0] s_dump_ready,
    input logic [LANES*`DGN_SLOT_W-1:0] s_dump_channel,
    input logic [LANES*`DGN_GEN_W-1:0] s_dump_generation,
    input logic [LANES-1:0] s_dump_half,
    input logic [LANES*`DGN_DUMP_SUMS_W-1:0] s_dump_sums,
    input logic [LANES*`DGN_PERIOD_LOW_W-1:0] s_dump_period,

    input logic [LANES-1:0] s_event_valid,
    input logic [LANES-1:0] s_event_ready,
    input logic [LANES*`DGN_LANE_EVENT_W-1:0] s_event_type,
    input logic [LANES*`DGN_SLOT_W-1:0] s_event_channel,
    input logic [LANES*`DGN_GEN_W-1:0] s_event_generation,

    input logic [LANES-1:0] m_ctl_valid,
    input logic [LANES-1:0] m_ctl_ready,
    input logic [`DGN_WORD_W-1:0] m_ctl_data,
    input logic m_ctl_last,

    input logic m_job_valid,
    input logic m_job_ready,
    input logic [`DGN_WORD_W-1:0] m_job_data,
    input logic m_job_last,

    input logic s_result_valid,
    input logic s_result_ready,
    input logic [`DGN_CHANNEL_W-1:0] s_result_channel,
    input logic [`DGN_GEN_W-1:0] s_result_generation,
    input logic [`DGN_RATE_W-1:0] s_result_carrier_rate,
    input logic [`DGN_RATE_W-1:0] s_result_code_rate,

    input logic m_reacq_valid,
    input logic m_reacq_ready,
    input logic [`DGN_WORD_W-1:0] m_reacq_data,
    input logic m_reacq_last,

    input logic s_handoff_valid,
    input logic s_handoff_ready,

    input logic m_rec_valid,
    input logic m_rec_ready,
    input logic [`DGN_DATA_W-1:0] m_rec_data,
    input logic m_rec_last,

    input logic [LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] generation,
    input logic take,
    input logic [2:0] take_kind,
    input logic [`DGN_CHANNEL_W-1:0] take_channel,
    input logic take_half,
    input logic [LANES*LANE_CHANNELS-1:0] job_pending,
    input logic done,

    input logic held,
    input logic [2:0] held_kind,
    input logic [`DGN_CHANNEL_W-1:0] held_channel,
    input logic command_held,
    input logic [`DGN_CHANNEL_W-1:0] command_channel,
    input logic commit_valid,
    input logic [`DGN_CHANNEL_W-1:0] commit_channel,

    input logic issue_write,
    input logic [63:0] issue_mask
);

  localparam int CHANNELS = LANES * LANE_CHANNELS;
  localparam logic [2:0] KIND_COMMAND = 3'd1;
  localparam logic [2:0] KIND_RESULT = 3'd3;
  localparam logic [2:0] KIND_DUMP = 3'd4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic [`DGN_GEN_W-1:0] generation_of(input int channel);
    return generation[channel*`DGN_GEN_W+:`DGN_GEN_W];
  endfunction

  // ports held by the lanes and the loop processor
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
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

  a_result_stable :
  assert property (s_result_valid && !s_result_ready |=> s_result_valid && $stable(
      {s_result_channel, s_result_generation, s_result_carrier_rate, s_result_code_rate}
  ));
  a_result_ready_valid :
  assert property (s_result_ready |-> s_result_valid);

  // one event in flight: a single serial processor takes and ends one event at a time
  a_one_event_done :
  assert property ($onehot0({s_dump_ready, s_event_ready, s_result_ready}));

  logic in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) in_flight <= 1'b0;
    else if (take) in_flight <= 1'b1;
    else if (done) in_flight <= 1'b0;
  end

  a_take_when_free :
  assert property (take |-> !in_flight);
  a_ready_at_done :
  assert property (|{s_dump_ready, s_event_ready, s_result_ready} |-> done);

  // a channel's events in order: a waiting result of a channel goes before its next dump
  a_result_before_dump :
  assert property (take && (take_kind == KIND_DUMP) && s_result_valid |->
                   s_result_channel != take_channel);

  // a half dump overwrites the sums, so it waits until the channel's pending job has gone
  a_half_behind_job :
  assert property (take && (take_kind == KIND_DUMP) && take_half |-> !job_pending[take_channel])
  else
    $error("dgn_chan_seq: half dump of channel %0d taken with its loop job pending", take_channel);

  // A command of a channel is not taken while the loop processor is at or past the commit
  // step of a job of that channel, so past the commit only the job's own result moves the
  // channel. A command held when the window opens keeps the job at its commit step.
  a_command_outside_commit :
  assert property (take && (take_kind == KIND_COMMAND) |->
                   !(commit_valid && (commit_channel == take_channel)))
  else $error("dgn_chan_seq: command of channel %0d taken past its loop job's commit", take_channel);

  wire commit_fixed = commit_valid && !(command_held && (command_channel == commit_channel));
  wire own_result = held && (held_kind == KIND_RESULT) && (held_channel == commit_channel);
  logic fixed_reg;
  logic [`DGN_CHANNEL_W-1:0] fixed_channel_reg;
  logic [`DGN_GEN_W-1:0] fixed_generation_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) fixed_reg <= 1'b0;
    else fixed_reg <= commit_fixed && !own_result;
    fixed_channel_reg <= commit_channel;
    fixed_generation_reg <= generation_of(int'(commit_channel));
  end

  a_generation_after_commit :
  assert property (fixed_reg |-> generation_of(int'(fixed_channel_reg)) == fixed_generation_reg)
  else
    $error("dgn_chan_seq: channel %0d moved past its loop job's commit outside the job's result",
           fixed_channel_reg);

  // the write stage keeps one mask flop for each pair of bits
  a_mask_pairs :
  assert property (issue_write |->
                   ((issue_mask >> 1) & {32{2'b01}}) == (issue_mask & {32{2'b01}}))
  else $error("dgn_chan_seq: write mask %h splits a pair of bits", $sampled(issue_mask));

  // output streams: valid held until taken, one lane at a time, the header only on ready
  a_ctl_one_lane :
  assert property ($onehot0(m_ctl_valid));

  wire ctl_valid = |m_ctl_valid;
  wire ctl_transfer = |(m_ctl_valid & m_ctl_ready);
  wire job_transfer = m_job_valid && m_job_ready;
  wire reacq_transfer = m_reacq_valid && m_reacq_ready;
  wire rec_transfer = m_rec_valid && m_rec_ready;

  a_ctl_stable :
  assert property (ctl_valid && !ctl_transfer |=> $stable(
      m_ctl_valid
  ) && $stable(
      {m_ctl_data, m_ctl_last}
  ));
  a_job_stable :
  assert property (m_job_valid && !m_job_ready |=> m_job_valid && $stable(
      {m_job_data, m_job_last}
  ));
  a_reacq_stable :
  assert property (m_reacq_valid && !m_reacq_ready |=> m_reacq_valid && $stable(
      {m_reacq_data, m_reacq_last}
  ));
  a_rec_stable :
  assert property (m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      {m_rec_data, m_rec_last}
  ));
  a_one_stream :
  assert property ($onehot0({ctl_valid, m_job_valid, m_reacq_valid, m_rec_valid}));

  // word counts of the three streams, and the channel of each header
  int ctl_word;
  int job_word;
  int reacq_word;
  int ctl_length;
  int job_length;

  function automatic int ctl_words(input logic [`DGN_LANE_OP_W-1:0] op);
    case (op)
      `DGN_LANE_OP_ARM: return `DGN_CTL_ARM_WORDS;
      `DGN_LANE_OP_RATE: return `DGN_CTL_RATE_WORDS;
      `DGN_LANE_OP_SECONDARY: return `DGN_CTL_SECONDARY_WORDS;
      default: return 1;
    endcase
  endfunction

  function automatic int job_words(input logic [`DGN_JOB_TYPE_W-1:0] kind);
    case (kind)
      `DGN_JOB_TRACK, `DGN_JOB_COSTAS, `DGN_JOB_COAST: return `DGN_JOB_SUM_WORDS;
      `DGN_JOB_FLL: return `DGN_JOB_FLL_WORDS;
      `DGN_JOB_INIT: return `DGN_JOB_INIT_WORDS;
      default: return 1;
    endcase
  endfunction

  wire [`DGN_LANE_OP_W-1:0] ctl_op = m_ctl_data[`DGN_CTL_OP];
  wire [`DGN_JOB_TYPE_W-1:0] job_type = m_job_data[`DGN_JOB_HDR_TYPE];
  int ctl_lane;

  always_comb begin
    ctl_lane = 0;
    for (int lane = 0; lane < LANES; lane++) if (m_ctl_valid[lane]) ctl_lane = lane;
  end

  wire [`DGN_CHANNEL_W-1:0] ctl_channel = `DGN_CHANNEL_W'(ctl_lane * LANE_CHANNELS +
                                                         int'(m_ctl_data[`DGN_CTL_SLOT]));
  wire [`DGN_CHANNEL_W-1:0] job_channel = m_job_data[`DGN_JOB_HDR_CHANNEL];
  wire [`DGN_CHANNEL_W-1:0] reacq_channel = m_reacq_data[`DGN_REACQ_HDR_CHANNEL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_word   <= 0;
      job_word   <= 0;
      reacq_word <= 0;
    end else begin
      if (ctl_transfer) begin
        if (ctl_word == 0) ctl_length <= ctl_words(ctl_op);
        ctl_word <= m_ctl_last ? 0 : ctl_word + 1;
      end
      if (job_transfer) begin
        if (job_word == 0) job_length <= job_words(job_type);
        job_word <= m_job_last ? 0 : job_word + 1;
      end
      if (reacq_transfer) reacq_word <= m_reacq_last ? 0 : reacq_word + 1;
    end
  end

  a_ctl_header_ready :
  assert property (ctl_valid && (ctl_word == 0) |-> |(m_ctl_valid & m_ctl_ready));
  a_job_header_ready :
  assert property (m_job_valid && (job_word == 0) |-> m_job_ready);
  a_reacq_header_ready :
  assert property (m_reacq_valid && (reacq_word == 0) |-> m_reacq_ready);

  a_ctl_length :
  assert property (ctl_valid |-> m_ctl_last == ((ctl_word == 0) ? (ctl_words(
      ctl_op
  ) == 1) : (ctl_word == ctl_length - 1)));
  a_job_length :
  assert property (m_job_valid |-> m_job_last == ((job_word == 0) ? (job_words(
      job_type
  ) == 1) : (job_word == job_length - 1)));
  a_reacq_length :
  assert property (m_reacq_valid |-> m_reacq_last == (reacq_word == `DGN_REACQ_WORDS - 1));

  // a started stream presents a word every clock until its last
  a_ctl_contiguous :
  assert property (ctl_transfer && !m_ctl_last |=> ctl_valid);
  a_job_contiguous :
  assert property (job_transfer && !m_job_last |=> m_job_valid);
  a_reacq_contiguous :
  assert property (reacq_transfer && !m_reacq_last |=> m_reacq_valid);

  a_ctl_op_known :
  assert property (ctl_valid && (ctl_word == 0) |-> ctl_op <= `DGN_LANE_OP_SPACING);
  a_job_type_known :
  assert property (m_job_valid && (job_word == 0) |-> job_type <= `DGN_JOB_COAST);
  a_secondary_mask :
  assert property (ctl_valid && (ctl_word == 0) && (ctl_op == `DGN_LANE_OP_SECONDARY) |->
                   m_ctl_data[`DGN_CTL_SECONDARY_MASK] != 2'b00);

  // no stale generation reaches a lane, the loop processor or the engine
  a_ctl_generation :
  assert property (ctl_valid && (ctl_word == 0) |->
                   m_ctl_data[`DGN_CTL_GENERATION] == generation_of(
      ctl_channel
  ));
  a_job_generation :
  assert property (m_job_valid && (job_word == 0) |->
                   m_job_data[`DGN_JOB_HDR_GENERATION] == generation_of(
      job_channel
  ));
  a_reacq_generation :
  assert property (m_reacq_valid && (reacq_word == 0) |->
                   m_reacq_data[`DGN_REACQ_HDR_GENERATION] == generation_of(
      reacq_channel
  ));

  // one loop job of a channel for each full dump taken, whatever the job length
  logic [1:0] job_credit[CHANNELS];
  wire track_class = (job_type == `DGN_JOB_TRACK) || (job_type == `DGN_JOB_FLL) ||
      (job_type == `DGN_JOB_COSTAS) || (job_type == `DGN_JOB_COAST);
  wire interval_job = job_transfer && (job_word == 0) && track_class;
  wire dump_taken = take && (take_kind == KIND_DUMP) && !take_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) job_credit[channel] <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [1:0] credit;
        credit = job_credit[channel];
        if (interval_job && (int'(job_channel) == channel) && (credit != 0)) credit--;
        if (dump_taken && (int'(take_channel) == channel) && (credit != 2'd3)) credit++;
        job_credit[channel] <= credit;
      end
    end
  end

  a_one_job_per_dump :
  assert property (interval_job |-> job_credit[job_channel] != 0);

  // record framing
  int rec_word;
  int rec_length;
  wire rec_header = m_rec_valid && (rec_word == 0);
  wire [3:0] header_type = m_rec_data[`DGN_RECORD_TYPE];
  wire [6:0] header_length = m_rec_data[`DGN_RECORD_LENGTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_word <= 0;
    end else if (rec_transfer) begin
      if (rec_word == 0) rec_length <= int'(header_length);
      rec_word <= m_rec_last ? 0 : rec_word + 1;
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
  assert property (rec_header |-> (int'(m_rec_data[`DGN_RECORD_SOURCE]) < CHANNELS) &&
                   (m_rec_data[`DGN_RECORD_SEQUENCE] == 16'd0));
  a_last_header :
  assert property (rec_header |-> !m_rec_last);
  a_last_word :
  assert property (m_rec_valid && (rec_word != 0) |-> m_rec_last == (rec_word == rec_length));
  a_rec_contiguous :
  assert property (rec_transfer && !m_rec_last |=> m_rec_valid);

  // configuration bus, answered within its limit whatever the processor does
  a_cfg_stable :
  assert property (s_cfg_valid && !s_cfg_ack |=> s_cfg_valid && $stable(
      {s_cfg_write, s_cfg_addr, s_cfg_wdata}
  ));
  a_cfg_ack_valid :
  assert property (s_cfg_ack |-> s_cfg_valid);
  a_cfg_ack_pulse :
  assert property (s_cfg_ack |=> !s_cfg_ack);

  int unsigned cfg_wait;
  int unsigned cfg_wait_worst;

  always_ff @(posedge clk) begin
    if (!rst_n || !s_cfg_valid || s_cfg_ack) cfg_wait <= 0;
    else cfg_wait <= cfg_wait + 1;
    if (!rst_n) cfg_wait_worst <= 0;
    else if (cfg_wait > cfg_wait_worst) cfg_wait_worst <= cfg_wait;
  end

  a_cfg_limit :
  assert property (cfg_wait < CFG_LIMIT);

  a_handoff_ready_valid :
  assert property (s_handoff_ready |-> s_handoff_valid);

  int unsigned handoff_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !s_handoff_valid || s_handoff_ready) handoff_wait <= 0;
    else handoff_wait <= handoff_wait + 1;
  end

  a_handoff_limit :
  assert property (handoff_wait < HANDOFF_LIMIT);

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
        "dgn_chan_seq: worst dump wait %0d clocks, worst loop result wait %0d clocks, worst configuration answer %0d clocks",
        dump_wait_worst,
        result_wait_worst,
        cfg_wait_worst + 1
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
    .m_ctl_valid          (m_ctl_valid),
    .m_ctl_ready          (m_ctl_ready),
    .m_ctl_data           (m_ctl_data),
    .m_ctl_last           (m_ctl_last),
    .m_job_valid          (m_job_valid),
    .m_job_ready          (m_job_ready),
    .m_job_data           (m_job_data),
    .m_job_last           (m_job_last),
    .s_result_valid       (s_result_valid),
    .s_result_ready       (s_result_ready),
    .s_result_channel     (s_result_channel),
    .s_result_generation  (s_result_generation),
    .s_result_carrier_rate(s_result_carrier_rate),
    .s_result_code_rate   (s_result_code_rate),
    .m_reacq_valid        (m_reacq_valid),
    .m_reacq_ready        (m_reacq_ready),
    .m_reacq_data         (m_reacq_data),
    .m_reacq_last         (m_reacq_last),
    .s_handoff_valid      (s_handoff_valid),
    .s_handoff_ready      (s_handoff_ready),
    .m_rec_valid          (m_rec_valid),
    .m_rec_ready          (m_rec_ready),
    .m_rec_data           (m_rec_data),
    .m_rec_last           (m_rec_last),
    .generation           (channel_generation),
    .take                 (take),
    .take_kind            (take_kind),
    .take_channel         (take_channel),
    .take_half            (s_dump_half[take_lane]),
    .job_pending          (job_pending_reg),
    .done                 (event_done),
    .held                 (held_reg),
    .held_kind            (kind_reg),
    .held_channel         (channel_reg),
    .command_held         (command_held),
    .command_channel      (command_channel),
    .commit_valid         (commit_valid),
    .commit_channel       (commit_channel),
    .issue_write          (issue_write),
    .issue_mask           (issue_mask)
);
