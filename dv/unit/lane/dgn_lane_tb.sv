`include "dgn_defs.vh"

module dgn_lane_tb;

  localparam int CHANNELS = `DGN_LANE_CHANNELS;
  localparam int FRAME_CLOCKS = `DGN_FRAME_CLOCKS;
  localparam int MAX_ITEMS = 16384;
  localparam int MAX_HOLDS = 16;
  localparam int DRAIN_CLOCKS = 4000;

  // dump as compared: generation, half, sums, chips, indices, position, period
  localparam int DUMP_W = `DGN_GEN_W + 1 + `DGN_DUMP_SUMS_W + 2 + 2 * `DGN_SEC_INDEX_W +
      `DGN_POSITION_W + `DGN_PERIOD_LOW_W;

  // tic item as compared: chip, fraction, phase, cycles, indices, symbols, generation
  localparam int TIC_W = `DGN_CHIP_W + 2 * `DGN_PHASE_W + `DGN_CYCLES_W + 2 * `DGN_SEC_INDEX_W +
      `DGN_SYMBOL_W + `DGN_GEN_W;

  localparam int OP_CTL = 0;
  localparam int OP_LOOP = 1;
  localparam int OP_HOLD = 2;
  localparam int OP_RELEASE = 3;

  logic clk;
  logic rst_n;

  // frame bus
  logic frame_valid;
  logic [`DGN_SAMPLE_W-1:0] frame_i;
  logic [`DGN_SAMPLE_W-1:0] frame_q;
  logic frame_tic;
  logic [`DGN_POSITION_W-1:0] frame_position;
  logic [`DGN_PERIOD_LOW_W-1:0] frame_period;

  // global code settings
  logic [`DGN_LFSR_W-1:0] data_taps_a;
  logic [`DGN_LFSR_W-1:0] data_taps_b;
  logic [`DGN_LFSR_W-1:0] pilot_taps_a;
  logic [`DGN_LFSR_W-1:0] pilot_taps_b;
  logic [`DGN_CHIP_W-1:0] code_length;
  logic [`DGN_CHIP_W-1:0] short_cycle;
  logic [`DGN_SEC_W-1:0] sec_data;
  logic [`DGN_SEC_LENGTH_W-1:0] sec_data_length;
  logic [`DGN_SEC_W-1:0] sec_pilot;
  logic [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length;

  // control port
  logic ctl_valid;
  logic ctl_ready;
  logic [`DGN_WORD_W-1:0] ctl_data;
  logic ctl_last;

  // loop rate port
  logic rate_valid;
  logic rate_ready;
  logic [`DGN_SLOT_W-1:0] rate_channel;
  logic [`DGN_GEN_W-1:0] rate_generation;
  logic [`DGN_RATE_W-1:0] rate_carrier;
  logic [`DGN_RATE_W-1:0] rate_code;
  logic [`DGN_PERIOD_LOW_W-1:0] rate_period;

  // dumps
  logic dump_valid;
  logic dump_ready;
  logic [`DGN_SLOT_W-1:0] dump_channel;
  logic [`DGN_GEN_W-1:0] dump_generation;
  logic dump_half;
  logic [`DGN_DUMP_SUMS_W-1:0] dump_sums;
  logic dump_data_chip;
  logic dump_pilot_chip;
  logic [`DGN_SEC_INDEX_W-1:0] dump_data_index;
  logic [`DGN_SEC_INDEX_W-1:0] dump_pilot_index;
  logic [`DGN_POSITION_W-1:0] dump_position;
  logic [`DGN_PERIOD_LOW_W-1:0] dump_period;

  // events
  logic event_valid;
  logic event_ready;
  logic [`DGN_LANE_EVENT_W-1:0] event_type;
  logic [`DGN_SLOT_W-1:0] event_channel;
  logic [`DGN_GEN_W-1:0] event_generation;

  // tic readout
  logic tic_valid;
  logic tic_ready;
  logic [`DGN_SLOT_W-1:0] tic_channel;
  logic tic_active;
  logic tic_last;
  logic [`DGN_CHIP_W-1:0] tic_chip;
  logic [`DGN_PHASE_W-1:0] tic_fraction;
  logic [`DGN_PHASE_W-1:0] tic_phase;
  logic [`DGN_CYCLES_W-1:0] tic_cycles;
  logic [`DGN_SEC_INDEX_W-1:0] tic_data_index;
  logic [`DGN_SEC_INDEX_W-1:0] tic_pilot_index;
  logic [`DGN_SYMBOL_W-1:0] tic_symbols;
  logic [`DGN_GEN_W-1:0] tic_generation;

  logic overrun_event;
  logic late_event;

  dgn_lane #(
      .LANE    (0),
      .CHANNELS(CHANNELS)
  ) u_lane (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_frame_valid     (frame_valid),
      .s_frame_i         (frame_i),
      .s_frame_q         (frame_q),
      .s_frame_tic       (frame_tic),
      .s_frame_position  (frame_position),
      .s_frame_period    (frame_period),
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
      .m_dump_half       (dump_half),
      .m_dump_sums       (dump_sums),
      .m_dump_data_chip  (dump_data_chip),
      .m_dump_pilot_chip (dump_pilot_chip),
      .m_dump_data_index (dump_data_index),
      .m_dump_pilot_index(dump_pilot_index),
      .m_dump_position   (dump_position),
      .m_dump_period     (dump_period),
      .m_event_valid     (event_valid),
      .m_event_ready     (event_ready),
      .m_event_type      (event_type),
      .m_event_channel   (event_channel),
      .m_event_generation(event_generation),
      .m_tic_valid       (tic_valid),
      .m_tic_ready       (tic_ready),
      .m_tic_channel     (tic_channel),
      .m_tic_active      (tic_active),
      .m_tic_last        (tic_last),
      .m_tic_chip        (tic_chip),
      .m_tic_fraction    (tic_fraction),
      .m_tic_phase       (tic_phase),
      .m_tic_cycles      (tic_cycles),
      .m_tic_data_index  (tic_data_index),
      .m_tic_pilot_index (tic_pilot_index),
      .m_tic_symbols     (tic_symbols),
      .m_tic_generation  (tic_generation),
      .overrun_event     (overrun_event),
      .late_event        (late_event)
  );

  // expected items
  logic [DUMP_W-1:0] expected_dump[MAX_ITEMS];
  int expected_dump_channel[MAX_ITEMS];
  int expected_dump_hold[MAX_ITEMS];
  int expected_dumps;
  int dump_next[CHANNELS];

  // dumps that may be lost, per hold and channel
  int hold_dumps_expected[MAX_HOLDS][CHANNELS];
  int hold_dumps_missing[MAX_HOLDS][CHANNELS];
  int dumps_missing;

  logic [`DGN_LANE_EVENT_W-1:0] expected_event[MAX_ITEMS];
  logic [`DGN_GEN_W-1:0] expected_event_generation[MAX_ITEMS];
  int expected_event_channel[MAX_ITEMS];
  int expected_events;
  int event_next[CHANNELS];

  logic [TIC_W-1:0] expected_tic[MAX_ITEMS];
  logic [1:0] expected_tic_flags[MAX_ITEMS];
  int expected_tic_channel[MAX_ITEMS];
  int expected_tics;
  int tic_next;

  int expected_lates;
  int overruns;
  int stray_overruns;
  int lates;

  int failures;
  int dumps_matched;
  int events_matched;
  int tics_matched;
  int ops_done;
  int frames_driven;
  bit frames_done;
  bit ops_done_all;
  bit hold_dumps;
  bit force_ready;
  int releases;
  int window_reads;
  int ready_percent;
  int seed;
  string case_dir;
  longint unsigned clocks;

  task automatic fail(input string message);
    failures++;
    $display("FAIL at clock %0d: %s", clocks, message);
  endtask

  // clock, reset, watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) clocks <= clocks + 1;

  // setup and expected files
  task automatic load_expected();
    int fd;
    int channel;
    logic half;
    logic [`DGN_GEN_W-1:0] generation;
    logic [`DGN_DUMP_SUMS_W-1:0] sums;
    logic data_chip;
    logic pilot_chip;
    logic [`DGN_SEC_INDEX_W-1:0] data_index;
    logic [`DGN_SEC_INDEX_W-1:0] pilot_index;
    logic [`DGN_POSITION_W-1:0] position;
    logic [`DGN_PERIOD_LOW_W-1:0] period;
    int hold;
    logic [`DGN_LANE_EVENT_W-1:0] kind;
    logic active;
    logic last;
    logic [`DGN_CHIP_W-1:0] chip;
    logic [`DGN_PHASE_W-1:0] fraction;
    logic [`DGN_PHASE_W-1:0] phase;
    logic [`DGN_CYCLES_W-1:0] cycles;
    logic [`DGN_SYMBOL_W-1:0] symbols;

    fd = $fopen({case_dir, "/setup.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/setup.hex", case_dir);
    if ($fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h",
            data_taps_a,
            data_taps_b,
            pilot_taps_a,
            pilot_taps_b,
            code_length,
            short_cycle,
            sec_data,
            sec_data_length,
            sec_pilot,
            sec_pilot_length
        ) != 10)
      $fatal(1, "bad setup.hex");
    if ($fscanf(fd, "%d", expected_lates) != 1) $fatal(1, "bad setup.hex late count");
    $fclose(fd);

    fd = $fopen({case_dir, "/dumps.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open dumps.hex");
    expected_dumps = 0;
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h",
        channel,
        generation,
        half,
        sums,
        data_chip,
        pilot_chip,
        data_index,
        pilot_index,
        position,
        period,
        hold
    ) == 11) begin
      if (expected_dumps == MAX_ITEMS) $fatal(1, "too many dumps");
      if (hold < 0 || hold >= MAX_HOLDS) $fatal(1, "hold %0d out of range in dumps.hex", hold);
      expected_dump_channel[expected_dumps] = channel;
      expected_dump_hold[expected_dumps] = hold;
      if (hold != 0) hold_dumps_expected[hold][channel]++;
      expected_dump[expected_dumps] = {
        generation, half, sums, data_chip, pilot_chip, data_index, pilot_index, position, period
      };
      expected_dumps++;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/events.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open events.hex");
    expected_events = 0;
    while ($fscanf(
        fd, "%h %h %h", kind, channel, generation
    ) == 3) begin
      if (expected_events == MAX_ITEMS) $fatal(1, "too many events");
      expected_event_channel[expected_events] = channel;
      expected_event[expected_events] = kind;
      expected_event_generation[expected_events] = generation;
      expected_events++;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/tics.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open tics.hex");
    expected_tics = 0;
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h",
        channel,
        active,
        last,
        chip,
        fraction,
        phase,
        cycles,
        data_index,
        pilot_index,
        symbols,
        generation
    ) == 11) begin
      if (expected_tics == MAX_ITEMS) $fatal(1, "too many tic items");
      expected_tic_channel[expected_tics] = channel;
      expected_tic_flags[expected_tics] = {active, last};
      expected_tic[expected_tics] = {
        chip, fraction, phase, cycles, data_index, pilot_index, symbols, generation
      };
      expected_tics++;
    end
    $fclose(fd);
  endtask

  // frame driver: one line per frame time, idle lines leave the bus quiet
  task automatic drive_frames();
    int fd;
    logic valid;
    logic [`DGN_SAMPLE_W-1:0] sample_i;
    logic [`DGN_SAMPLE_W-1:0] sample_q;
    logic tic;
    logic [`DGN_POSITION_W-1:0] position;
    logic [`DGN_PERIOD_LOW_W-1:0] period;
    int gap;

    fd = $fopen({case_dir, "/frames.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open frames.hex");
    while ($fscanf(
        fd, "%h %h %h %h %h %h", valid, sample_i, sample_q, tic, position, period
    ) == 6) begin
      @(posedge clk);
      if (valid) begin
        frame_valid <= 1'b1;
        frame_i <= sample_i;
        frame_q <= sample_q;
        frame_tic <= tic;
        frame_position <= position;
        frame_period <= period;
      end
      frames_driven++;
      @(posedge clk);
      frame_valid <= 1'b0;

      // frames are spaced by ten clocks or a few more
      gap = ($urandom % 4 == 0) ? $urandom % 3 : 0;
      repeat (FRAME_CLOCKS - 2 + gap) @(posedge clk);
    end
    $fclose(fd);
    frames_done = 1'b1;
  endtask

  // operations on the control and rate ports
  task automatic run_ops();
    int fd;
    int at_frame;
    int deadline;
    int kind;
    logic [`DGN_LANE_OP_W-1:0] op;
    logic [`DGN_SLOT_W-1:0] channel;
    logic [`DGN_GEN_W-1:0] generation;
    logic [`DGN_RATE_W-1:0] carrier;
    logic [`DGN_RATE_W-1:0] code;
    logic [`DGN_PHASE_W-1:0] code_phase;
    logic [2*`DGN_LFSR_W-1:0] data_states;
    logic [2*`DGN_LFSR_W-1:0] pilot_states;
    logic [2*`DGN_SEC_INDEX_W-1:0] secondary;
    logic [31:0] arm_time;
    logic [`DGN_SPACING_W-1:0] spacing;
    logic half;
    logic [`DGN_PERIOD_LOW_W-1:0] period;
    logic hold;
    int offset;
    logic [`DGN_WORD_W-1:0] header;
    logic [1:0] mask;
    logic [`DGN_WORD_W-1:0] words[$];

    fd = $fopen({case_dir, "/ops.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open ops.txt");
    while ($fscanf(
        fd, "%d %d %d", at_frame, deadline, kind
    ) == 3) begin
      if (kind == OP_CTL) begin
        if ($fscanf(
                fd,
                "%h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                op,
                channel,
                generation,
                carrier,
                code,
                code_phase,
                data_states,
                pilot_states,
                secondary,
                arm_time,
                spacing,
                half,
                mask,
                period
            ) != 14)
          $fatal(1, "bad control operation in ops.txt");
      end else if (kind == OP_LOOP) begin
        if ($fscanf(fd, "%h %h %h %h %h", channel, generation, carrier, code, period) != 5)
          $fatal(1, "bad rate operation in ops.txt");
      end else if (kind == OP_HOLD) begin
        if ($fscanf(fd, "%h", hold) != 1) $fatal(1, "bad hold in ops.txt");
      end else if (kind == OP_RELEASE) begin
        if ($fscanf(fd, "%h %h", channel, offset) != 2) $fatal(1, "bad release in ops.txt");
      end else begin
        $fatal(1, "unknown operation %0d in ops.txt", kind);
      end

      wait (frames_driven > at_frame);
      @(posedge clk);
      #1;

      if (kind == OP_CTL) begin
        words.delete();
        header = '0;
        header[`DGN_CTL_OP] = op;
        header[`DGN_CTL_SLOT] = channel;
        header[`DGN_CTL_GENERATION] = generation;
        header[`DGN_CTL_HALF_DUMP] = half;
        header[`DGN_CTL_SECONDARY_MASK] = mask;
        if (op == `DGN_LANE_OP_ARM || op == `DGN_LANE_OP_SPACING) header[`DGN_CTL_SPACING] = spacing;
        if (op == `DGN_LANE_OP_RATE || op == `DGN_LANE_OP_SECONDARY) header[`DGN_CTL_PERIOD] = period;
        words.push_back(header);
        if (op == `DGN_LANE_OP_ARM) begin
          words.push_back(carrier);
          words.push_back(code);
          words.push_back(code_phase);
          words.push_back(32'(data_states));
          words.push_back(32'(pilot_states));
          words.push_back(32'(secondary));
          words.push_back(arm_time);
        end else if (op == `DGN_LANE_OP_RATE) begin
          words.push_back(carrier);
          words.push_back(code);
        end else if (op == `DGN_LANE_OP_SECONDARY) begin
          words.push_back(32'(secondary));
        end

        // the header waits for ready, then a word a clock; the operation is done when
        // ready returns
        while (!ctl_ready) @(posedge clk);
        for (int index = 0; index < words.size(); index++) begin
          #1;
          ctl_valid = 1'b1;
          ctl_data  = words[index];
          ctl_last  = (index == words.size() - 1);
          @(posedge clk);
          while (!ctl_ready) @(posedge clk);
        end
        #1;
        ctl_valid = 1'b0;
        ctl_data  = $urandom;
        ctl_last  = 1'($urandom);
        @(posedge clk);
        while (!ctl_ready) @(posedge clk);
      end else if (kind == OP_LOOP) begin
        rate_valid = 1'b1;
        rate_channel = channel;
        rate_generation = generation;
        rate_carrier = carrier;
        rate_code = code;
        rate_period = period;
        @(posedge clk);
        while (!rate_ready) @(posedge clk);
        #1;
        rate_valid   = 1'b0;
        rate_channel = `DGN_SLOT_W'($urandom);
      end else if (kind == OP_HOLD) begin
        hold_dumps = hold;
      end else begin
        // ready returns offset clocks into the frame of the channel's next epoch, and the
        // hold ends once that epoch is written back
        @(posedge u_lane.epoch_ahead_reg[channel]);
        @(posedge clk iff frame_valid);
        repeat (offset) @(posedge clk);
        #1;
        force_ready = 1'b1;
        releases++;
        repeat (2 * CHANNELS + 4) @(posedge clk);
        #1;
        hold_dumps  = 1'b0;
        force_ready = 1'b0;
      end

      // the placement in the stimulus assumes the operation lands before this frame
      if (deadline > 0 && frames_driven > deadline)
        fail($sformatf(
             "operation %0d (kind %0d, frame %0d) finished after frame %0d",
             ops_done,
             kind,
             at_frame,
             deadline
             ));
      ops_done++;
    end
    $fclose(fd);
    ops_done_all = 1'b1;
  endtask

  // random ready on the outputs
  always @(posedge clk) begin
    dump_ready  <= force_ready || (!hold_dumps && (($urandom % 100) < ready_percent));
    event_ready <= ($urandom % 100) < ready_percent;
    tic_ready   <= ($urandom % 100) < ready_percent;
  end

  // dump scoreboard, per channel in order
  initial
    forever begin
      @(posedge clk);
      if (rst_n && dump_valid && dump_ready) begin : take_dump
        int index;
        int first;
        int found;
        logic [DUMP_W-1:0] seen;
        seen = {
          dump_generation,
          dump_half,
          dump_sums,
          dump_data_chip,
          dump_pilot_chip,
          dump_data_index,
          dump_pilot_index,
          dump_position,
          dump_period
        };

        // the next expected dump, or a later one past dumps that may be lost
        first = -1;
        found = -1;
        index = dump_next[dump_channel];
        while (index < expected_dumps && found < 0) begin
          if (expected_dump_channel[index] == int'(dump_channel)) begin
            if (first < 0) first = index;
            if (seen === expected_dump[index]) found = index;
            else if (expected_dump_hold[index] == 0) break;
          end
          index++;
        end

        if (first < 0) begin
          fail($sformatf("unexpected dump on channel %0d: %h", dump_channel, seen));
          dump_next[dump_channel] = expected_dumps;
        end else if (found < 0) begin
          fail($sformatf(
               "dump %0d of channel %0d\n  seen     %h\n  expected %h",
               first,
               dump_channel,
               seen,
               expected_dump[first]
               ));
          dump_next[dump_channel] = first + 1;
        end else begin
          for (int skipped = first; skipped < found; skipped++) begin
            if (expected_dump_channel[skipped] == int'(dump_channel)) begin
              dumps_missing++;
              hold_dumps_missing[expected_dump_hold[skipped]][dump_channel]++;
            end
          end
          dumps_matched++;
          dump_next[dump_channel] = found + 1;
        end
      end
    end

  // event scoreboard, per channel in order
  initial
    forever begin
      @(posedge clk);
      if (rst_n && event_valid && event_ready) begin : take_event
        int index;
        index = event_next[event_channel];
        while (index < expected_events &&
               expected_event_channel[index] != int'(event_channel)) begin
          index++;
        end
        if (index >= expected_events) begin
          fail($sformatf(
               "unexpected event %0d on channel %0d generation %0d",
               event_type,
               event_channel,
               event_generation
               ));
          event_next[event_channel] = index;
        end else begin
          if (event_type !== expected_event[index] ||
            event_generation !== expected_event_generation[index])
            fail($sformatf(
                 "event on channel %0d: type %0d generation %0d, expected type %0d generation %0d",
                 event_channel,
                 event_type,
                 event_generation,
                 expected_event[index],
                 expected_event_generation[index]
                 ));
          else events_matched++;
          event_next[event_channel] = index + 1;
        end
      end
    end

  // tic scoreboard, in order; inactive channels carry zero fields
  initial
    forever begin
      @(posedge clk);
      if (rst_n && tic_valid && tic_ready) begin : take_tic
        logic [TIC_W-1:0] seen;
        seen = {
          tic_chip,
          tic_fraction,
          tic_phase,
          tic_cycles,
          tic_data_index,
          tic_pilot_index,
          tic_symbols,
          tic_generation
        };
        if (tic_next >= expected_tics) begin
          fail($sformatf("unexpected tic item for channel %0d", tic_channel));
        end else begin
          if (int'(tic_channel) != expected_tic_channel[tic_next] ||
            {tic_active, tic_last} !== expected_tic_flags[tic_next])
            fail($sformatf(
                 "tic item %0d: channel %0d active %0d last %0d, expected channel %0d flags %b",
                 tic_next,
                 tic_channel,
                 tic_active,
                 tic_last,
                 expected_tic_channel[tic_next],
                 expected_tic_flags[tic_next]
                 ));
          else if (seen !== (tic_active ? expected_tic[tic_next] : {TIC_W{1'b0}}))
            fail($sformatf(
                 "tic item %0d of channel %0d\n  seen     %h\n  expected %h",
                 tic_next,
                 tic_channel,
                 seen,
                 expected_tic[tic_next]
                 ));
          else tics_matched++;
          tic_next++;
        end
      end
    end

  // output handshakes hold their payload
  logic dump_stall;
  logic [DUMP_W+`DGN_SLOT_W-1:0] dump_held;
  always @(posedge clk) begin
    if (!rst_n) begin
      dump_stall <= 1'b0;
    end else begin
      if (dump_stall && !dump_valid) fail("dump valid dropped before ready");
      if (dump_stall && dump_valid && dump_held !== {
              dump_channel,
              dump_generation,
              dump_half,
              dump_sums,
              dump_data_chip,
              dump_pilot_chip,
              dump_data_index,
              dump_pilot_index,
              dump_position,
              dump_period
          })
        fail("dump payload changed before ready");
      dump_stall <= dump_valid && !dump_ready;
      dump_held <= {
        dump_channel,
        dump_generation,
        dump_half,
        dump_sums,
        dump_data_chip,
        dump_pilot_chip,
        dump_data_index,
        dump_pilot_index,
        dump_position,
        dump_period
      };
    end
  end

  // a dump can only be lost while delivery is held
  // a bank read between a channel's context read and its write-back must not cost the
  // channel's new dump
  bit window_check;
  int window_channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reads <= 0;
      window_check <= 1'b0;
    end else begin
      window_check <= 1'b0;
      if (u_lane.bank_rd_en && u_lane.u_pipe.s1_valid_reg &&
          (u_lane.u_pipe.s1_channel_reg == dump_channel) && u_lane.u_pipe.s1_dump_now) begin
        window_reads   <= window_reads + 1;
        window_check   <= 1'b1;
        window_channel <= dump_channel;
      end
      if (window_check && (!u_lane.u_pipe.s2_dump_reg || u_lane.u_pipe.s2_overrun_reg))
        fail($sformatf("channel %0d lost its dump to a bank read in its own slot", window_channel));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      overruns <= 0;
      stray_overruns <= 0;
      lates <= 0;
    end else begin
      if (overrun_event) overruns <= overruns + 1;
      if (overrun_event && !hold_dumps) stray_overruns <= stray_overruns + 1;
      if (late_event) lates <= lates + 1;
    end
  end

  initial begin
    int wait_clocks;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "missing +case=DIR");
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 60;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    frame_valid = 1'b0;
    frame_i = '0;
    frame_q = '0;
    frame_tic = 1'b0;
    frame_position = '0;
    frame_period = '0;
    ctl_valid = 1'b0;
    ctl_data = '0;
    ctl_last = 1'b0;
    rate_valid = 1'b0;
    rate_channel = '0;
    rate_generation = '0;
    rate_carrier = '0;
    rate_code = '0;
    rate_period = '0;
    hold_dumps = 1'b0;
    force_ready = 1'b0;
    releases = 0;
    clocks = 0;
    failures = 0;
    frames_driven = 0;
    frames_done = 1'b0;
    ops_done_all = 1'b0;
    tic_next = 0;
    dumps_missing = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      dump_next[c]  = 0;
      event_next[c] = 0;
      for (int hold = 0; hold < MAX_HOLDS; hold++) begin
        hold_dumps_expected[hold][c] = 0;
        hold_dumps_missing[hold][c]  = 0;
      end
    end

    load_expected();

    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    fork
      drive_frames();
      run_ops();
    join_none

    // watchdog: frames cannot stall, so a missing ready ends the run here
    wait_clocks = 0;
    while (!(frames_done && ops_done_all)) begin
      @(posedge clk);
      wait_clocks++;
      if (!frames_done) wait_clocks = 0;
      if (wait_clocks > DRAIN_CLOCKS) begin
        fail($sformatf("operation %0d did not complete", ops_done));
        break;
      end
    end
    repeat (DRAIN_CLOCKS) @(posedge clk);

    // everything expected has arrived
    for (int c = 0; c < CHANNELS; c++) begin
      for (int index = dump_next[c]; index < expected_dumps; index++) begin
        if (expected_dump_channel[index] == c && expected_dump_hold[index] == 0)
          fail($sformatf("expected dump %0d of channel %0d never arrived", index, c));
        else if (expected_dump_channel[index] == c) begin
          dumps_missing++;
          hold_dumps_missing[expected_dump_hold[index]][c]++;
        end
      end
      for (int index = event_next[c]; index < expected_events; index++) begin
        if (expected_event_channel[index] == c)
          fail($sformatf("expected event %0d of channel %0d never arrived", index, c));
      end
    end
    if (tic_next != expected_tics)
      fail($sformatf("%0d of %0d tic items arrived", tic_next, expected_tics));

    // a hold over n epochs of a channel loses at most n - 1 of their dumps
    for (int hold = 1; hold < MAX_HOLDS; hold++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (hold_dumps_expected[hold][c] != 0 &&
            hold_dumps_missing[hold][c] >= hold_dumps_expected[hold][c])
          fail($sformatf(
               "hold %0d lost all %0d dumps of channel %0d", hold, hold_dumps_expected[hold][c], c
               ));
      end
    end
    if (overruns != dumps_missing)
      fail($sformatf("%0d overrun events, %0d dumps missing", overruns, dumps_missing));
    if (stray_overruns != 0)
      fail($sformatf("%0d overrun events while dumps were not held", stray_overruns));
    if (lates != expected_lates)
      fail($sformatf("%0d late events, expected %0d", lates, expected_lates));
    if (expected_dumps == 0) fail("the stimulus expects no dumps");
    if (releases != 0 && window_reads == 0)
      fail("no bank read fell between a channel's context read and its write-back");

    $display("lane: %0d frames, %0d operations, %0d dumps, %0d events, %0d tic items matched",
             frames_driven, ops_done, dumps_matched, events_matched, tics_matched);
    $display("lane: %0d held dumps lost, %0d overrun events", dumps_missing, overruns);
    $display("lane: %0d releases, %0d bank reads inside a channel's slot", releases, window_reads);
    if (failures != 0) begin
      $display("lane: 0 passed, 1 failed (%0d mismatches)", failures);
      $fatal(1, "lane unit test failed");
    end
    $display("lane: 1 passed, 0 failed");
    $finish;
  end

endmodule
