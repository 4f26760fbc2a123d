`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_slot_tb;

  localparam int CHANNELS = `DGN_LANE_CHANNELS;
  localparam int FRAME_CLOCKS = `DGN_FRAME_CLOCKS;
  localparam int FIRST_FRAME = 10;
  localparam int LENGTH = 10;
  localparam int DATA_LENGTH = 10;
  localparam int PILOT_LENGTH = 20;

  // code rates of four and two samples per chip, so epochs come every 40 or 20 samples
  localparam logic [31:0] SLOW_CODE = 32'h4000_0000;
  localparam logic [31:0] FAST_CODE = 32'h8000_0000;
  localparam int SLOW_EPOCH = 40;
  localparam int FAST_EPOCH = 20;

  localparam int KIND_RATE = 0;
  localparam int KIND_SECONDARY = 1;
  localparam int KIND_STOP = 2;
  localparam int KIND_CONTROL_RATE = 3;

  // carrier rates before and after a RATE, which must change at the same epoch as the code rate
  localparam logic [31:0] ARM_CARRIER = 32'h0001_0000;
  localparam logic [31:0] NEW_CARRIER = 32'h0002_0000;

  // recorded indices, far from the advance of a channel armed at index 0
  localparam int DATA_GIVEN = 6;
  localparam int PILOT_GIVEN = 12;

  logic clk;
  logic rst_n;
  int cycle;
  bit frames_on;

  logic frame_valid;
  logic [`DGN_SAMPLE_W-1:0] frame_i;
  logic [`DGN_SAMPLE_W-1:0] frame_q;
  logic [`DGN_POSITION_W-1:0] frame_position;
  logic [`DGN_PERIOD_LOW_W-1:0] frame_period;

  logic ctl_valid;
  logic ctl_ready;
  logic [`DGN_WORD_W-1:0] ctl_data;
  logic ctl_last;
  logic [`DGN_RATE_W-1:0] ctl_code_rate;
  logic [2*`DGN_SEC_INDEX_W-1:0] ctl_secondary;
  logic [31:0] ctl_arm_time;
  logic [1:0] ctl_secondary_mask;
  logic [`DGN_PERIOD_LOW_W-1:0] ctl_period;

  logic rate_valid;
  logic rate_ready;
  logic [`DGN_SLOT_W-1:0] rate_channel;
  logic [`DGN_GEN_W-1:0] rate_generation;
  logic [`DGN_RATE_W-1:0] rate_carrier;
  logic [`DGN_RATE_W-1:0] rate_code;
  logic [`DGN_PERIOD_LOW_W-1:0] rate_period;

  logic dump_valid;
  logic dump_ready;
  logic [`DGN_SLOT_W-1:0] dump_channel;
  logic [`DGN_GEN_W-1:0] dump_generation;
  logic [`DGN_SEC_INDEX_W-1:0] dump_data_index;
  logic [`DGN_SEC_INDEX_W-1:0] dump_pilot_index;
  logic [`DGN_POSITION_W-1:0] dump_position;
  logic [`DGN_PERIOD_LOW_W-1:0] dump_period;

  logic event_valid;
  logic [`DGN_LANE_EVENT_W-1:0] event_type;
  logic [`DGN_SLOT_W-1:0] event_channel;
  logic [`DGN_GEN_W-1:0] event_generation;

  logic overrun_event;
  logic late_event;

  // frames every ten clocks, sample n carried at clock 10 n
  int frame_sample;

  assign frame_sample = cycle / FRAME_CLOCKS;
  assign frame_valid = frames_on && (cycle % FRAME_CLOCKS == 0);
  assign frame_i = 4'(frame_sample * 7 + 3);
  assign frame_q = 4'(frame_sample * 5 + 1);
  assign frame_position = 16'(frame_sample % FRAME_CLOCKS);
  assign frame_period = 16'(frame_sample / FRAME_CLOCKS);

  dgn_lane #(
      .LANE    (0),
      .CHANNELS(CHANNELS)
  ) u_lane (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_frame_valid     (frame_valid),
      .s_frame_i         (frame_i),
      .s_frame_q         (frame_q),
      .s_frame_tic       (1'b0),
      .s_frame_position  (frame_position),
      .s_frame_period    (frame_period),
      .data_taps_a       (13'h1B09),
      .data_taps_b       (13'h1C21),
      .pilot_taps_a      (13'h1C21),
      .pilot_taps_b      (13'h0B35),
      .code_length       (14'(LENGTH)),
      .short_cycle       (14'd7),
      .sec_data          (20'h002B0),
      .sec_data_length   (5'(DATA_LENGTH)),
      .sec_pilot         (20'h72B20),
      .sec_pilot_length  (5'(PILOT_LENGTH)),
      .s_ctl_valid       (ctl_valid),
      .s_ctl_ready       (ctl_ready),
      .s_ctl_data        (ctl_data),
      .s_ctl_last        (ctl_last),
      .s_rate_valid      (rate_valid),
      .s_rate_ready      (rate_ready),
      .s_rate_channel    (rate_channel),
      .s_rate_generation (rate_generation),
      .s_rate_carrier    (rate_carrier),
      .s_rate_code       (rate_code),
      .s_rate_period     (rate_period),
      .m_dump_valid      (dump_valid),
      .m_dump_ready      (dump_ready),
      .m_dump_channel    (dump_channel),
      .m_dump_generation (dump_generation),
      .m_dump_half       (),
      .m_dump_sums       (),
      .m_dump_data_chip  (),
      .m_dump_pilot_chip (),
      .m_dump_data_index (dump_data_index),
      .m_dump_pilot_index(dump_pilot_index),
      .m_dump_position   (dump_position),
      .m_dump_period     (dump_period),
      .m_event_valid     (event_valid),
      .m_event_ready     (1'b1),
      .m_event_type      (event_type),
      .m_event_channel   (event_channel),
      .m_event_generation(event_generation),
      .m_tic_valid       (),
      .m_tic_ready       (1'b1),
      .m_tic_channel     (),
      .m_tic_active      (),
      .m_tic_last        (),
      .m_tic_chip        (),
      .m_tic_fraction    (),
      .m_tic_phase       (),
      .m_tic_cycles      (),
      .m_tic_data_index  (),
      .m_tic_pilot_index (),
      .m_tic_symbols     (),
      .m_tic_generation  (),
      .overrun_event     (overrun_event),
      .late_event        (late_event)
  );

  int failures;
  int cases;
  int early_landings;
  int late_landings;
  int inflight_landings;
  int straddles;
  int mixed_rates;
  int new_rate_epochs;

  task automatic fail(input string message);
    failures++;
    $display("FAIL at clock %0d: %s", cycle, message);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // delivered dumps and events
  int dump_sample[$];
  int dump_channel_seen[$];
  int dump_data_seen[$];
  int dump_pilot_seen[$];
  int event_type_seen[$];
  int event_channel_seen[$];
  int event_generation_seen[$];
  int overruns;
  int lates;

  always @(posedge clk) begin
    if (rst_n && dump_valid && dump_ready) begin
      dump_sample.push_back(int'(dump_period) * FRAME_CLOCKS + int'(dump_position));
      dump_channel_seen.push_back(int'(dump_channel));
      dump_data_seen.push_back(int'(dump_data_index));
      dump_pilot_seen.push_back(int'(dump_pilot_index));
    end
    if (rst_n && event_valid) begin
      event_type_seen.push_back(int'(event_type));
      event_channel_seen.push_back(int'(event_channel));
      event_generation_seen.push_back(int'(event_generation));
    end
    if (rst_n && overrun_event) overruns++;
    if (rst_n && late_event) lates++;
  end

  // rates written at an epoch, new carrier with new code rate or neither
  wire [`DGN_RATE_W-1:0] epoch_carrier = u_lane.ram_wr_data[`DGN_ROW_CARRIER_RATE+:`DGN_RATE_W];
  wire [`DGN_RATE_W-1:0] epoch_code = u_lane.ram_wr_data[`DGN_ROW_CODE_RATE+:`DGN_RATE_W];

  always @(posedge clk) begin
    if (rst_n && u_lane.pipe_wr_en && u_lane.u_pipe.s2_epoch_reg) begin
      if ((epoch_carrier == NEW_CARRIER) != (epoch_code == FAST_CODE)) mixed_rates++;
      if (epoch_carrier == NEW_CARRIER) new_rate_epochs++;
    end
  end

  task automatic wait_clock(input int target);
    while (cycle < target) @(posedge clk);
  endtask

  // a control operation whose header is raised in the given clock, one word a clock after it,
  // returns the clock it lands in, where ready comes back
  task automatic control(input int op, input int channel, input int generation, input int raise,
                         output int landing);
    logic [`DGN_WORD_W-1:0] header;
    logic [`DGN_WORD_W-1:0] words  [$];

    // the payload fields were set with nonblocking assignments in this clock
    wait_clock(raise - 1);
    #1;
    header = '0;
    header[`DGN_CTL_OP] = 3'(op);
    header[`DGN_CTL_SLOT] = 3'(channel);
    header[`DGN_CTL_GENERATION] = 4'(generation);
    header[`DGN_CTL_SECONDARY_MASK] = ctl_secondary_mask;
    if (op == `DGN_LANE_OP_ARM) header[`DGN_CTL_SPACING] = 5'd8;
    else header[`DGN_CTL_PERIOD] = ctl_period;
    words.push_back(header);
    if (op == `DGN_LANE_OP_ARM) begin
      words.push_back(ARM_CARRIER);
      words.push_back(ctl_code_rate);
      words.push_back(32'h0);
      words.push_back(32'h0155_5001);
      words.push_back(32'h00AA_A001);
      words.push_back(32'(ctl_secondary));
      words.push_back(ctl_arm_time);
    end else if (op == `DGN_LANE_OP_RATE) begin
      words.push_back(NEW_CARRIER);
      words.push_back(FAST_CODE);
    end else if (op == `DGN_LANE_OP_SECONDARY) begin
      words.push_back(32'(ctl_secondary));
    end

    if (!ctl_ready) fail($sformatf("control port not ready at clock %0d", cycle));
    foreach (words[index]) begin
      ctl_valid <= 1'b1;
      ctl_data  <= words[index];
      ctl_last  <= (index == words.size() - 1);
      @(posedge clk);
      while (!ctl_ready) @(posedge clk);
    end
    ctl_valid <= 1'b0;
    @(posedge clk);
    while (!ctl_ready) @(posedge clk);
    landing = cycle;
  endtask

  task automatic loop_rate(input int channel, input int generation, input int period,
                           input int raise, output int landing);
    wait_clock(raise - 1);
    rate_channel <= 3'(channel);
    rate_generation <= 4'(generation);
    rate_carrier <= 32'h0002_0000;
    rate_code <= FAST_CODE;
    rate_period <= 16'(period);
    rate_valid <= 1'b1;
    @(posedge clk);
    while (!rate_ready) @(posedge clk);
    landing = cycle;
    rate_valid <= 1'b0;
  endtask

  function automatic int read_clock(input int sample, input int channel);
    return sample * FRAME_CLOCKS + channel + 1;
  endfunction

  function automatic int period_of(input int sample);
    return (sample / FRAME_CLOCKS) & 16'hFFFF;
  endfunction

  // one operation in the frame of the channel's second epoch
  task automatic run_case(input int kind, input int channel, input int offset,
                          input bit newer_period, inout int generation);
    int landing;
    int arm_sample;
    int epochs[4];
    int taken;
    int given_period;
    int latest;
    bit reached;
    bit late;
    int expected_samples[$];
    int expected_data[$];
    int expected_pilot[$];
    int expected_events;
    int first_dump;
    int first_event;
    int first_late;
    int first_overrun;
    int dumps_of_channel;
    int matched;
    string label;

    cases++;
    label = $sformatf("kind %0d channel %0d offset %0d period %0d", kind, channel, offset,
                      newer_period);
    generation = (generation + 1) & 15;

    // arm six frames ahead, at index 0 of both secondary codes
    arm_sample = cycle / FRAME_CLOCKS + 6;
    first_dump = dump_sample.size();
    first_event = event_type_seen.size();
    first_late = lates;
    first_overrun = overruns;
    ctl_code_rate <= SLOW_CODE;
    ctl_secondary <= '0;
    ctl_secondary_mask <= 2'b00;
    ctl_arm_time <= {16'(arm_sample / FRAME_CLOCKS), 16'(arm_sample % FRAME_CLOCKS)};
    control(`DGN_LANE_OP_ARM, channel, generation, cycle + 1, landing);

    // the epoch ends the fortieth chip interval, counted from the arm sample
    epochs[0] = arm_sample + SLOW_EPOCH - 1;
    epochs[1] = epochs[0] + SLOW_EPOCH;
    dump_ready <= 1'b1;

    if (kind == KIND_STOP) begin
      // the first dump waits at the port, so the second one stays pending
      wait_clock(read_clock(epochs[0], channel) - 20);
      dump_ready <= 1'b0;
      control(`DGN_LANE_OP_STOP, channel, generation, epochs[1] * FRAME_CLOCKS + offset, landing);
      wait_clock(landing + 3 * FRAME_CLOCKS);
      dump_ready <= 1'b1;
      wait_clock((epochs[1] + 2 * SLOW_EPOCH) * FRAME_CLOCKS);
      expected_samples.push_back(epochs[0]);
      expected_data.push_back(0);
      expected_pilot.push_back(0);
      expected_events = 1;
    end else begin
      given_period = period_of(newer_period ? epochs[1] : epochs[0]);
      if (kind == KIND_RATE) begin
        loop_rate(channel, generation, given_period, epochs[1] * FRAME_CLOCKS + offset, landing);
      end else if (kind == KIND_CONTROL_RATE) begin
        // the three words straddle the epoch read for some offsets
        control(`DGN_LANE_OP_RATE, channel, generation, epochs[1] * FRAME_CLOCKS + offset, landing);
        if (epochs[1] * FRAME_CLOCKS + offset < read_clock(
                epochs[1], channel
            ) && read_clock(
                epochs[1], channel
            ) <= epochs[1] * FRAME_CLOCKS + offset + 2)
          straddles++;
      end else begin
        ctl_secondary <= 10'(DATA_GIVEN | PILOT_GIVEN << 5);
        ctl_secondary_mask <= 2'b11;
        ctl_period <= 16'(given_period);
        control(`DGN_LANE_OP_SECONDARY, channel, generation, epochs[1] * FRAME_CLOCKS + offset,
                landing);
      end

      // a write is seen by a read in a later clock, never by one in the same clock
      if (landing == read_clock(epochs[1], channel)) fail({label, ": landed on the read"});
      reached = (read_clock(epochs[1], channel) <= landing);
      if (landing == read_clock(epochs[1], channel) + 1) inflight_landings++;
      if (reached) late_landings++;
      else early_landings++;
      latest = period_of(reached ? epochs[1] : epochs[0]);
      late   = (kind != KIND_CONTROL_RATE) && (given_period != latest);
      taken  = reached ? 2 : 1;

      // a rate is taken at the first epoch read after it lands, and so is an index that
      // is late by one period, moved on by one
      for (int index = 2; index < 4; index++)
      epochs[index] = epochs[index-1] +
          (((kind == KIND_RATE || kind == KIND_CONTROL_RATE) && index - 1 >= taken) ?
          FAST_EPOCH : SLOW_EPOCH);
      for (int index = 0; index < 4; index++) begin
        expected_samples.push_back(epochs[index]);
        if (kind == KIND_SECONDARY && index > taken) begin
          expected_data.push_back((DATA_GIVEN + late + index - taken - 1) % DATA_LENGTH);
          expected_pilot.push_back((PILOT_GIVEN + late + index - taken - 1) % PILOT_LENGTH);
        end else begin
          expected_data.push_back(index % DATA_LENGTH);
          expected_pilot.push_back(index % PILOT_LENGTH);
        end
      end
      expected_events = late ? 2 : 1;
      wait_clock((epochs[3] + 5) * FRAME_CLOCKS);
      control(`DGN_LANE_OP_STOP, channel, generation, cycle + 1, landing);
      wait_clock(cycle + 3 * FRAME_CLOCKS);
    end

    // dumps of the case, in order and nothing more
    dumps_of_channel = 0;
    matched = 0;
    for (int index = first_dump; index < dump_sample.size(); index++) begin
      if (dump_channel_seen[index] != channel) begin
        fail($sformatf("%s: dump of channel %0d", label, dump_channel_seen[index]));
        continue;
      end
      if (dumps_of_channel < expected_samples.size()) begin
        if (dump_sample[index] != expected_samples[dumps_of_channel] ||
            dump_data_seen[index] != expected_data[dumps_of_channel] ||
            dump_pilot_seen[index] != expected_pilot[dumps_of_channel])
          fail($sformatf(
               "%s: dump %0d at sample %0d indices %0d %0d, expected sample %0d indices %0d %0d",
               label,
               dumps_of_channel,
               dump_sample[index],
               dump_data_seen[index],
               dump_pilot_seen[index],
               expected_samples[dumps_of_channel],
               expected_data[dumps_of_channel],
               expected_pilot[dumps_of_channel]
               ));
        else matched++;
      end
      dumps_of_channel++;
    end
    if (dumps_of_channel != expected_samples.size() || matched != expected_samples.size())
      fail($sformatf(
           "%s: %0d dumps, %0d matched, %0d expected",
           label,
           dumps_of_channel,
           matched,
           expected_samples.size()
           ));

    // START, then LATE when the late rule applies
    if (event_type_seen.size() - first_event != expected_events)
      fail($sformatf(
           "%s: %0d events, expected %0d",
           label,
           event_type_seen.size() - first_event,
           expected_events
           ));
    for (int index = first_event; index < event_type_seen.size(); index++) begin
      if (event_channel_seen[index] != channel || event_generation_seen[index] != generation)
        fail($sformatf(
             "%s: event for channel %0d generation %0d",
             label,
             event_channel_seen[index],
             event_generation_seen[index]
             ));
      if (event_type_seen[index] != ((index == first_event) ? `DGN_LANE_EVENT_START :
          `DGN_LANE_EVENT_LATE))
        fail($sformatf(
             "%s: event %0d of type %0d", label, index - first_event, event_type_seen[index]));
    end
    if (lates - first_late != expected_events - 1)
      fail($sformatf("%s: %0d late pulses", label, lates - first_late));
    if (overruns != first_overrun) fail({label, ": overrun"});
  endtask

  int generation[CHANNELS];
  int channel_list[3] = '{0, 1, CHANNELS - 1};

  initial begin
    rst_n = 1'b0;
    frames_on = 1'b0;
    cycle = 0;
    ctl_valid = 1'b0;
    ctl_data = '0;
    ctl_last = 1'b0;
    ctl_code_rate = SLOW_CODE;
    ctl_secondary = '0;
    ctl_arm_time = '0;
    ctl_secondary_mask = '0;
    ctl_period = '0;
    rate_valid = 1'b0;
    rate_channel = '0;
    rate_generation = '0;
    rate_carrier = '0;
    rate_code = '0;
    rate_period = '0;
    dump_ready = 1'b1;
    for (int index = 0; index < CHANNELS; index++) generation[index] = 0;

    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    wait_clock(FIRST_FRAME * FRAME_CLOCKS - 1);
    frames_on <= 1'b1;

    // raised from two clocks before the epoch frame to its last clock
    foreach (channel_list[pick]) begin
      for (int offset = -2; offset < FRAME_CLOCKS; offset++) begin
        run_case(KIND_RATE, channel_list[pick], offset, 1'b0, generation[channel_list[pick]]);
        run_case(KIND_RATE, channel_list[pick], offset, 1'b1, generation[channel_list[pick]]);
        run_case(KIND_SECONDARY, channel_list[pick], offset, 1'b0, generation[channel_list[pick]]);
        run_case(KIND_SECONDARY, channel_list[pick], offset, 1'b1, generation[channel_list[pick]]);
        run_case(KIND_STOP, channel_list[pick], offset, 1'b0, generation[channel_list[pick]]);
        run_case(KIND_CONTROL_RATE, channel_list[pick], offset, 1'b0,
                 generation[channel_list[pick]]);
      end
    end

    // the write-back comes two clocks after the read, so a landing in the clock between is
    // the case in question
    if (straddles == 0) fail("no RATE straddled an epoch read");
    if (new_rate_epochs == 0) fail("no epoch took a new rate");
    if (mixed_rates != 0) fail($sformatf("%0d epochs took one new rate and one old", mixed_rates));
    if (early_landings == 0 || late_landings == 0 || inflight_landings == 0)
      fail($sformatf(
           "landings before the read %0d, after it %0d, before its write-back %0d",
           early_landings,
           late_landings,
           inflight_landings
           ));
    $display("lane slots: %0d cases, %0d landings before the epoch read, %0d after, %0d %s", cases,
             early_landings, late_landings, inflight_landings, "of them before its write-back");
    $display("lane slots: %0d streamed RATEs straddled an epoch read", straddles);
    $display("lane slots: %0d passed, %0d failed", failures == 0, failures != 0);
    $finish;
  end

endmodule
