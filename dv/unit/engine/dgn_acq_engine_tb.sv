`include "dgn_defs.vh"

module dgn_acq_engine_tb;

  localparam int FRAME_CLOCKS = `DGN_FRAME_CLOCKS;
  localparam int MAX_SAMPLES = 1 << 18;
  localparam int MAX_OPERATIONS = 256;
  localparam int RECORD_WORDS = 13;
  localparam int MAX_RECORDS = 4;
  localparam int MAX_PERIODS = 64;
  localparam int CONFIG_WORDS = 24;
  localparam int ACTION_WORDS = 12;
  localparam int MAX_ACTIONS = 32;
  localparam int HANDOFF_WORDS = 8;
  localparam int MAX_HANDOFFS = 4;
  localparam logic [31:0] BEFORE_FRAMES = 32'hFFFF_FFFF;
  localparam logic [31:0] WHILE_QUEUED = 32'hFFFF_FFFE;

  logic clk;
  logic rst_n;

  logic [31:0] config_words[0:CONFIG_WORDS-1];
  logic [7:0] sample_words[0:MAX_SAMPLES-1];
  logic [31:0] operation_words[0:6*MAX_OPERATIONS-1];
  logic [31:0] late_words[0:6*MAX_OPERATIONS-1];
  logic [31:0] record_words[0:MAX_RECORDS*RECORD_WORDS-1];
  logic [31:0] action_words[0:MAX_ACTIONS*ACTION_WORDS-1];
  logic [31:0] handoff_words[0:MAX_HANDOFFS*HANDOFF_WORDS-1];
  logic [31:0] skip_words[0:7];

  int code_length;
  int periods;
  int operations;
  int skips_expected;
  int refused_expected;
  int window_periods;
  int pairs;
  int first_period;
  int late_operations;
  int late_period;
  int refused_bit;
  int period_base;
  int records_expected;
  int handoffs_expected;
  int actions;

  // frame bus
  logic frame_valid;
  logic [`DGN_SAMPLE_W-1:0] frame_i;
  logic [`DGN_SAMPLE_W-1:0] frame_q;
  logic [`DGN_POSITION_W-1:0] frame_position;
  logic [`DGN_PERIOD_W-1:0] frame_period;

  // configuration bus
  logic cfg_valid;
  logic cfg_write;
  logic [`DGN_ADDR_W-1:0] cfg_addr;
  logic [`DGN_DATA_W-1:0] cfg_wdata;
  logic cfg_ack;
  logic cfg_error;
  logic [`DGN_DATA_W-1:0] cfg_rdata;

  // records and events
  logic rec_valid;
  logic rec_ready;
  logic [`DGN_DATA_W-1:0] rec_data;
  logic rec_last;
  logic search_done_event;
  logic search_skip_event;
  logic job_refused_event;

  // channel requests and handoffs
  logic [`DGN_RATE_W-1:0] code_nominal;
  logic [`DGN_CHANNELS*`DGN_GEN_W-1:0] channel_generation;
  logic reacq_valid;
  logic reacq_ready;
  logic [`DGN_WORD_W-1:0] reacq_data;
  logic reacq_last;
  logic handoff_valid;
  logic handoff_ready;
  logic [`DGN_CHANNEL_W-1:0] handoff_channel;
  logic [`DGN_GEN_W-1:0] handoff_generation;
  logic handoff_detected;
  logic [`DGN_RATE_W-1:0] handoff_carrier_rate;
  logic [`DGN_RATE_W-1:0] handoff_code_rate;
  logic [`DGN_ARM_TIME_W-1:0] handoff_arm_time;
  logic [2*`DGN_LFSR_W-1:0] handoff_data_states;
  logic [2*`DGN_LFSR_W-1:0] handoff_pilot_states;

  dgn_acq_engine u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_frame_valid    (frame_valid),
      .s_frame_i        (frame_i),
      .s_frame_q        (frame_q),
      .s_frame_tic      (1'b0),
      .s_frame_position (frame_position),
      .s_frame_period   (frame_period),
      .data_taps_a      (config_words[2][12:0]),
      .data_taps_b      (config_words[3][12:0]),
      .pilot_taps_a     (config_words[4][12:0]),
      .pilot_taps_b     (config_words[5][12:0]),
      .code_length      (config_words[0][`DGN_CHIP_W-1:0]),
      .short_cycle      (config_words[1][`DGN_CHIP_W-1:0]),
      .sec_pilot        (config_words[6][`DGN_SEC_W-1:0]),
      .sec_pilot_length (config_words[7][`DGN_SEC_LENGTH_W-1:0]),
      .code_nominal     (code_nominal),
      .channel_generation(channel_generation),
      .s_reacq_valid    (reacq_valid),
      .s_reacq_ready    (reacq_ready),
      .s_reacq_data     (reacq_data),
      .s_reacq_last     (reacq_last),
      .m_handoff_valid  (handoff_valid),
      .m_handoff_ready  (handoff_ready),
      .m_handoff_channel(handoff_channel),
      .m_handoff_generation(handoff_generation),
      .m_handoff_detected(handoff_detected),
      .m_handoff_carrier_rate(handoff_carrier_rate),
      .m_handoff_code_rate(handoff_code_rate),
      .m_handoff_arm_time(handoff_arm_time),
      .m_handoff_data_states(handoff_data_states),
      .m_handoff_pilot_states(handoff_pilot_states),
      .s_cfg_valid      (cfg_valid),
      .s_cfg_write      (cfg_write),
      .s_cfg_addr       (cfg_addr),
      .s_cfg_wdata      (cfg_wdata),
      .s_cfg_ack        (cfg_ack),
      .s_cfg_error      (cfg_error),
      .s_cfg_rdata      (cfg_rdata),
      .m_rec_valid      (rec_valid),
      .m_rec_ready      (rec_ready),
      .m_rec_data       (rec_data),
      .m_rec_last       (rec_last),
      .search_done_event(search_done_event),
      .search_skip_event(search_skip_event),
      .job_refused_event(job_refused_event)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int errors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("engine: FAIL %s", message);
  endtask

  // one access, answered within 48 clocks
  task automatic access(input logic write, input logic [11:0] address, input logic [31:0] data,
                        output logic error, output logic [31:0] value);
    int waited;
    cfg_valid <= 1'b1;
    cfg_write <= write;
    cfg_addr  <= address;
    cfg_wdata <= data;
    waited = 0;
    @(posedge clk);
    while (!cfg_ack) begin
      waited++;
      if (waited > 48) begin
        fail($sformatf("no answer to %s of %h within 48 clocks", write ? "write" : "read",
                       address));
        break;
      end
      @(posedge clk);
    end
    error = cfg_error;
    value = cfg_rdata;
    cfg_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic run_operations(input bit late);
    logic error;
    logic [31:0] value;
    for (int index = 0; index < (late ? late_operations : operations); index++) begin
      automatic logic [31:0] word[0:5];
      for (int field = 0; field < 6; field++)
      word[field] = late ? late_words[6*index+field] : operation_words[6*index+field];
      access(word[0][0], word[1][11:0], word[2], error, value);
      if (error !== word[3][0])
        fail($sformatf("access %0d to %h: error %b, expected %b", index, word[1], error,
                       word[3][0]));
      if ((value & word[5]) !== (word[4] & word[5]))
        fail($sformatf("read of %h: %h, expected %h", word[1], value, word[4]));
    end
  endtask

  logic frames_done;

  task automatic run_frames();
    int total;
    total = periods * 4 * code_length;
    for (int sample = 0; sample < total; sample++) begin
      @(posedge clk);
      frame_valid    <= 1'b1;
      frame_i        <= sample_words[sample][7:4];
      frame_q        <= sample_words[sample][3:0];
      frame_position <= sample % (4 * code_length);
      frame_period   <= period_base + sample / (4 * code_length);
      @(posedge clk);
      frame_valid <= 1'b0;
      repeat (FRAME_CLOCKS - 2) @(posedge clk);
    end
    frames_done = 1'b1;
  endtask

  // accesses in mid-run, from the first sample of their period
  task automatic run_late();
    if (late_operations == 0) return;
    do @(posedge clk); while (!(frame_valid && frame_period == period_base + late_period &&
                                frame_position == 0) && !frames_done);
    if (frames_done) fail("frames ended before the accesses in mid-run");
    else run_operations(1'b1);
  endtask

  // forced skips: the core is told that the chosen offers do not fit
  int offers;
  int skip_index;

  always @(posedge clk) begin
    if (u_engine.replay_valid && u_engine.replay_ready) offers++;
  end

  task automatic run_skips();
    for (skip_index = 0; skip_index < skips_expected; skip_index++) begin
      do @(negedge clk);
      while (!frames_done && !(u_engine.replay_valid && offers == skip_words[skip_index]));
      if (frames_done) break;
      force u_engine.u_core.fits = 1'b0;
      do @(posedge clk); while (!u_engine.replay_ready);
      @(negedge clk);
      release u_engine.u_core.fits;
    end
  endtask

  // replays started per capture period
  int starts[0:MAX_PERIODS-1];

  always @(posedge clk) begin
    if (u_engine.u_core.start && u_engine.replay_period - period_base < MAX_PERIODS)
      starts[u_engine.replay_period-period_base]++;
  end

  // channel requests and generation changes at their frames; a request is
  // held until it is taken
  task automatic run_action(input int index);
    automatic logic [31:0] word[0:ACTION_WORDS-1];
    for (int field = 0; field < ACTION_WORDS; field++)
    word[field] = action_words[ACTION_WORDS*index+field];
    if (word[2] == 2) begin
      channel_generation[word[3][3:0]*`DGN_GEN_W+:`DGN_GEN_W] = word[4][3:0];
      return;
    end

    // host jobs wait in the queue while it is held
    if (word[2] == 3) begin
      force u_engine.u_jobs.launch = 1'b0;
      return;
    end
    if (word[2] == 4) begin
      if (u_engine.u_jobs.level_reg == 0) fail("no job waited in the held queue");
      release u_engine.u_jobs.launch;
      return;
    end

    send_request('{
                 {word[7][15:0], 3'd0, word[8][4:0], word[4][3:0], word[3][3:0]},
                 word[5],
                 {16'd0, word[6][15:0]},
                 {6'd0, word[9][25:0]},
                 {6'd0, word[10][25:0]}
                 });
  endtask

  // a request streams its five words from a clock in which ready is high,
  // one a clock while ready stays high
  task automatic send_request(input logic [31:0] request[0:`DGN_REACQ_WORDS-1]);
    while (!reacq_ready) @(posedge clk);
    for (int index = 0; index < `DGN_REACQ_WORDS; index++) begin
      reacq_valid <= 1'b1;
      reacq_data  <= request[index];
      reacq_last  <= (index == `DGN_REACQ_WORDS - 1);
      do @(posedge clk); while (!reacq_ready);
    end
    reacq_valid <= 1'b0;
    reacq_last  <= 1'b0;
  endtask

  task automatic run_actions(input logic [31:0] phase);
    for (int index = 0; index < actions; index++) begin
      automatic logic [31:0] period = action_words[ACTION_WORDS*index];
      automatic logic [31:0] position = action_words[ACTION_WORDS*index+1];
      if (phase != 0 ? period != phase : period == BEFORE_FRAMES || period == WHILE_QUEUED)
        continue;
      if (phase == WHILE_QUEUED) repeat (4) @(posedge clk);
      if (phase == 0) begin
        do @(posedge clk);
        while (!(frame_valid && frame_period == period_base + period &&
                 frame_position == position) && !frames_done);
        if (frames_done) begin
          fail($sformatf("frames ended before action %0d", index));
          break;
        end
      end
      run_action(index);
    end
  endtask

  // handoffs with random back-pressure
  logic [31:0] handed[$];
  int handoffs;

  always @(posedge clk) begin
    handoff_ready <= ($urandom % 3) != 0;
    if (handoff_valid && handoff_ready) begin
      handoffs++;
      handed.push_back({28'd0, handoff_channel});
      handed.push_back({28'd0, handoff_generation});
      handed.push_back({31'd0, handoff_detected});
      handed.push_back(handoff_carrier_rate);
      handed.push_back(handoff_code_rate);
      handed.push_back(handoff_arm_time);
      handed.push_back({6'd0, handoff_data_states});
      handed.push_back({6'd0, handoff_pilot_states});
    end
  end

  // records with random back-pressure
  logic [31:0] received[$];
  int records;
  int skips_seen;
  int refusals;
  int done_seen;

  always @(posedge clk) begin
    rec_ready <= ($urandom % 4) != 0;
    if (rec_valid && rec_ready) begin
      received.push_back(rec_data);
      if (rec_last) records++;
      if (rec_last != (received.size() % RECORD_WORDS == 0)) fail("last on the wrong word");
    end
    if (search_skip_event) skips_seen++;
    if (job_refused_event) refusals++;
    if (search_done_event) done_seen++;
  end

  string folder;

  initial begin
    logic error;
    logic [31:0] value;

    if (!$value$plusargs("case=%s", folder)) begin
      $display("engine: FAIL no +case=FOLDER");
      $finish;
    end
    $readmemh({folder, "/config.hex"}, config_words);
    $readmemh({folder, "/samples.hex"}, sample_words);
    $readmemh({folder, "/operations.hex"}, operation_words);
    $readmemh({folder, "/late.hex"}, late_words);
    $readmemh({folder, "/record.hex"}, record_words);
    $readmemh({folder, "/skips.hex"}, skip_words);
    $readmemh({folder, "/actions.hex"}, action_words);
    $readmemh({folder, "/handoffs.hex"}, handoff_words);
    code_length      = config_words[0];
    periods          = config_words[8];
    operations       = config_words[9];
    skips_expected   = config_words[10];
    refused_expected = config_words[11];
    window_periods   = config_words[12];
    pairs            = config_words[13];
    first_period     = config_words[14];
    late_operations  = config_words[15];
    late_period      = config_words[16];
    refused_bit      = config_words[17];
    period_base      = config_words[18];
    records_expected = config_words[19];
    handoffs_expected = config_words[20];
    actions          = config_words[21];
    code_nominal     = config_words[22];

    errors           = 0;
    offers           = 0;
    skip_index       = 0;
    records          = 0;
    handoffs         = 0;
    skips_seen       = 0;
    refusals         = 0;
    done_seen        = 0;
    for (int index = 0; index < MAX_PERIODS; index++) starts[index] = 0;
    frames_done    = 1'b0;
    frame_valid    = 1'b0;
    frame_i        = '0;
    frame_q        = '0;
    frame_position = '0;
    frame_period   = '0;
    cfg_valid      = 1'b0;
    cfg_write      = 1'b0;
    cfg_addr       = '0;
    cfg_wdata      = '0;
    channel_generation = '0;
    reacq_valid    = 1'b0;
    reacq_data     = '0;
    reacq_last     = 1'b0;
    handoff_ready  = 1'b0;
    rst_n          = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // every host job is pushed and started before the first frame
    run_actions(BEFORE_FRAMES);
    run_operations(1'b0);
    run_actions(WHILE_QUEUED);
    repeat (400) @(posedge clk);
    fork
      run_frames();
      run_skips();
      run_late();
      run_actions(0);
    join
    repeat (2000) @(posedge clk);

    access(1'b0, 12'h238, 32'd0, error, value);
    if (value[3:0] != 0 || value[8] != 0)
      fail($sformatf("JOB_STATUS %h: a job is still queued or busy", value));
    if (value[9] != (skips_expected != 0)) fail($sformatf("JOB_STATUS skip bit %b", value[9]));
    if (value[10] != refused_bit) fail($sformatf("JOB_STATUS refused bit %b", value[10]));
    access(1'b1, 12'h234, 32'd0, error, value);
    access(1'b0, 12'h238, 32'd0, error, value);
    if (value[10:9] != 2'b00) fail("JOB_CANCEL left a seen bit set");

    if (records != records_expected || received.size() != records_expected * RECORD_WORDS)
      fail($sformatf("%0d records, %0d words", records, received.size()));
    else
      for (int word = 0; word < records_expected * RECORD_WORDS; word++)
      if (received[word] !== record_words[word])
        fail($sformatf("record word %0d: %h, expected %h", word, received[word],
                       record_words[word]));
    if (done_seen != records_expected) fail($sformatf("%0d search done events", done_seen));

    // an undetected handoff carries only its channel and generation
    if (handoffs != handoffs_expected)
      fail($sformatf("%0d handoffs, expected %0d", handoffs, handoffs_expected));
    else
      for (int word = 0; word < handoffs_expected * HANDOFF_WORDS; word++)
      if ((word % HANDOFF_WORDS < 3 || handoff_words[word-word%HANDOFF_WORDS+2][0]) &&
          handed[word] !== handoff_words[word])
        fail($sformatf("handoff %0d word %0d: %h, expected %h", word / HANDOFF_WORDS,
                       word % HANDOFF_WORDS, handed[word], handoff_words[word]));
    if (skips_seen != skips_expected) fail($sformatf("%0d skips, expected %0d", skips_seen,
                                                      skips_expected));
    if (refusals != refused_expected) fail($sformatf("%0d refusals, expected %0d", refusals,
                                                      refused_expected));

    // search rate over the window: R replays in every period
    for (int period = first_period; period < first_period + window_periods; period++)
    if (starts[period] != pairs)
      fail($sformatf("period %0d: %0d replays, expected %0d", period, starts[period], pairs));

    $display("engine: %0d record words, %0d handoffs, %0d skips, %0d refusals, %0d window periods",
             received.size(), handoffs, skips_seen, refusals, window_periods);
    if (errors == 0) $display("engine: 1 passed, 0 failed");
    else $display("engine: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
