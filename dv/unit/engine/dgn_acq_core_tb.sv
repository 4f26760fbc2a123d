`include "dgn_defs.vh"

module dgn_acq_core_tb;

  localparam int FRAME_CLOCKS = `DGN_FRAME_CLOCKS;
  localparam int TAPS = 64;
  localparam int REQUEST_WORDS = 14;
  localparam int MAX_SAMPLES = 1 << 16;
  localparam int MAX_REQUESTS = 64;
  localparam int MAX_WORDS = 4096;
  localparam int MAX_CELLS = 19 * TAPS;
  localparam int MAX_SUMS = 32 * TAPS;

  logic clk;
  logic rst_n;

  logic [31:0] config_words[0:15];
  logic [7:0] sample_words[0:MAX_SAMPLES-1];
  logic [31:0] request_words[0:MAX_REQUESTS*REQUEST_WORDS-1];
  logic [31:0] capture_words[0:MAX_WORDS-1];
  logic [31:0] sum_words[0:4*TAPS-1];
  logic [31:0] cell_words[0:MAX_CELLS-1];
  logic [31:0] coherent_words[0:MAX_SUMS-1];

  int code_length;
  int periods;
  int requests;
  int cells_expected;
  int skips_expected;
  int words_per_period;
  int terms;
  int pilot_only;
  int block;
  int sums_expected;

  // frame bus
  logic frame_valid;
  logic [`DGN_SAMPLE_W-1:0] frame_i;
  logic [`DGN_SAMPLE_W-1:0] frame_q;
  logic [`DGN_POSITION_W-1:0] frame_position;
  logic [`DGN_PERIOD_W-1:0] frame_period;

  // replay requests
  logic replay_valid;
  logic replay_ready;
  logic [31:0] request[0:REQUEST_WORDS-1];

  logic skip_event;
  logic core_idle;
  logic capture_valid;
  logic [`DGN_PERIOD_W-1:0] capture_period;
  logic cell_valid;
  logic [4:0] cell_pair;
  logic [5:0] cell_offset;
  logic [17:0] cell_tag;
  logic [31:0] cell_energy;
  logic cell_last;

  dgn_acq_core u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .data_taps_a          (config_words[2][12:0]),
      .data_taps_b          (config_words[3][12:0]),
      .pilot_taps_a         (config_words[4][12:0]),
      .pilot_taps_b         (config_words[5][12:0]),
      .code_length          (config_words[0][`DGN_CHIP_W-1:0]),
      .short_cycle          (config_words[1][`DGN_CHIP_W-1:0]),
      .capture_threshold    (config_words[6][4:0]),
      .s_frame_valid        (frame_valid),
      .s_frame_i            (frame_i),
      .s_frame_q            (frame_q),
      .s_frame_position     (frame_position),
      .s_frame_period       (frame_period),
      .capture_valid        (capture_valid),
      .capture_period       (capture_period),
      .s_replay_valid       (replay_valid),
      .s_replay_ready       (replay_ready),
      .s_replay_period      (request[0]),
      .s_replay_pair        (request[1][4:0]),
      .s_replay_first_term  (request[2][0]),
      .s_replay_last_term   (request[3][0]),
      .s_replay_pilot_only  (request[4][0]),
      .s_replay_scale       (request[5][3:0]),
      .s_replay_tag         (request[6][17:0]),
      .s_replay_address     (request[7][14:0]),
      .s_replay_rate        (request[8]),
      .s_replay_phase       (request[9]),
      .s_replay_sec         (request[10][2:0]),
      .s_replay_block_first (request[11][0]),
      .s_replay_block_last  (request[11][1]),
      .s_replay_coherent    (request[11][2]),
      .s_replay_data_states (request[12][25:0]),
      .s_replay_pilot_states(request[13][25:0]),
      .skip_event           (skip_event),
      .idle                 (core_idle),
      .m_cell_valid         (cell_valid),
      .m_cell_pair          (cell_pair),
      .m_cell_offset        (cell_offset),
      .m_cell_tag           (cell_tag),
      .m_cell_energy        (cell_energy),
      .m_cell_last          (cell_last)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int errors;
  int checks;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("engine: FAIL %s", message);
  endtask

  // frames at the full rate, ten clocks each
  int sample_index;

  task automatic run_frames();
    int total;
    total = periods * 4 * code_length;
    for (sample_index = 0; sample_index < total; sample_index++) begin
      @(posedge clk);
      frame_valid    <= 1'b1;
      frame_i        <= sample_words[sample_index][7:4];
      frame_q        <= sample_words[sample_index][3:0];
      frame_position <= sample_index % (4 * code_length);
      frame_period   <= sample_index / (4 * code_length);
      @(posedge clk);
      frame_valid <= 1'b0;
      repeat (FRAME_CLOCKS - 2) @(posedge clk);
    end
  endtask

  // requests back to back, each held until taken
  int request_index;
  int started;

  task automatic run_requests();
    for (request_index = 0; request_index < requests; request_index++) begin
      for (int word = 0; word < REQUEST_WORDS; word++)
      request[word] <= request_words[request_index*REQUEST_WORDS+word];
      replay_valid <= 1'b1;
      @(posedge clk);
      while (!replay_ready) @(posedge clk);
      replay_valid <= 1'b0;
    end
  endtask

  // capture words, checked on every replay read
  logic [31:0] replay_period;
  logic read_check;
  logic [11:0] read_address;

  always @(posedge clk) begin
    if (u_core.start) begin
      replay_period <= request[0];
      started++;
    end
    read_check   <= rst_n && u_core.read_enable;
    read_address <= u_core.read_address;
    if (read_check) begin
      if (read_address >= words_per_period)
        fail($sformatf("read of word %0d past the capture", read_address));
      else begin
        checks++;
        if (u_core.read_data !== capture_words[replay_period*words_per_period+read_address])
          fail($sformatf(
               "capture %0d word %0d: %h, expected %h",
               replay_period,
               read_address,
               u_core.read_data,
               capture_words[replay_period*words_per_period+read_address]
               ));
      end
    end
  end

  // the first replay's 256 correlations, as the drain forms them, one a clock
  // in the order DI, DQ, PI, PQ of each tap
  int drain_reads;
  int sums_checked;

  always @(posedge clk) begin
    if (rst_n && drain_reads < 4 * TAPS && u_core.u_drain.read_valid_reg) begin
      automatic int tap = u_core.u_drain.read_tap_reg;
      automatic int part = u_core.u_drain.read_value_reg;
      automatic string names[4] = '{"data I", "data Q", "pilot I", "pilot Q"};
      if (part >= 2 || !pilot_only) begin
        sums_checked++;
        if (u_core.u_drain.correlation !== 20'(signed'(sum_words[4*tap+part])))
          fail($sformatf(
               "tap %0d %s %0d, expected %0d",
               tap,
               names[part],
               $signed(
                   u_core.u_drain.correlation
               ),
               $signed(
                   sum_words[4*tap+part]
               )
               ));
      end
    end
    if (rst_n && u_core.u_drain.read_valid_reg) drain_reads++;
  end

  // accumulator writes per cell, and the cells after the last term
  int writes[0:MAX_CELLS-1];
  int cells_seen;

  always @(posedge clk) begin
    if (rst_n && u_core.u_drain.term_valid_reg)
      writes[u_core.u_drain.pair_reg*TAPS+u_core.u_drain.term_offset]++;
    if (rst_n && cell_valid) begin
      if (cells_seen < cells_expected && cell_energy !== cell_words[cells_seen])
        fail($sformatf(
             "cell %0d (pair %0d offset %0d): energy %0d, expected %0d",
             cells_seen,
             cell_pair,
             cell_offset,
             cell_energy,
             cell_words[cells_seen]
             ));
      cells_seen++;
    end
  end

  // coherent sums as the drain writes them, in replay and tap order
  int sums_seen;

  always @(posedge clk) begin
    if (rst_n && u_core.u_drain.sum_write) begin
      if (sums_seen >= sums_expected) fail("coherent sum written past the expected ones");
      else if (u_core.u_drain.sum_data !== coherent_words[sums_seen])
        fail($sformatf(
             "coherent sum %0d (pair %0d offset %0d): CI %0d CQ %0d, expected %0d %0d",
             sums_seen,
             u_core.u_drain.pair_reg,
             u_core.u_drain.combined_offset,
             $signed(
                 u_core.u_drain.sum_data[15:0]
             ),
             $signed(
                 u_core.u_drain.sum_data[31:16]
             ),
             $signed(
                 coherent_words[sums_seen][15:0]
             ),
             $signed(
                 coherent_words[sums_seen][31:16]
             )
             ));
      sums_seen++;
    end
  end

  int skips;

  always @(posedge clk) if (rst_n && skip_event) skips++;

  string folder;

  initial begin
    if (!$value$plusargs("case=%s", folder)) begin
      $display("engine: FAIL no +case=FOLDER");
      $finish;
    end
    $readmemh({folder, "/config.hex"}, config_words);
    $readmemh({folder, "/samples.hex"}, sample_words);
    $readmemh({folder, "/requests.hex"}, request_words);
    $readmemh({folder, "/words.hex"}, capture_words);
    $readmemh({folder, "/sums.hex"}, sum_words);
    $readmemh({folder, "/cells.hex"}, cell_words);
    $readmemh({folder, "/coherent.hex"}, coherent_words);
    code_length      = config_words[0];
    periods          = config_words[7];
    requests         = config_words[8];
    cells_expected   = config_words[9];
    skips_expected   = config_words[10];
    words_per_period = config_words[11];
    terms            = config_words[12];
    pilot_only       = config_words[13];
    block            = config_words[14];
    sums_expected    = config_words[15];

    errors           = 0;
    checks           = 0;
    started          = 0;
    drain_reads      = 0;
    sums_checked     = 0;
    cells_seen       = 0;
    sums_seen        = 0;
    skips            = 0;
    for (int index = 0; index < MAX_CELLS; index++) writes[index] = 0;
    frame_valid    = 1'b0;
    frame_i        = '0;
    frame_q        = '0;
    frame_position = '0;
    frame_period   = '0;
    replay_valid   = 1'b0;
    for (int word = 0; word < REQUEST_WORDS; word++) request[word] = '0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);

    fork
      run_frames();
      run_requests();
    join
    repeat (400) @(posedge clk);
    if (!core_idle) fail("core not idle at the end");

    if (skips_expected != 0) begin
      if (skips == 0) fail("no skip although R breaks the period budget");
    end else begin
      if (skips != 0) fail($sformatf("%0d skips within the period budget", skips));
      if (started != requests) fail($sformatf("%0d of %0d replays started", started, requests));
      if (sums_checked != 4 * TAPS * (pilot_only ? 1 : 2) / 2)
        fail($sformatf("%0d correlations checked", sums_checked));
      if (cells_seen != cells_expected)
        fail($sformatf("%0d cells, expected %0d", cells_seen, cells_expected));
      if (sums_seen != sums_expected)
        fail($sformatf("%0d coherent sums, expected %0d", sums_seen, sums_expected));
      for (int index = 0; index < cells_expected; index++)
      if (writes[index] != terms * block)
        fail($sformatf(
             "cell %0d got %0d captures, expected %0d", index, writes[index], terms * block));
    end
    if (checks == 0) fail("no capture word checked");

    $display("engine: %0d capture words, %0d correlations, %0d coherent sums, %0d cells, %0d skips",
             checks, sums_checked, sums_seen, cells_seen, skips);
    if (errors == 0) $display("engine: 1 passed, 0 failed");
    else $display("engine: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
