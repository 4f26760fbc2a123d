`include "dgn_defs.vh"

// testbench variables start from their declared values
/* verilator lint_off PROCASSINIT */

module dgn_chan_seq_tb;

  localparam int Lanes = 2;
  localparam int LaneChannels = 8;
  localparam int Channels = Lanes * LaneChannels;
  localparam int CodeLength = 1023;
  localparam int JobClocks = 1000;
  // clocks of a modelled loop job from its commit step to its result
  localparam int CommitClocks = 40;
  localparam int CfgLimit = 48;
  localparam int Periods = 6;
  // one job held at a time, as the loop processor's receiver does
  localparam int JobQueue = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int seed = 1;
  int errors = 0;
  longint cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic [`DGN_PERIOD_LOW_W-1:0] frame_period = '0;
  logic [`DGN_POSITION_W-1:0] frame_position;
  logic cfg_valid = 1'b0;
  logic cfg_write = 1'b0;
  logic [`DGN_ADDR_W-1:0] cfg_addr = '0;
  logic [`DGN_DATA_W-1:0] cfg_wdata = '0;
  logic cfg_ack;
  logic cfg_error;
  logic [`DGN_DATA_W-1:0] cfg_rdata;

  logic [Lanes-1:0] dump_valid = '0;
  logic [Lanes-1:0] dump_ready;
  logic [Lanes*`DGN_SLOT_W-1:0] dump_channel = '0;
  logic [Lanes*`DGN_GEN_W-1:0] dump_generation = '0;
  logic [Lanes-1:0] dump_half = '0;
  logic [Lanes*`DGN_DUMP_SUMS_W-1:0] dump_sums = '0;
  logic [Lanes-1:0] dump_data_chip = '0;
  logic [Lanes-1:0] dump_pilot_chip = '0;
  logic [Lanes*`DGN_SEC_INDEX_W-1:0] dump_data_index = '0;
  logic [Lanes*`DGN_SEC_INDEX_W-1:0] dump_pilot_index = '0;
  logic [Lanes*`DGN_POSITION_W-1:0] dump_position = '0;
  logic [Lanes*`DGN_PERIOD_LOW_W-1:0] dump_period = '0;

  logic [Lanes-1:0] event_valid = '0;
  logic [Lanes-1:0] event_ready;
  logic [Lanes*`DGN_LANE_EVENT_W-1:0] event_type = '0;
  logic [Lanes*`DGN_SLOT_W-1:0] event_channel = '0;
  logic [Lanes*`DGN_GEN_W-1:0] event_generation = '0;

  logic [Lanes-1:0] ctl_valid;
  logic [Lanes-1:0] ctl_ready = '1;
  logic [`DGN_WORD_W-1:0] ctl_data;
  logic ctl_last;

  logic job_valid;
  logic job_ready;
  logic [`DGN_WORD_W-1:0] job_data;
  logic job_last;

  logic result_valid = 1'b0;
  logic result_ready;
  logic [`DGN_CHANNEL_W-1:0] result_channel = '0;
  logic [`DGN_GEN_W-1:0] result_generation = '0;
  logic [`DGN_RATE_W-1:0] result_carrier = '0;
  logic [`DGN_RATE_W-1:0] result_code = '0;
  logic [`DGN_PERIOD_LOW_W-1:0] result_period = '0;
  logic result_lock = 1'b0;
  logic result_lock_change = 1'b0;
  logic handoff_valid = 1'b0;
  logic [`DGN_CHANNEL_W-1:0] handoff_channel = '0;
  logic [`DGN_GEN_W-1:0] handoff_generation = '0;
  logic [31:0] handoff_arm_time = '0;
  localparam logic [25:0] pilot_states = 26'h0AA_5555;
  // lock script of the loop model: TRACK results of this channel from the given count lock, then lose it
  int lock_channel = -1;
  int lock_results = 0;
  int coast_jobs = 0;
  int reacq_requests = 0;
  logic [31:0] last_rate[2];
  logic [31:0] reacq_words[$];

  logic [Channels*`DGN_GEN_W-1:0] channel_generation;
  logic command_held;
  logic [`DGN_CHANNEL_W-1:0] command_channel;
  logic commit_valid;
  logic reacq_valid;
  logic [`DGN_WORD_W-1:0] reacq_data;
  logic reacq_last;
  logic handoff_ready;

  logic rec_valid;
  logic rec_ready = 1'b0;
  logic [`DGN_DATA_W-1:0] rec_data;
  logic rec_last;
  logic state_change_event;
  logic lock_change_event;
  logic missed_arm_event;

  localparam logic [`DGN_SEC_W-1:0] SecData = 20'h002B0;
  localparam logic [`DGN_SEC_W-1:0] SecPilot = 20'h72B20;

  dgn_chan_seq u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_frame_period        (frame_period),
      .s_frame_position      (frame_position),
      .sec_data              (SecData),
      .sec_data_length       (5'd10),
      .sec_pilot             (SecPilot),
      .sec_pilot_length      (5'd20),
      .s_cfg_valid           (cfg_valid),
      .s_cfg_write           (cfg_write),
      .s_cfg_addr            (cfg_addr),
      .s_cfg_wdata           (cfg_wdata),
      .s_cfg_ack             (cfg_ack),
      .s_cfg_error           (cfg_error),
      .s_cfg_rdata           (cfg_rdata),
      .s_dump_valid          (dump_valid),
      .s_dump_ready          (dump_ready),
      .s_dump_channel        (dump_channel),
      .s_dump_generation     (dump_generation),
      .s_dump_half           (dump_half),
      .s_dump_sums           (dump_sums),
      .s_dump_data_chip      (dump_data_chip),
      .s_dump_pilot_chip     (dump_pilot_chip),
      .s_dump_data_index     (dump_data_index),
      .s_dump_pilot_index    (dump_pilot_index),
      .s_dump_position       (dump_position),
      .s_dump_period         (dump_period),
      .s_event_valid         (event_valid),
      .s_event_ready         (event_ready),
      .s_event_type          (event_type),
      .s_event_channel       (event_channel),
      .s_event_generation    (event_generation),
      .m_ctl_valid           (ctl_valid),
      .m_ctl_ready           (ctl_ready),
      .m_ctl_data            (ctl_data),
      .m_ctl_last            (ctl_last),
      .m_job_valid           (job_valid),
      .m_job_ready           (job_ready),
      .m_job_data            (job_data),
      .m_job_last            (job_last),
      .s_result_valid        (result_valid),
      .s_result_ready        (result_ready),
      .s_result_channel      (result_channel),
      .s_result_generation   (result_generation),
      .s_result_carrier_rate (result_carrier),
      .s_result_code_rate    (result_code),
      .s_result_period       (result_period),
      .s_result_lock         (result_lock),
      .s_result_lock_change  (result_lock_change),
      .s_result_cn0          (16'd0),
      .channel_generation    (channel_generation),
      .command_held          (command_held),
      .command_channel       (command_channel),
      .commit_valid          (commit_valid),
      .commit_channel        (result_channel),
      .m_reacq_valid         (reacq_valid),
      .m_reacq_ready         (1'b1),
      .m_reacq_data          (reacq_data),
      .m_reacq_last          (reacq_last),
      .s_handoff_valid       (handoff_valid),
      .s_handoff_ready       (handoff_ready),
      .s_handoff_channel     (handoff_channel),
      .s_handoff_generation  (handoff_generation),
      .s_handoff_detected    (1'b1),
      .s_handoff_carrier_rate(32'h0001_2345),
      .s_handoff_code_rate   (32'h4000_1111),
      .s_handoff_arm_time    (handoff_arm_time),
      .s_handoff_data_states (26'h155_AAAA),
      .s_handoff_pilot_states(pilot_states),
      .m_rec_valid           (rec_valid),
      .m_rec_ready           (rec_ready),
      .m_rec_data            (rec_data),
      .m_rec_last            (rec_last),
      .state_change_event    (state_change_event),
      .lock_change_event     (lock_change_event),
      .missed_arm_event      (missed_arm_event)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("seq: ERROR at cycle %0d: %s", cycle, what);
  endtask

  // configuration bus, every access answered within the limit
  int cfg_worst = 0;

  task automatic cfg_access(input logic write, input int channel, input int offset,
                            input logic [31:0] value, output logic [31:0] data, output logic error);
    int wait_clocks;
    @(posedge clk);
    cfg_valid <= 1'b1;
    cfg_write <= write;
    cfg_addr  <= 12'h800 + 12'(channel * 128 + offset);
    cfg_wdata <= value;
    wait_clocks = 0;
    do begin
      @(posedge clk);
      wait_clocks++;
    end while (!cfg_ack);
    data  = cfg_rdata;
    error = cfg_error;
    cfg_valid <= 1'b0;
    if (wait_clocks > cfg_worst) cfg_worst = wait_clocks;
    if (wait_clocks > CfgLimit) fail($sformatf("access answered after %0d clocks", wait_clocks));
  endtask

  task automatic cfg_write_word(input int channel, input int offset, input logic [31:0] value);
    logic [31:0] data;
    logic error;
    cfg_access(1'b1, channel, offset, value, data, error);
    if (error) fail($sformatf("write of channel %0d offset %0h refused", channel, offset));
  endtask

  // frame time
  int epoch_time = 0;
  int period_clocks = 40 * CodeLength;
  int period_count = 0;
  assign frame_position = 16'(epoch_time / 10);

  // lanes: one dump bank per channel, delivered in order
  logic running[Channels];
  logic [3:0] lane_generation[Channels];
  logic pending[Channels];
  int data_index[Channels];
  int pilot_index[Channels];
  int start_period[Channels];
  int overruns = 0;
  int queue[Lanes][$];
  logic [21:0] bank[Channels][12];
  logic [21:0] first_half[Channels][12];
  logic half_on[Channels];
  logic half_taken[Channels];
  int next_data[Channels];
  int next_pilot[Channels];
  int signal_pilot[Channels];
  int signal_data[Channels];
  int symbol[Channels];
  int polarity[Channels];
  logic pilot_checked[Channels];
  logic data_checked[Channels];
  int index_errors = 0;
  logic [31:0] expected_fll[Channels][$];
  logic [Lanes-1:0] presenting = '0;

  // expected coherent sums of each channel's next job
  logic [31:0] expected[Channels][$];
  int jobs_seen[Channels];
  int dumps[Channels];
  int jobs_checked = 0;
  int late_results = 0;

  function automatic logic sec_chip(input logic [19:0] code, input int index);
    return code[index];
  endfunction

  // signal sums of one period or half period, the secondary chips at the signal's own indices
  function automatic logic [21:0] signal_sum(input int channel, input int s, input int scale);
    int true_pilot;
    int true_data;
    int value;
    true_pilot = (signal_pilot[channel] + period_count) % 20;
    true_data = (signal_data[channel] + period_count) % 10;
    value = $urandom_range(0, 2000) - 1000;
    if (s == `DGN_SUM_PPI) value = polarity[channel] * scale * (SecPilot[true_pilot] ? -1 : 1);
    if (s == `DGN_SUM_DPI) begin
      value = polarity[channel] * scale * symbol[channel] * (SecData[true_data] ? -1 : 1);
    end
    return 22'(value);
  endfunction

  task automatic half_epoch(input int channel);
    for (int s = 0; s < 12; s++) first_half[channel][s] = signal_sum(channel, s, 4000);
    half_taken[channel] = 1'b0;
    queue[channel/LaneChannels].push_back(channel | (1 << 30));
  endtask

  task automatic epoch(input int channel);
    int   lane;
    logic dchip;
    logic pchip;
    lane = channel / LaneChannels;
    if (pending[channel]) begin
      overruns++;
      fail($sformatf("dump of channel %0d overrun", channel));
      return;
    end
    if (pilot_checked[channel] && (pilot_index[channel] != (signal_pilot[channel] + period_count) % 20)) begin
      index_errors++;
      fail($sformatf(
           "channel %0d pilot index %0d in period %0d", channel, pilot_index[channel], period_count
           ));
    end
    if (data_checked[channel] && (data_index[channel] != (signal_data[channel] + period_count) % 10)) begin
      index_errors++;
      fail($sformatf(
           "channel %0d data index %0d in period %0d", channel, data_index[channel], period_count));
    end
    dchip = sec_chip(SecData, data_index[channel]);
    pchip = sec_chip(SecPilot, pilot_index[channel]);
    for (int s = 0; s < 12; s++)
      bank[channel][s] = signal_sum(channel, s, half_on[channel] ? 4000 : 8000);
    for (int s = 0; s < 12; s++) begin
      logic chip;
      logic [31:0] value;
      chip  = (s < 6) ? pchip : dchip;
      value = {{10{bank[channel][s][21]}}, bank[channel][s]};
      if (pilot_checked[channel] && (polarity[channel] < 0)) value = -value;
      expected[channel].push_back(chip ? -value : value);
    end
    if (half_on[channel]) begin
      for (int s = 0; s < 12; s++) begin
        expected_fll[channel].push_back(
            {{10{bank[channel][s][21]}}, bank[channel][s]} +
                                        {{10{first_half[channel][s][21]}}, first_half[channel][s]});
      end
      expected_fll[channel].push_back({{10{first_half[channel][2][21]}}, first_half[channel][2]});
      expected_fll[channel].push_back({{10{first_half[channel][3][21]}}, first_half[channel][3]});
      expected_fll[channel].push_back({{10{first_half[channel][8][21]}}, first_half[channel][8]});
      expected_fll[channel].push_back({{10{first_half[channel][9][21]}}, first_half[channel][9]});
    end
    pending[channel] = 1'b1;
    dumps[channel]++;
    queue[lane].push_back(
        channel | (dchip << 8) | (pchip << 9) | (data_index[channel] << 10) |
                          (pilot_index[channel] << 16) | ((period_count & 15) << 24));
    if (next_data[channel] >= 0) begin
      data_index[channel] = next_data[channel];
      next_data[channel] = -1;
      data_checked[channel] = 1'b1;
    end else begin
      data_index[channel] = (data_index[channel] + 1) % 10;
    end
    if (next_pilot[channel] >= 0) begin
      pilot_index[channel] = next_pilot[channel];
      next_pilot[channel] = -1;
      pilot_checked[channel] = 1'b1;
    end else begin
      pilot_index[channel] = (pilot_index[channel] + 1) % 20;
    end
    if ((signal_data[channel] + period_count + 1) % 10 == 0) begin
      symbol[channel] = ($urandom_range(0, 1) != 0) ? 1 : -1;
    end
  endtask

  always @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (dump_valid[l] && dump_ready[l]) begin
        int item;
        item = queue[l].pop_front();
        if (!item[30]) pending[item&15] = 1'b0;
        presenting[l] = 1'b0;
        dump_valid[l] <= 1'b0;
      end else if (!presenting[l] && queue[l].size() != 0) begin
        int item;
        int channel;
        item = queue[l][0];
        channel = item & 15;
        presenting[l] = 1'b1;
        dump_valid[l] <= 1'b1;
        dump_channel[l*3+:3] <= 3'(channel % LaneChannels);
        dump_generation[l*4+:4] <= lane_generation[channel];
        dump_half[l] <= item[30];
        for (int s = 0; s < 12; s++) begin
          dump_sums[l*264+s*22+:22] <= item[30] ? first_half[channel][s] : bank[channel][s];
        end
        dump_data_chip[l] <= item[8];
        dump_pilot_chip[l] <= item[9];
        dump_data_index[l*5+:5] <= 5'(item >> 10);
        dump_pilot_index[l*5+:5] <= 5'(item >> 16);
        dump_position[l*16+:16] <= 16'(4 * CodeLength - 1);
        dump_period[l*16+:16] <= 16'(period_count);
      end
    end
  end

  // lane control streams
  logic [31:0] ctl_words[Lanes][$];
  int arms = 0;

  always @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (ctl_valid[l] && ctl_ready[l]) begin
        ctl_words[l].push_back(ctl_data);
        if (ctl_last) begin
          logic [31:0] header;
          int channel;
          header  = ctl_words[l][0];
          channel = l * LaneChannels + int'(header[`DGN_CTL_SLOT]);
          case (header[`DGN_CTL_OP])
            `DGN_LANE_OP_ARM: begin
              if (ctl_words[l].size() != `DGN_CTL_ARM_WORDS) fail("ARM length");
              lane_generation[channel] = header[`DGN_CTL_GENERATION];
              running[channel] = 1'b1;
              half_on[channel] = header[`DGN_CTL_HALF_DUMP];
              start_period[channel] = period_count + 1;
              data_index[channel] = int'(ctl_words[l][6][4:0]);
              pilot_index[channel] = int'(ctl_words[l][6][9:5]);
              arms++;
            end
            `DGN_LANE_OP_STOP: begin
              lane_generation[channel] = header[`DGN_CTL_GENERATION];
              running[channel] = 1'b0;
            end
            `DGN_LANE_OP_RATE: begin
              last_rate[0] = ctl_words[l][1];
              last_rate[1] = ctl_words[l][2];
            end
            `DGN_LANE_OP_HALF_DUMP: begin
              lane_generation[channel] = header[`DGN_CTL_GENERATION];
              half_on[channel] = header[`DGN_CTL_HALF_DUMP];
            end
            `DGN_LANE_OP_SECONDARY: begin
              if (header[`DGN_CTL_GENERATION] == lane_generation[channel]) begin
                if (header[11]) next_data[channel] = int'(ctl_words[l][1][4:0]);
                if (header[12]) next_pilot[channel] = int'(ctl_words[l][1][9:5]);
              end
            end
            default: ;
          endcase
          ctl_words[l].delete();
        end
      end
    end
  end

  always @(posedge clk) begin
    if (reacq_valid) begin
      reacq_words.push_back(reacq_data);
      if (reacq_last) reacq_requests++;
    end
  end

  // status records of one channel, kept for the checks of phase 3
  logic [31:0] status_words[$];
  logic [31:0] rec_words[$];
  int watch_channel = -1;

  always @(posedge clk) begin
    if (rec_valid && rec_ready) begin
      rec_words.push_back(rec_data);
      if (rec_last) begin
        if ((rec_words[0][31:28] == `DGN_RECORD_STATUS) &&
            (int'(rec_words[0][27:23]) == watch_channel)) begin
          for (int w = 1; w < 5; w++) status_words.push_back(rec_words[w]);
        end
        rec_words.delete();
      end
    end
  end

  // START events at the first epoch after the arm
  int start_queue[Lanes][$];

  always @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (event_valid[l] && event_ready[l]) begin
        void'(start_queue[l].pop_front());
        event_valid[l] <= 1'b0;
      end else if (!event_valid[l] && start_queue[l].size() != 0) begin
        int channel;
        channel = start_queue[l][0];
        event_valid[l] <= 1'b1;
        event_type[l*2+:2] <= `DGN_LANE_EVENT_START;
        event_channel[l*3+:3] <= 3'(channel % LaneChannels);
        event_generation[l*4+:4] <= lane_generation[channel];
      end
    end
  end

  // every channel dumps at the same sample, the heaviest case
  always @(posedge clk) begin
    if (rst_n) begin
      epoch_time <= epoch_time + 1;
      if (epoch_time == period_clocks / 2 - 1) begin
        for (int c = 0; c < Channels; c++) begin
          if (running[c] && half_on[c] && (start_period[c] < period_count)) half_epoch(c);
        end
      end
      if (epoch_time == period_clocks - 1) begin
        epoch_time   <= 0;
        period_count <= period_count + 1;
        frame_period <= frame_period + 1'b1;
        for (int c = 0; c < Channels; c++) begin
          if (running[c] && (start_period[c] == period_count)) begin
            start_queue[c/LaneChannels].push_back(c);
          end else if (running[c] && (start_period[c] < period_count)) begin
            epoch(c);
          end
        end
      end
    end
  end

  // loop processor with jobs at the budget length
  logic [31:0] job_words[$];
  logic [31:0] jobs[$][17];
  int job_lengths[$];
  int busy = 0;
  int fll_jobs = 0;
  int costas_jobs = 0;
  logic job_moved = 1'b0;
  int commit_waits = 0;
  int moved_jobs = 0;

  assign job_ready = (jobs.size() + ((busy > 0) || result_valid ? 1 : 0)) < JobQueue;

  // A job waits at its commit step while a command of its channel is held, and a generation
  // move up to that step drops it without a result, as in the loop processor.
  wire at_commit = busy == CommitClocks;
  wire commit_blocked = at_commit && command_held && (command_channel == result_channel);
  wire job_generation_moved =
      channel_generation[result_channel*`DGN_GEN_W+:`DGN_GEN_W] != result_generation;
  assign commit_valid = ((busy != 0) && (busy <= CommitClocks) && !job_moved) || result_valid;

  always @(posedge clk) begin
    if (job_valid && job_ready) begin
      job_words.push_back(job_data);
      if (job_last) begin
        logic [31:0] job[17];
        for (int w = 0; w < 17; w++) job[w] = (w < job_words.size()) ? job_words[w] : 32'd0;
        jobs.push_back(job);
        job_lengths.push_back(job_words.size());
        job_words.delete();
      end
    end
    if (result_valid && result_ready) result_valid <= 1'b0;
    if (busy > 1) begin
      if (busy >= CommitClocks && job_generation_moved) job_moved <= 1'b1;
      if (commit_blocked) commit_waits++;
      else busy <= busy - 1;
    end else if (busy == 1) begin
      busy <= 0;
      if (job_moved) moved_jobs++;
      else result_valid <= 1'b1;
    end else if (!result_valid && jobs.size() != 0) begin
      logic [31:0] job[17];
      logic [31:0] header;
      int channel;
      job = jobs.pop_front();
      void'(job_lengths.pop_front());
      header  = job[0];
      channel = int'(header[`DGN_JOB_HDR_CHANNEL]);
      if (header[`DGN_JOB_HDR_TYPE] == `DGN_JOB_FLL) begin
        fll_jobs++;
        for (int w = 0; w < 16; w++) begin
          logic [31:0] want;
          want = expected_fll[channel].pop_front();
          if (job[1+w] !== want) fail($sformatf("FLL job of channel %0d word %0d", channel, 1 + w));
        end
      end else if (header[`DGN_JOB_HDR_TYPE] == `DGN_JOB_COSTAS) begin
        costas_jobs++;
        expected_fll[channel].delete();
      end
      if ((header[`DGN_JOB_HDR_TYPE] == `DGN_JOB_FLL) ||
          (header[`DGN_JOB_HDR_TYPE] == `DGN_JOB_COSTAS)) begin
        expected[channel].delete();
        busy <= JobClocks;
        job_moved <= 1'b0;
        result_channel <= 4'(channel);
        result_generation <= header[`DGN_JOB_HDR_GENERATION];
        result_carrier <= 32'd1000 + channel;
        result_code <= 32'h4000_0000;
        result_period <= header[`DGN_JOB_HDR_PERIOD];
      end
      if (header[`DGN_JOB_HDR_TYPE] == `DGN_JOB_COAST) begin
        for (int s = 0; s < 12; s++)
        if (job[1+s] !== 32'd0) fail($sformatf("coast job of channel %0d sum %0d", channel, s));
        coast_jobs++;
        expected[channel].delete();
        header[`DGN_JOB_HDR_TYPE] = `DGN_JOB_STOP;
      end
      if (header[`DGN_JOB_HDR_TYPE] == `DGN_JOB_TRACK) begin
        jobs_seen[channel]++;
        if (channel == watch_channel) begin
          expected[channel].delete();
        end else if (expected[channel].size() < 12) begin
          fail($sformatf("TRACK job of channel %0d without a dump", channel));
        end else begin
          for (int s = 0; s < 12; s++) begin
            logic [31:0] want;
            want = expected[channel].pop_front();
            if (job[1+s] !== want) begin
              fail($sformatf("channel %0d sum %0d %h, expected %h", channel, s, job[1+s], want));
            end
          end
          jobs_checked++;
        end
        if (int'(header[`DGN_JOB_HDR_PERIOD]) + 1 < period_count) late_results++;
        result_lock <= 1'b0;
        result_lock_change <= 1'b0;
        if (channel == lock_channel) begin
          lock_results++;
          if (lock_results == 3) begin
            result_lock <= 1'b1;
            result_lock_change <= 1'b1;
          end else if (lock_results == 6) begin
            result_lock_change <= 1'b1;
          end
        end
        busy <= JobClocks;
        job_moved <= 1'b0;
        result_channel <= 4'(channel);
        result_generation <= header[`DGN_JOB_HDR_GENERATION];
        result_carrier <= 32'd1000 + channel;
        result_code <= 32'h4000_0000;
        result_period <= header[`DGN_JOB_HDR_PERIOD];
      end
    end
  end

  // record sink: granted a clock after the header appears
  int records[16];
  logic rec_body = 1'b0;

  always @(posedge clk) begin
    if (rec_valid && rec_ready && rec_last) rec_ready <= 1'b0;
    else if (rec_valid && !rec_ready) rec_ready <= 1'b1;
    if (rec_valid && rec_ready) begin
      if (!rec_body) records[rec_data[31:28]]++;
      rec_body <= !rec_last;
    end
  end

  initial begin
    logic [31:0] data;
    logic error;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int c = 0; c < Channels; c++) begin
      running[c] = 1'b0;
      pending[c] = 1'b0;
      lane_generation[c] = 4'd0;
      data_index[c] = 0;
      pilot_index[c] = 0;
      jobs_seen[c] = 0;
      dumps[c] = 0;
      start_period[c] = 0;
      half_on[c] = 1'b0;
      next_data[c] = -1;
      next_pilot[c] = -1;
      signal_pilot[c] = 0;
      signal_data[c] = 0;
      symbol[c] = 1;
      polarity[c] = 1;
      pilot_checked[c] = 1'b0;
      data_checked[c] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // reset values and the status sweep
    cfg_access(1'b0, 3, `DGN_CH_CONFIG, 32'd0, data, error);
    if (error || data != 32'h0000_0110) fail($sformatf("CONFIG reads %h after reset", data));
    cfg_access(1'b0, 15, `DGN_CH_STATUS, 32'd0, data, error);
    if (error || data != 32'd0) fail($sformatf("CHANNEL_STATUS reads %h after reset", data));

    // sixteen channels handed off into Track with 1 ms intervals, loops and records on
    for (int c = 0; c < Channels; c++) begin
      cfg_write_word(c, `DGN_CH_CONFIG, 32'h0030_0108);
      cfg_write_word(c, `DGN_CH_INIT_CARRIER, 32'd1000 + c);
      cfg_write_word(c, `DGN_CH_INIT_CODE_RATE, 32'h4000_0000);
      cfg_write_word(c, `DGN_CH_STATUS_INTERVAL, 32'd0);
    end
    for (int c = 0; c < Channels; c++) cfg_write_word(c, `DGN_CH_COMMAND, 32'd1);

    // reads swept while the sequencer works
    repeat (Periods) begin
      for (int k = 0; k < 200; k++) begin
        cfg_access(1'b0, k % Channels, `DGN_CH_STATUS, 32'd0, data, error);
        repeat ($urandom_range(1, 150)) @(posedge clk);
      end
      wait (epoch_time == period_clocks / 2);
    end
    wait (epoch_time == period_clocks * 3 / 4);

    for (int c = 0; c < Channels; c++) begin
      cfg_access(1'b0, c, `DGN_CH_STATUS, 32'd0, data, error);
      if (data[2:0] != `DGN_STATE_TRACK) fail($sformatf("channel %0d in state %0d", c, data[2:0]));
      if ((jobs_seen[c] != dumps[c]) || (dumps[c] < Periods - 3)) begin
        fail($sformatf("channel %0d had %0d jobs for %0d dumps", c, jobs_seen[c], dumps[c]));
      end
    end
    if (arms != Channels) fail($sformatf("%0d ARM operations", arms));
    if (late_results != 0) fail($sformatf("%0d results late", late_results));
    if (records[`DGN_RECORD_CORRELATION] < jobs_checked) fail("correlation records missing");

    $display("seq: %0d jobs checked, %0d overruns, worst access %0d clocks, %0d records",
             jobs_checked, overruns, cfg_worst,
             records[`DGN_RECORD_CORRELATION] + records[`DGN_RECORD_STATUS]);

    // every channel stopped, each with an Idle record
    begin
      int status_before;
      status_before = records[`DGN_RECORD_STATUS];
      for (int c = 0; c < Channels; c++) cfg_write_word(c, `DGN_CH_COMMAND, 32'd2);
      repeat (2000) @(posedge clk);
      for (int c = 0; c < Channels; c++) begin
        cfg_access(1'b0, c, `DGN_CH_STATUS, 32'd0, data, error);
        if (data[2:0] != `DGN_STATE_IDLE) fail($sformatf("channel %0d not stopped", c));
        if (data[14]) fail($sformatf("channel %0d command still pending", c));
        expected[c].delete();
        expected_fll[c].delete();
      end
      if (records[`DGN_RECORD_STATUS] - status_before != Channels) fail("Idle records");
    end

    // four channels from pull-in through NH sync into Track on a 256-chip code
    wait (epoch_time == 10);
    period_clocks = 40 * 256;
    for (int c = 0; c < 4; c++) begin
      signal_pilot[c] = $urandom_range(0, 19);
      signal_data[c] = $urandom_range(0, 9);
      polarity[c] = (c % 2 == 0) ? 1 : -1;
      symbol[c] = 1;
      cfg_write_word(c, `DGN_CH_CONFIG, 32'h0038_0108);
      cfg_write_word(c, `DGN_CH_PULLIN_CONFIG, 32'h0000_0202);
      cfg_write_word(c, `DGN_CH_SYNC_CONFIG, 32'h0004_2002);
      cfg_write_word(c, `DGN_CH_SYNC_THRESHOLD, 32'd1000);
      cfg_write_word(c, `DGN_CH_INIT_SECONDARY, 32'd0);
    end
    for (int c = 0; c < 4; c++) cfg_write_word(c, `DGN_CH_COMMAND, 32'd1);
    begin
      int synced;
      int periods_waited;
      periods_waited = 0;
      do begin
        wait (epoch_time == period_clocks / 4);
        synced = 0;
        for (int c = 0; c < 4; c++) begin
          cfg_access(1'b0, c, `DGN_CH_STATUS, 32'd0, data, error);
          if (data[2:0] == `DGN_STATE_TRACK) synced++;
          if ((data[2:0] == `DGN_STATE_TRACK) && (data[11] != (polarity[c] < 0))) begin
            fail($sformatf("channel %0d inverted bit %0d", c, data[11]));
          end
        end
        periods_waited++;
        wait (epoch_time == period_clocks / 2);
      end while ((synced < 4) && (periods_waited < 120));
      if (synced < 4) fail($sformatf("%0d of 4 channels reached Track", synced));
      for (int c = 0; c < 4; c++) begin
        if (!pilot_checked[c] || !data_checked[c])
          fail($sformatf("channel %0d indices not set", c));
        jobs_seen[c] = 0;
        dumps[c] = 0;
      end
      repeat (12) begin
        wait (epoch_time == period_clocks * 3 / 4);
        wait (epoch_time == period_clocks / 4);
      end
      wait (epoch_time == period_clocks * 3 / 4);
      for (int c = 0; c < 4; c++) begin
        if ((jobs_seen[c] < 10) || (jobs_seen[c] > dumps[c] + 1)) begin
          fail($sformatf("channel %0d had %0d TRACK jobs for %0d dumps", c, jobs_seen[c], dumps[c]
               ));
        end
      end
      if (fll_jobs != 8) fail($sformatf("%0d FLL jobs", fll_jobs));
      $display("seq: synchronized after %0d periods, %0d FLL and %0d Costas jobs, %0d jobs checked",
               periods_waited, fll_jobs, costas_jobs, jobs_checked);
    end
    // one channel: RATE_CODE, a mode change, a lost lock into Reacquire, and a handoff from the engine
    begin
      int c;
      int gen;
      c = 5;
      watch_channel = c;
      for (int k = 0; k < 4; k++) begin
        cfg_write_word(k, `DGN_CH_COMMAND, 32'd2);
      end
      cfg_write_word(c, `DGN_CH_CONFIG, 32'h0000_0108);
      cfg_write_word(c, `DGN_CH_PULLIN_CONFIG, 32'h0002_0000);
      cfg_write_word(c, `DGN_CH_INIT_SECONDARY, 32'd0);
      lock_channel = c;
      cfg_write_word(c, `DGN_CH_COMMAND, 32'd1);
      repeat (3) begin
        wait (epoch_time == period_clocks / 2);
        wait (epoch_time == 10);
      end
      cfg_write_word(c, `DGN_CH_RATE_CARRIER, 32'h0000_6666);
      cfg_write_word(c, `DGN_CH_RATE_CODE, 32'h4000_0666);
      cfg_write_word(c, `DGN_CH_RATE_CARRIER, 32'h0000_7777);
      cfg_write_word(c, `DGN_CH_RATE_CODE, 32'h4000_0777);
      repeat (200) @(posedge clk);
      if ((last_rate[0] != 32'h0000_7777) || (last_rate[1] != 32'h4000_0777))
        fail("RATE operation");
      status_words.delete();
      cfg_write_word(c, `DGN_CH_CONFIG, 32'h0021_0110);
      cfg_write_word(c, `DGN_CH_COMMAND, 32'd3);
      repeat (300) @(posedge clk);
      if (status_words.size() != 4) begin
        fail($sformatf("%0d status words after the mode change", status_words.size()));
      end else begin
        if (status_words[0][2:0] != `DGN_STATE_TRACK) fail("mode change record state");
        if (status_words[1] != 32'h0000_7777) fail("mode change record rate");
      end
      // lock gained on the third result and lost on the sixth, then fallback 2, whose
      // period under way gives no coast job
      status_words.delete();
      lock_results = 0;
      repeat (11) begin
        wait (epoch_time == period_clocks / 2);
        wait (epoch_time == 10);
      end
      cfg_access(1'b0, c, `DGN_CH_STATUS, 32'd0, data, error);
      if (data[2:0] != `DGN_STATE_REACQUIRE)
        fail($sformatf("state %0d after lost lock", data[2:0]));
      if (reacq_requests != 1) fail($sformatf("%0d reacquisition requests", reacq_requests));
      if (coast_jobs < 3) fail($sformatf("%0d coast jobs", coast_jobs));
      gen = int'(data[7:4]);
      // detected handoff: staged words written, then an ARM into pull-in
      handoff_channel <= 4'(c);
      handoff_generation <= 4'(gen);
      handoff_arm_time <= {16'(period_count + 2), 16'd5};
      handoff_valid <= 1'b1;
      do @(posedge clk); while (!handoff_ready);
      handoff_valid <= 1'b0;
      repeat (200) @(posedge clk);
      cfg_access(1'b0, c, `DGN_CH_INIT_CARRIER, 32'd0, data, error);
      if (data != 32'h0001_2345) fail($sformatf("INIT_CARRIER_RATE %h after the handoff", data));
      cfg_access(1'b0, c, `DGN_CH_INIT_PILOT, 32'd0, data, error);
      if (data != {3'd0, pilot_states[25:13], 3'd0, pilot_states[12:0]}) begin
        fail($sformatf("INIT_PILOT_STATES %h after the handoff", data));
      end
      cfg_access(1'b0, c, `DGN_CH_STATUS, 32'd0, data, error);
      if ((data[2:0] != `DGN_STATE_ARMED) || (int'(data[7:4]) != ((gen + 1) % 16))) begin
        fail($sformatf("status %h after the handoff", data));
      end
      $display("seq: phase 3 with %0d coast jobs and %0d status words", coast_jobs,
               status_words.size());
    end

    // a stop fallback that finds its lane without room, the STOP kept for the next dump
    begin
      int c;
      int lane;
      int gen;
      int dumps_before;
      c = 9;
      lane = c / LaneChannels;
      cfg_write_word(5, `DGN_CH_COMMAND, 32'd2);
      repeat (200) @(posedge clk);
      watch_channel = c;
      lock_results  = 0;
      lock_channel  = c;
      cfg_write_word(c, `DGN_CH_CONFIG, 32'h0020_0108);
      cfg_write_word(c, `DGN_CH_PULLIN_CONFIG, 32'h0003_0000);
      cfg_write_word(c, `DGN_CH_INIT_SECONDARY, 32'd0);
      cfg_write_word(c, `DGN_CH_COMMAND, 32'd1);

      // ready held low from the job whose result loses the lock until that result is taken
      wait (lock_results == 6);
      ctl_ready[lane] <= 1'b0;
      @(posedge clk iff (result_valid && result_ready && (int'(result_channel) == c)));
      repeat (100) @(posedge clk);
      ctl_ready[lane] <= 1'b1;
      dumps_before = dumps[c];
      cfg_access(1'b0, c, `DGN_CH_STATUS, 32'd0, data, error);
      gen = int'(data[7:4]);
      if (data[2:0] != `DGN_STATE_IDLE)
        fail($sformatf("state %0d after the stop fallback", data[2:0]));
      if (!running[c]) fail("stop fallback found room at its lane");

      repeat (2) begin
        wait (epoch_time == period_clocks / 2);
        wait (epoch_time == 10);
      end
      if (running[c]) fail($sformatf("channel %0d still running after the stop fallback", c));
      if (int'(lane_generation[c]) != gen) begin
        fail($sformatf("STOP generation %0d, channel generation %0d", lane_generation[c], gen));
      end
      if (dumps[c] - dumps_before > 1) begin
        fail($sformatf("%0d dumps after the stop fallback", dumps[c] - dumps_before));
      end
      $display("seq: phase 4 stop fallback at generation %0d, %0d dumps after it", gen,
               dumps[c] - dumps_before);
    end

    // mode changes against the commit of a loop job of the channel
    begin
      int c;
      int offset;
      int moved_before;
      logic [`DGN_GEN_W-1:0] gen;
      logic result_seen;
      c = 12;
      watch_channel = c;
      lock_channel = -1;
      cfg_write_word(c, `DGN_CH_CONFIG, 32'h0020_0108);
      cfg_write_word(c, `DGN_CH_INIT_CARRIER, 32'd1000 + c);
      cfg_write_word(c, `DGN_CH_INIT_CODE_RATE, 32'h4000_0000);
      cfg_write_word(c, `DGN_CH_COMMAND, 32'd1);
      repeat (3) begin
        wait (epoch_time == period_clocks / 2);
        wait (epoch_time == 10);
      end

      // written past the commit: the job's result is taken before the generation moves
      @(posedge clk iff ((busy == CommitClocks / 2) && (int'(result_channel) == c)));
      gen = channel_generation[c*`DGN_GEN_W+:`DGN_GEN_W];
      cfg_write_word(c, `DGN_CH_COMMAND, 32'd3);
      result_seen = 1'b0;
      do begin
        @(posedge clk);
        if (result_valid && result_ready && (int'(result_channel) == c)) result_seen = 1'b1;
      end while (channel_generation[c*`DGN_GEN_W+:`DGN_GEN_W] == gen);
      if (!result_seen) fail("mode change carried out past the commit of a job of its channel");

      // written just before the commit: the job waits for the command and is dropped whole
      moved_before = moved_jobs;
      offset = 1;
      while ((moved_jobs == moved_before) && (offset < 40)) begin
        wait (epoch_time == 10);
        @(posedge clk iff ((busy == CommitClocks + offset) && (int'(result_channel) == c)));
        cfg_write_word(c, `DGN_CH_COMMAND, 32'd3);
        wait (busy == 0);
        offset++;
      end
      if (moved_jobs == moved_before) fail("no loop job waited at its commit for a command");
      if (commit_waits == 0) fail("no clock of a loop job waiting at its commit");
      $display("seq: phase 5 mode changes at the commit, the job dropped %0d clocks before it",
               offset - 1);
    end

    $display("seq: %0d clocks of loop jobs waiting at their commit, %0d jobs dropped as moved",
             commit_waits, moved_jobs);
    $display("seq: %0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    $display("seq: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * (Periods + 4) * 40 * CodeLength + 2 * (250 + 50) * 40 * 256);
    fail("time-out");
    $display("seq: 0 passed, 1 failed");
    $finish;
  end

endmodule
