`include "dgn_defs.vh"

module dgn_acq_sched_formal #(
    parameter       PAIRS    = 3,
    parameter       TERMS    = 2,
    parameter       COHERENT = 1,
    parameter [1:0] MODE     = 2'd0
) (
    input wire clk,
    input wire rst_n,

    input wire                     frame_valid,
    input wire [`DGN_PERIOD_W-1:0] frame_period,

    input wire        job_start,
    input wire        job_stop_enable,
    input wire [31:0] job_threshold,
    input wire        cancel,

    input wire       core_take,
    input wire       core_skip,
    input wire       core_drain,
    input wire [5:0] cell_offset,
    input wire [1:0] cell_energy,

    input wire record_ready
);

  localparam PAIR_W = 5;
  localparam TAG_W = 20;
  localparam ENERGY_W = 2;
  localparam SLOT_W = 2;
  localparam COUNT_W = 3;
  localparam ENTRY_W = PAIR_W + 4 + TAG_W + 2;

  localparam [7:0] BINS = 8'd2;
  localparam [9:0] BLOCKS = 10'd2;
  localparam [`DGN_CHIP_W-1:0] CODE_LENGTH = 14'd64;
  localparam [COUNT_W-1:0] M = TERMS;
  localparam [COUNT_W-1:0] K = COHERENT;

  // reset in the first clock
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) assume (!rst_n);
  end

  // the job queue starts a job only while the scheduler is idle, and never
  // together with a cancel
  wire busy;

  always @(posedge clk) begin
    if (job_start) assume (!busy && !cancel);
  end

  // scheduler and peak list
  wire                     stop;
  wire                     done;
  wire                     done_cancelled;
  wire                     record_done;
  wire [`DGN_PERIOD_W-1:0] group_period;
  wire [`DGN_PERIOD_W-1:0] captures;
  wire                     replay_valid;
  wire                     replay_ready;
  wire [       PAIR_W-1:0] replay_pair;
  wire                     replay_first_term;
  wire                     replay_last_term;
  wire                     replay_block_first;
  wire                     replay_block_last;
  wire [        TAG_W-1:0] replay_tag;
  reg                      skip_event_reg;
  wire                     core_idle;
  wire                     cell_valid;
  wire [        TAG_W-1:0] cell_tag;

  dgn_acq_sched u_sched (
      .clk                  (clk),
      .rst_n                (rst_n),
      .code_length          (CODE_LENGTH),
      .sec_pilot            (20'h00005),
      .sec_pilot_length     (5'd3),
      .s_frame_valid        (frame_valid),
      .s_frame_period       (frame_period),
      .code_nominal         (32'h4000_0000),
      .channel_advanced     ({`DGN_CHANNELS{1'b0}}),
      .job_load             (job_start),
      .job_start            (job_start),
      .job_reacq            (1'b0),
      .reacq_refused        (1'b0),
      .job_handoff          (1'b0),
      .job_channel          ({`DGN_CHANNEL_W{1'b0}}),
      .job_generation       ({`DGN_GEN_W{1'b0}}),
      .job_rate             ({`DGN_RATE_W{1'b0}}),
      .job_first_bin        (16'd0),
      .job_bin_count        (BINS),
      .job_bin_step         (16'd500),
      .job_first_block      (11'd0),
      .job_block_count      (BLOCKS),
      .job_pairs            (PAIRS[4:0]),
      .job_terms            (TERMS[7:0]),
      .job_coherent         (COHERENT[6:0]),
      .job_mode             (MODE),
      .job_nh_phase         (5'd0),
      .job_reference        (32'd0),
      .job_scale            (4'd0),
      .job_data_states      (26'd1),
      .job_pilot_states     (26'd1),
      .cancel               (cancel),
      .stop                 (stop),
      .withdraw             (),
      .offset_base          (),
      .reacq                (),
      .channel              (),
      .detected             (1'b0),
      .best_bin             (8'd0),
      .best_offset          (16'd0),
      .busy                 (busy),
      .skip_seen_event      (),
      .done_event           (done),
      .done_cancelled       (done_cancelled),
      .record_done          (record_done),
      .captures             (captures),
      .group_period         (group_period),
      .m_replay_valid       (replay_valid),
      .m_replay_ready       (replay_ready),
      .m_replay_period      (),
      .m_replay_pair        (replay_pair),
      .m_replay_first_term  (replay_first_term),
      .m_replay_last_term   (replay_last_term),
      .m_replay_block_first (replay_block_first),
      .m_replay_block_last  (replay_block_last),
      .m_replay_coherent    (),
      .m_replay_pilot_only  (),
      .m_replay_scale       (),
      .m_replay_data_states (),
      .m_replay_pilot_states(),
      .m_replay_tag         (replay_tag),
      .m_replay_address     (),
      .m_replay_rate        (),
      .m_replay_phase       (),
      .m_replay_sec         (),
      .skip_event           (skip_event_reg),
      .core_idle            (core_idle)
  );

  dgn_acq_peaks #(
      .TAG_W   (TAG_W),
      .ENERGY_W(ENERGY_W)
  ) u_peaks (
      .clk            (clk),
      .rst_n          (rst_n),
      .code_length    (CODE_LENGTH),
      .job_start      (job_start),
      .job_threshold  (job_threshold),
      .job_stop_enable(job_stop_enable),
      .job_number     (4'd0),
      .cancel         (cancel),
      .running        (busy),
      .s_cell_valid   (cell_valid),
      .s_cell_offset  (cell_offset),
      .s_cell_tag     (cell_tag),
      .s_cell_energy  (cell_energy),
      .s_cell_last    (1'b1),
      .stop           (stop),
      .record_start   (done && !done_cancelled),
      .group_period   (group_period),
      .captures       (captures),
      .record_done    (record_done),
      .m_rec_valid    (),
      .m_rec_ready    (record_ready),
      .m_rec_data     (),
      .m_rec_last     ()
  );

  // one pair slot, any of them, is watched: captures of its open K block and
  // terms since its cell was written, counted as the core starts them
  reg [SLOT_W-1:0] watch_reg;

  always @(posedge clk) begin
    watch_reg <= watch_reg;
    assume (watch_reg < PAIRS);
  end

  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_TOP = {COUNT_W{1'b1}};

  reg  [COUNT_W-1:0] captures_reg;
  reg  [COUNT_W-1:0] terms_reg;
  reg                block_bin_reg;
  reg                block_block_reg;
  reg                cell_bin_reg;
  reg                cell_block_reg;
  reg                block_open_reg;
  reg                written_reg;
  reg                written_job_reg;
  reg                job_reg;

  // abstract core: takes a request when there is room and either starts it
  // or skips it, at most two started replays until their drain ends, in order
  reg  [        1:0] flight_reg;
  reg  [ENTRY_W-1:0] entry0_reg;
  reg  [ENTRY_W-1:0] entry1_reg;

  wire               room = (flight_reg != 2'd2);
  assign replay_ready = replay_valid && core_take && room;
  wire start = replay_ready && !core_skip;
  wire drain = core_drain && (flight_reg != 2'd0);
  assign core_idle = (flight_reg == 2'd0);

  // the watched slot's request as it starts
  wire watched = start && (replay_pair[SLOT_W-1:0] == watch_reg);
  wire request_bin = replay_tag[10];
  wire request_block = replay_tag[0];
  wire presents = replay_last_term && replay_block_last;

  wire [COUNT_W-1:0] captures_now = replay_block_first ? ONE :
      (captures_reg == COUNT_TOP ? COUNT_TOP : captures_reg + 1'b1);
  wire [COUNT_W-1:0] terms_counted = replay_first_term ? ONE :
      (terms_reg == COUNT_TOP ? COUNT_TOP : terms_reg + 1'b1);
  wire [COUNT_W-1:0] terms_now = replay_block_first ? terms_counted : terms_reg;
  wire block_whole = replay_block_first ||
      (block_open_reg && block_bin_reg == request_bin && block_block_reg == request_block);
  wire addition_whole = written_reg && written_job_reg == job_reg &&
      cell_bin_reg == request_bin && cell_block_reg == request_block;
  wire cell_whole = (terms_now == M) &&
      ((replay_block_first && replay_first_term) || addition_whole);

  wire [ENTRY_W-1:0] entry_in = {
    !watched || !presents || cell_whole,
    job_reg,
    replay_pair,
    replay_first_term,
    replay_last_term,
    replay_block_first,
    replay_block_last,
    replay_tag
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg     <= 2'd0;
      skip_event_reg <= 1'b0;
      job_reg        <= 1'b0;
    end else begin
      skip_event_reg <= replay_ready && core_skip;
      flight_reg     <= flight_reg + (start ? 2'd1 : 2'd0) - (drain ? 2'd1 : 2'd0);
      if (job_start) job_reg <= !job_reg;
    end
  end

  always @(posedge clk) begin
    if (drain) entry0_reg <= (flight_reg == 2'd2) ? entry1_reg : entry_in;
    else if (start && flight_reg == 2'd0) entry0_reg <= entry_in;
    if (start) entry1_reg <= entry_in;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      captures_reg   <= {COUNT_W{1'b0}};
      terms_reg      <= {COUNT_W{1'b0}};
      block_open_reg <= 1'b0;
      written_reg    <= 1'b0;
    end else if (watched) begin
      captures_reg   <= captures_now;
      block_open_reg <= !replay_block_last;
      if (replay_block_first) begin
        block_bin_reg   <= request_bin;
        block_block_reg <= request_block;
        terms_reg       <= terms_now;
        if (replay_first_term) begin
          written_reg     <= 1'b1;
          written_job_reg <= job_reg;
          cell_bin_reg    <= request_bin;
          cell_block_reg  <= request_block;
        end
      end
    end
  end

  // head entry fields
  wire             head_ok = entry0_reg[ENTRY_W-1];
  wire             head_job = entry0_reg[ENTRY_W-2];
  wire             head_last_term = entry0_reg[TAG_W+2];
  wire             head_block_last = entry0_reg[TAG_W];
  wire [TAG_W-1:0] head_tag = entry0_reg[TAG_W-1:0];

  // the drain of a last capture of the last term presents the slot's cell
  assign cell_valid = drain && head_last_term && head_block_last;
  assign cell_tag   = head_tag;

  wire peak_take = u_peaks.take;

  // stopped or cancelled until the next job
  reg  halted_reg;

  always @(posedge clk) begin
    if (!rst_n) halted_reg <= 1'b0;
    else if (job_start) halted_reg <= 1'b0;
    else if (stop || cancel) halted_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // requests name a slot of the group and a pair of the job
      if (replay_valid) begin
        assert (replay_pair < PAIRS);
        assert (replay_tag[17:10] < BINS);
        assert (replay_tag[9:0] < BLOCKS);
      end

      if (watched) begin
        // every capture of a K block on one cell, from a block first
        assert (block_whole);
        if (replay_block_last) assert (captures_now == K);

        // every term after the first adds onto its cell's write in this job
        if (replay_block_first && !replay_first_term) assert (addition_whole);

        // a cell presented after exactly M terms
        if (presents) assert (cell_whole);
      end

      // a cell taken by the peak list has exactly M terms of this job
      if (peak_take) begin
        assert (head_ok);
        assert (head_job == job_reg);
        assert (!halted_reg);
      end
    end
  end

  // invariants that carry the induction
  localparam [4:0] STATE_IDLE = 5'd0;
  localparam [4:0] STATE_FIRST = 5'd2;
  localparam [4:0] STATE_PHASE_NH = 5'd5;
  localparam [4:0] STATE_GROUP = 5'd12;
  localparam [4:0] STATE_TAKEN = 5'd16;
  localparam [4:0] STATE_DRAIN = 5'd17;
  localparam [4:0] STATE_RECORD = 5'd18;
  localparam [4:0] STATE_BASE = 5'd25;
  localparam [4:0] STATE_BASE_DONE = 5'd26;
  localparam [4:0] STATE_PHASE = 5'd27;
  localparam [4:0] STATE_PREPARE = 5'd28;

  wire [4:0] state = u_sched.state_reg;
  wire setting_up = (state == STATE_FIRST) || (state == STATE_PHASE_NH) || (state == STATE_GROUP);
  wire walking = (state != STATE_IDLE) && !setting_up &&
      ((state < STATE_DRAIN) || (state == STATE_PHASE) || (state == STATE_PREPARE));
  wire [COUNT_W-1:0] term = u_sched.term_reg[COUNT_W-1:0];
  wire [COUNT_W-1:0] capture = u_sched.capture_reg[COUNT_W-1:0];
  wire [SLOT_W-1:0] slot = u_sched.slot_reg[SLOT_W-1:0];
  wire [1:0] pair_index = {u_sched.bin_reg[0], u_sched.block_reg[0]};
  wire [1:0] group_index = {u_sched.group_bin_reg[0], u_sched.group_block_reg[0]};
  wire [2:0] watch_index = {1'b0, group_index} + {1'b0, watch_reg};

  // the watched slot's last started request in this group, from the walk
  wire current_taken = (watch_reg < slot) ||
      ((watch_reg == slot) && (state == STATE_TAKEN) && !skip_event_reg);
  wire earlier = current_taken || (term != {COUNT_W{1'b0}}) || (capture != {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] last_capture = current_taken ? capture :
      (capture != {COUNT_W{1'b0}} ? capture - 1'b1 : K - 1'b1);
  wire [COUNT_W-1:0] last_term = (current_taken || capture != {COUNT_W{1'b0}}) ? term : term - 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      // no handoff states while the harness ties the handoff off
      assert (state <= STATE_RECORD || state == STATE_BASE || state == STATE_BASE_DONE ||
              state == STATE_PHASE || state == STATE_PREPARE);
      assert (!u_sched.reacq_reg && !u_sched.handing_reg);
      if (state != STATE_IDLE) assert (!u_sched.handoff_reg);
      if (busy) begin
        assert (u_sched.pairs_reg == PAIRS);
        assert (u_sched.terms_reg == TERMS);
        assert (u_sched.coherent_reg == COHERENT);
        assert (u_sched.bin_count_reg == BINS);
        assert (u_sched.block_count_reg == BLOCKS);
        assert (u_sched.first_block_reg == 10'd0);
      end
      if (walking) begin
        assert (u_sched.bin_reg < BINS && u_sched.block_reg < BLOCKS);
        assert (u_sched.group_bin_reg < BINS && u_sched.group_block_reg < BLOCKS);
        assert (u_sched.slot_reg < PAIRS && u_sched.committed_reg < PAIRS);
        assert (u_sched.term_reg < TERMS && u_sched.capture_reg < COHERENT);
        assert (pair_index == group_index + slot);
        assert ({1'b0, group_index} + {1'b0, slot} <= 3'd3);
        if (earlier && !watch_index[2]) begin
          assert (captures_reg == last_capture + 1'b1);
          assert (block_open_reg == (last_capture != K - 1'b1));
          assert ({block_bin_reg, block_block_reg} == watch_index[1:0]);
          assert (terms_reg == last_term + 1'b1);
          assert (written_reg && written_job_reg == job_reg);
          assert ({cell_bin_reg, cell_block_reg} == watch_index[1:0]);
        end
      end

      // replays in flight belong to the running job and carry whole cells
      if (state == STATE_IDLE || state == STATE_RECORD || setting_up ||
          (state == STATE_DRAIN && u_sched.quiet_reg != 3'd0))
        assert (flight_reg == 2'd0);
      assert (flight_reg != 2'd3);
      if (flight_reg != 2'd0) assert (entry0_reg[ENTRY_W-1] && entry0_reg[ENTRY_W-2] == job_reg);
      if (flight_reg == 2'd2) assert (entry1_reg[ENTRY_W-1] && entry1_reg[ENTRY_W-2] == job_reg);
      if (halted_reg) assert (u_peaks.closed_reg);
    end
  end

`ifdef SCHED_REACH
  // a skip since the job started
  reg skipped_reg;

  always @(posedge clk) begin
    if (!rst_n || job_start) skipped_reg <= 1'b0;
    else if (skip_event_reg) skipped_reg <= 1'b1;
  end

  // must fail: a cell of a group with a skip taken by the peak list, and a
  // stop that reaches a running job
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef SCHED_REACH_SKIP
      assert (!(peak_take && skipped_reg));
`else
      assert (!(stop && busy));
`endif
    end
  end
`endif

endmodule
