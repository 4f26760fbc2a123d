`include "dgn_defs.vh"

module dgn_tb;
  import dgn_tb_pkg::*;

  // clocks in ps: 2.444 ns core period, exactly ten per fe_clk period
  localparam int CORE_HALF = 1222;
  localparam int FE_HALF = CORE_HALF * `DGN_FRAME_CLOCKS;

  localparam int ACCESS_LIMIT = 64;
  localparam int CHANNEL_SOURCES = 16;
  localparam int RESET_SYNC_EDGES = 3;
  localparam int ERROR_LIMIT = 20;
  localparam int RESET_LINES = 8;
  localparam int START_LINES = 8;
  localparam longint SETTLE_LINES = 16;
  localparam int POLL_PAUSE = 16;
  localparam int BURST_PAUSE = 3000;
  localparam longint LEVEL_SLACK = 4;
  localparam longint DEFAULT_QUIET_CLOCKS = 4096;
  localparam logic [31:0] FIFO_WORDS = `DGN_OUT_FIFO_DEPTH;

  // design ports
  logic                     fe_clk;
  logic                     fe_rst_n;
  logic                     core_clk;
  logic                     core_rst_n;
  logic                     s_sample_valid;
  logic [`DGN_SAMPLE_W-1:0] s_sample_i;
  logic [`DGN_SAMPLE_W-1:0] s_sample_q;
  logic                     tic_in;
  logic                     s_apb_psel;
  logic                     s_apb_penable;
  logic                     s_apb_pwrite;
  logic [  `DGN_ADDR_W-1:0] s_apb_paddr;
  logic [  `DGN_DATA_W-1:0] s_apb_pwdata;
  logic [              3:0] s_apb_pstrb;
  logic [              2:0] s_apb_pprot;
  wire  [  `DGN_DATA_W-1:0] s_apb_prdata;
  wire                      s_apb_pready;
  wire                      s_apb_pslverr;
  wire                      irq;

  dgn_top u_dut (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .s_sample_valid(s_sample_valid),
      .s_sample_i    (s_sample_i),
      .s_sample_q    (s_sample_q),
      .tic_in        (tic_in),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq)
  );

  // case settings
  string              case_dir;
  longint             cycles = 0;
  bit                 allow_drops = 0;
  string              reader_mode;
  int unsigned        seed = 0;
  longint             quiet_clocks = 0;
  longint             watchdog_clocks = 0;
  int                 fe_phase = 0;

  // run state
  longint             core_clocks = 0;
  longint             lines_driven = 0;
  longint             accesses = 0;
  bit                 started = 0;
  bit                 host_done = 0;
  bit                 finished = 0;
  bit                 bus_busy = 0;
  bit                 host_waiting = 0;
  bit                 reader_enabled = 0;
  bit                 reader_forced = 0;
  bit                 reader_stop = 0;
  bit                 reader_idle = 0;
  int                 reset_count = 0;
  longint             last_activity = 0;
  int                 errors = 0;
  string              first_error;
  int unsigned        random_bus = 0;

  // apb request to the driver
  bit                 request_valid = 0;
  bit                 request_write = 0;
  logic        [11:0] request_address = 0;
  logic        [31:0] request_data = 0;
  logic        [ 3:0] request_strobe = 0;
  bit                 request_done = 0;
  bit                 request_release = 0;
  logic        [31:0] response_data = 0;
  logic               response_error = 0;
  int unsigned        random_reader = 0;
  int                 response_clocks = 0;
  int                 host_limit = ACCESS_LIMIT;

  // host operations and records
  host_op_t           host_ops             [   $];
  dgn_record          expected             [KEYS] [$];
  dgn_record          partial;
  longint             partial_start = 0;
  int                 expected_total = 0;
  int                 received_total = 0;
  longint             missing_total = 0;
  longint             optional_missing = 0;
  int                 reset_lost = 0;
  logic        [15:0] next_sequence = 0;

  // sequencer records of each channel received so far, by expect.txt line
  typedef struct {
    int line;
    int generation;
  } seen_t;
  seen_t              seen_status          [CHANNEL_SOURCES] [$];
  seen_t              seen_data            [2 * CHANNEL_SOURCES] [$];

  // branch taken by each group of alternative records, absent while undecided
  int                 branch_taken         [int];

  always @(posedge core_clk) core_clocks <= core_clocks + 1;

  // reporting

  function automatic void finish_run();
    if (finished) return;
    finished = 1;
    if (errors == 0) begin
      $display(
          "dgn_tb summary: PASS records %0d host_ops %0d accesses %0d lines %0d core_clocks %0d",
          received_total, host_ops.size(), accesses, lines_driven, core_clocks);
      $finish;
    end else begin
      $display("dgn_tb summary: FAIL errors %0d first: %s", errors, first_error);
      $fatal(1, "dgn_tb: %0d errors", errors);
    end
  endfunction

  function automatic void fail(input string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= ERROR_LIMIT) $display("dgn_tb: error at core clock %0d: %s", core_clocks, text);
    if (errors >= ERROR_LIMIT) finish_run();
  endfunction

  function automatic void setup_error(input string text);
    fail(text);
    finish_run();
  endfunction

  // case files

  function automatic void load_settings();
    if (!$value$plusargs("case=%s", case_dir)) setup_error("no +case=FOLDER given");
    if (!$value$plusargs("cycles=%d", cycles)) setup_error("no +cycles=N given");
    if (!$value$plusargs("allow_drops=%d", allow_drops)) allow_drops = 0;
    if (!$value$plusargs("reader=%s", reader_mode)) reader_mode = "always";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("quiet_clocks=%d", quiet_clocks)) quiet_clocks = DEFAULT_QUIET_CLOCKS;
    if (!$value$plusargs("watchdog_clocks=%d", watchdog_clocks)) watchdog_clocks = 0;
    if (reader_mode != "always" && reader_mode != "bursty" && reader_mode != "late")
      setup_error($sformatf("reader mode '%s' is not always, bursty or late", reader_mode));
    if (cycles < 0) setup_error("cycles is negative");
    random_bus = seed ^ 32'h5bd1_e995;
    random_reader = seed ^ 32'h27d4_eb2f;

    // keep fe_clk edges off core_clk edges, so no sampling edge races a driven input
    fe_phase = 1 + int'(random_below(random_bus, 2 * FE_HALF - 1));
    if (fe_phase % CORE_HALF == 0) fe_phase++;
  endfunction

  function automatic void load_host(input string path);
    int       file;
    int       line;
    string    text;
    string    words[$];
    host_op_t op;
    file = $fopen(path, "r");
    if (file == 0) begin
      setup_error($sformatf("cannot open %s", path));
      return;
    end
    line = 0;
    while ($fgets(
        text, file
    ) != 0) begin
      line++;
      split_words(text, words);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;
      op = '{
          cycle: 0,
          kind: OP_WAIT,
          address: 0,
          data: 0,
          mask: FULL_MASK,
          strobe: 4'hf,
          count: 0,
          line: line
      };
      if (words.size() < 2 || !is_decimal(words[0])) begin
        setup_error($sformatf("host.txt line %0d: no cycle and operation", line));
        return;
      end
      op.cycle = longint'(words[0].atoi());
      if ((words[1] == "W" || words[1] == "WE") && (words.size() == 4 || words.size() == 5) &&
          is_hex(
              words[2]
          ) && is_hex(
              words[3]
          ) && (words.size() == 4 || is_hex(
              words[4]
          ))) begin
        op.kind = (words[1] == "W") ? OP_WRITE : OP_WRITE_ERROR;
        op.address = 12'(words[2].atohex());
        op.data = words[3].atohex();
        if (words.size() == 5) op.strobe = 4'(words[4].atohex());
      end else if (words[1] == "R" && (words.size() == 4 || words.size() == 5) && is_hex(
              words[2]
          ) && is_hex(
              words[3]
          ) && (words.size() == 4 || is_hex(
              words[4]
          ))) begin
        op.kind = OP_READ;
        op.address = 12'(words[2].atohex());
        op.data = words[3].atohex();
        if (words.size() == 5) op.mask = words[4].atohex();
      end else if (words[1] == "RE" && words.size() == 3 && is_hex(words[2])) begin
        op.kind = OP_READ_ERROR;
        op.address = 12'(words[2].atohex());
      end else if (words[1] == "CORE_RESET" && words.size() == 3 && is_decimal(words[2])) begin
        op.kind  = OP_CORE_RESET;
        op.count = words[2].atoi();
      end else if (words[1] == "CORE_RESET_READ" && words.size() == 6 && is_decimal(
              words[2]
          ) && is_hex(
              words[3]
          ) && is_hex(
              words[4]
          ) && is_hex(
              words[5]
          )) begin
        op.kind = OP_CORE_RESET_READ;
        op.count = words[2].atoi();
        op.address = 12'(words[3].atohex());
        op.data = words[4].atohex();
        op.mask = words[5].atohex();
      end else if (words[1] == "READER" && words.size() == 3 &&
                   (words[2] == "on" || words[2] == "off")) begin
        op.kind  = OP_READER;
        op.count = (words[2] == "on") ? 1 : 0;
      end else if (words[1] == "WAIT" && words.size() == 3 && is_decimal(words[2])) begin
        op.kind  = OP_WAIT;
        op.count = words[2].atoi();
      end else if (words[1] == "POLL" && words.size() == 6 && is_hex(
              words[2]
          ) && is_hex(
              words[3]
          ) && is_hex(
              words[4]
          ) && is_decimal(
              words[5]
          )) begin
        op.kind = OP_POLL;
        op.address = 12'(words[2].atohex());
        op.data = words[3].atohex();
        op.mask = words[4].atohex();
        op.count = words[5].atoi();
      end else if (words[1] == "LIMIT" && words.size() == 3 && is_decimal(words[2])) begin
        op.kind  = OP_LIMIT;
        op.count = words[2].atoi();
      end else begin
        setup_error($sformatf(
                    "host.txt line %0d: cannot read '%s'", line, text.substr(0, text.len() - 2)));
        return;
      end
      host_ops.push_back(op);
    end
    $fclose(file);
  endfunction

  function automatic void load_expected(input string path);
    int        file;
    int        line;
    int        slash;
    int        generation[CHANNEL_SOURCES];
    int        group_generation[CHANNEL_SOURCES];
    int        open_group;
    int        open_branch;
    string     text;
    string     words  [$];
    string     value;
    dgn_record record;
    file = $fopen(path, "r");
    if (file == 0) begin
      setup_error($sformatf("cannot open %s", path));
      return;
    end
    line = 0;
    open_group = -1;
    open_branch = 0;
    foreach (generation[channel]) generation[channel] = -1;
    while ($fgets(
        text, file
    ) != 0) begin
      line++;
      split_words(text, words);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;

      // a leading A:g or B:g puts the record in branch A or B of group g
      record = new;
      if (words[0].len() > 2 && words[0].getc(1) == ":" &&
          (words[0].getc(0) == "A" || words[0].getc(0) == "B")) begin
        value = words[0].substr(2, words[0].len() - 1);
        if (!is_decimal(value) || words.size() < 2) begin
          setup_error($sformatf("expect.txt line %0d: bad branch '%s'", line, words[0]));
          return;
        end
        record.group  = value.atoi();
        record.branch = words[0].getc(0) == "B";
        void'(words.pop_front());
      end

      // a leading ? marks a record whose arrival the specification leaves open
      if (words[0].getc(0) == "?") begin
        if (record.group >= 0) begin
          setup_error($sformatf("expect.txt line %0d: a record of a branch is optional", line));
          return;
        end
        record.optional = 1;
        words[0] = words[0].substr(1, words[0].len() - 1);
      end
      if (words.size() < 3 || !is_hex(words[0]) || !is_hex(words[1]) || !is_hex(words[2])) begin
        setup_error($sformatf("expect.txt line %0d: no type, source and length", line));
        return;
      end
      record.record_type = words[0].atohex();
      record.source = words[1].atohex();
      record.length = words[2].atohex();
      record.line = line;
      if (record.record_type > 15 || record.source > 31 || record.length > 127 ||
          words.size() != 3 + record.length) begin
        setup_error($sformatf(
                    "expect.txt line %0d: bad header or %0d words for length %0d",
                    line,
                    words.size() - 3,
                    record.length
                    ));
        return;
      end
      for (int index = 3; index < words.size(); index++) begin
        slash = -1;
        for (int position = 0; position < words[index].len(); position++) begin
          if (words[index].getc(position) == "/") slash = position;
        end
        if (slash < 0) begin
          value = words[index];
          if (!is_hex(value)) slash = -2;
          record.words.push_back(value.atohex());
          record.masks.push_back(FULL_MASK);
        end else begin
          value = words[index].substr(0, slash - 1);
          text  = words[index].substr(slash + 1, words[index].len() - 1);
          if (!is_hex(value) || !is_hex(text)) slash = -2;
          record.masks.push_back(text.atohex());
          record.words.push_back(value.atohex() & text.atohex());
        end
        if (slash == -2) begin
          setup_error($sformatf("expect.txt line %0d: bad word '%s'", line, words[index]));
          return;
        end
      end

      // A symbol record has no generation field, so it takes that of the channel's
      // record before it in the file. Each branch of a group starts from the
      // generations that the records before the group left.
      if (record.group >= 0 && record.group != open_group) begin
        open_group = record.group;
        group_generation = generation;
      end else if (record.group >= 0 && record.branch != open_branch) begin
        generation = group_generation;
      end
      if (record.group >= 0) open_branch = record.branch;
      record.generation = -1;
      if (record.source < CHANNEL_SOURCES) begin
        if (record.record_type == RECORD_STATUS && record.masks[0][7:4] == 4'hf)
          generation[record.source] = int'(record.words[0][7:4]);
        else if (record.record_type == RECORD_CORRELATION && record.masks[1][11:8] == 4'hf)
          generation[record.source] = int'(record.words[1][11:8]);
        record.generation = generation[record.source];
      end
      expected[record.key()].push_back(record);
      expected_total++;
    end
    $fclose(file);
  endfunction

  function automatic longint run_budget();
    longint budget;
    longint last_line;
    last_line = cycles;
    foreach (host_ops[index])
    if (host_ops[index].cycle + 1 > last_line) last_line = host_ops[index].cycle + 1;
    budget = (longint'(RESET_LINES) * 2 + longint'(START_LINES) + SETTLE_LINES + last_line) * `DGN_FRAME_CLOCKS;
    foreach (host_ops[index]) begin
      budget += 4 * ACCESS_LIMIT;
      if (host_ops[index].kind == OP_WAIT || host_ops[index].kind == OP_POLL)
        budget += longint'(host_ops[index].count);
      if (host_ops[index].kind == OP_CORE_RESET || host_ops[index].kind == OP_CORE_RESET_READ)
        budget += longint'(host_ops[index].count) + longint'(RESET_SYNC_EDGES);
    end
    budget += quiet_clocks + 64 * FIFO_WORDS + longint'(BURST_PAUSE) + 10000;
    return budget + budget / 4;
  endfunction

  // apb master

  task automatic bus_acquire(input bit host);
    if (host) begin
      host_waiting = 1;
      while (bus_busy) @(posedge core_clk);
      host_waiting = 0;
    end else begin
      while (bus_busy || host_waiting) @(posedge core_clk);
    end
    bus_busy = 1;
  endtask

  // Every apb signal changes on the falling edge and the design samples on the
  // rising one, so no drive races a sampling edge in either simulator.
  task automatic run_apb_driver();
    int clocks;
    forever begin
      @(negedge core_clk);
      if (!request_valid) begin
        s_apb_psel = 1'b0;
        s_apb_penable = 1'b0;
        continue;
      end

      // setup phase, on the release of core_rst_n for an access at the end of a reset
      if (request_release) core_rst_n = 1'b1;
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = request_write;
      s_apb_paddr = request_address;
      s_apb_pwdata = request_write ? request_data : next_random(random_bus);
      s_apb_pstrb = request_write ? request_strobe : 4'h0;
      s_apb_pprot = 3'(next_random(random_bus));
      @(negedge core_clk);
      s_apb_penable = 1'b1;

      // access phase, completed on the rising edge that sees pready
      @(posedge core_clk);
      clocks = 2;
      while (s_apb_pready !== 1'b1 && clocks < ACCESS_LIMIT) begin
        clocks++;
        @(posedge core_clk);
      end

      // the core is in reset up to the edge that releases its synchronizer
      if (request_release && s_apb_pready === 1'b1 && clocks <= RESET_SYNC_EDGES)
        fail($sformatf(
             "%s of %03h completed on core clock edge %0d after the reset pin rose",
             request_write ? "write" : "read",
             request_address,
             clocks
             ));
      if (s_apb_pready !== 1'b1) begin
        setup_error($sformatf(
                    "%s of %03h took more than %0d core clocks",
                    request_write ? "write" : "read",
                    request_address,
                    ACCESS_LIMIT
                    ));
        response_data  = 'x;
        response_error = 1'bx;
      end else begin
        response_data  = s_apb_prdata;
        response_error = s_apb_pslverr;
      end
      accesses++;
      response_clocks = clocks;
      request_release = 1'b0;
      request_valid = 1'b0;
      request_done  = 1'b1;
    end
  endtask

  task automatic apb_access(input bit host, input bit write, input logic [11:0] address,
                            input logic [31:0] data, input logic [3:0] strobe,
                            output logic [31:0] read_data, output logic error);
    request_write = write;
    request_address = address;
    request_data = data;
    request_strobe = strobe;
    request_done = 1'b0;
    request_valid = 1'b1;
    wait (request_done);
    read_data = response_data;
    error = response_error;
    if (host && response_clocks > host_limit)
      fail($sformatf(
           "host %s of %03h took %0d core clocks, more than the %0d of LIMIT",
           write ? "write" : "read",
           address,
           response_clocks,
           host_limit
           ));
    repeat (random_below(random_bus, 4)) @(posedge core_clk);
  endtask

  task automatic bus_read(input bit host, input logic [11:0] address, output logic [31:0] read_data,
                          output logic error);
    bus_acquire(host);
    apb_access(host, 1'b0, address, '0, 4'h0, read_data, error);
    bus_busy = 0;
  endtask

  task automatic bus_write(input bit host, input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe, output logic error);
    logic [31:0] unused;
    bus_acquire(host);
    apb_access(host, 1'b1, address, data, strobe, unused, error);
    bus_busy = 0;
  endtask

  // records

  // A correlation or symbol record of a channel must not pass a status record of another
  // generation in either direction. Records of one generation may come in any order
  // across types, and observables records come from their own source.
  function automatic void check_channel_order(input dgn_record got, input dgn_record matched);
    int    channel;
    int    slot;
    string text;
    channel = int'(got.source);
    if (channel >= CHANNEL_SOURCES || matched.generation < 0) return;
    text = $sformatf("%s record of expect.txt line %0d (generation %0d)", got.header_text(),
                     matched.line, matched.generation);
    if (got.record_type == RECORD_STATUS) begin
      for (int kind = 0; kind < 2; kind++) begin
        slot = 2 * channel + kind;
        for (int index = seen_data[slot].size() - 1; index >= 0; index--) begin
          if (seen_data[slot][index].line < int'(matched.line)) break;
          if (seen_data[slot][index].generation != matched.generation)
            fail($sformatf(
                 "%s arrived after the record of expect.txt line %0d (generation %0d)",
                 text,
                 seen_data[slot][index].line,
                 seen_data[slot][index].generation
                 ));
        end
      end
      seen_status[channel].push_back('{line: int'(matched.line), generation: matched.generation});
    end else if (got.record_type == RECORD_CORRELATION || got.record_type == RECORD_SYMBOL) begin
      for (int index = seen_status[channel].size() - 1; index >= 0; index--) begin
        if (seen_status[channel][index].line < int'(matched.line)) break;
        if (seen_status[channel][index].generation != matched.generation)
          fail($sformatf(
               "%s arrived after the status record of expect.txt line %0d (generation %0d)",
               text,
               seen_status[channel][index].line,
               seen_status[channel][index].generation
               ));
      end
      slot = 2 * channel + (got.record_type == RECORD_SYMBOL ? 1 : 0);
      seen_data[slot].push_back('{line: int'(matched.line), generation: matched.generation});
    end
  endfunction

  // alternative records

  function automatic bit undecided(input dgn_record record);
    return record.group >= 0 && !branch_taken.exists(record.group);
  endfunction

  // the first record of a queue that the given branch of a group leaves in it
  function automatic int branch_head(input int key, input int group, input int branch);
    for (int index = 0; index < expected[key].size(); index++) begin
      if (expected[key][index].group != group || expected[key][index].branch == branch)
        return index;
    end
    return -1;
  endfunction

  function automatic void take_branch(input int group, input int branch, input string where);
    branch_taken[group] = branch;
    $display("dgn_tb: group %0d takes branch %s at %s", group, branch ? "B" : "A", where);
    for (int key = 0; key < KEYS; key++) begin
      for (int index = expected[key].size() - 1; index >= 0; index--) begin
        if (expected[key][index].group == group && expected[key][index].branch != branch)
          expected[key].delete(index);
      end
    end
  endfunction

  // A record whose queue starts in an open group is compared with the first record of
  // each branch. Matching one decides the group. Matching two records of the group takes
  // both and keeps it open. Returns 1 when the record has been scored here.
  function automatic bit follow_branches(input int key, input dgn_record got);
    int group;
    int other;
    int head [2];
    bit match[2];
    group = expected[key][0].group;
    for (int branch = 0; branch < 2; branch++) begin
      head[branch]  = branch_head(key, group, branch);
      match[branch] = head[branch] >= 0 && got.compare(expected[key][head[branch]]) == "";
    end
    other = head[0] == 0 ? head[1] : head[0];
    if (match[0] && match[1] && other >= 0 && expected[key][other].group == group) begin
      check_channel_order(got, expected[key][0]);
      expected[key].delete(other);
      void'(expected[key].pop_front());
      return 1;
    end
    if (match[0] || match[1]) begin
      take_branch(group, (match[0] && match[1]) ? expected[key][0].branch : int'(match[1]),
                  $sformatf("record %0d", received_total));
      return 0;
    end
    fail($sformatf(
         "record %0d (sequence %0d) matches neither branch of group %0d",
         received_total,
         got.sequence_number,
         group
         ));
    $display("dgn_tb:   got      %s:%s", got.header_text(), got.words_text());
    for (int branch = 0; branch < 2; branch++) begin
      if (head[branch] >= 0)
        $display("dgn_tb:   branch %s, expect.txt line %0d: %s", branch ? "B" : "A",
                 expected[key][head[branch]].line, got.compare(expected[key][head[branch]]));
    end
    void'(expected[key].pop_front());
    return 1;
  endfunction

  // a group still open at the end takes the branch with fewer records left
  function automatic void settle_branches();
    int group;
    int left[2];
    forever begin
      group = -1;
      left  = '{0, 0};
      for (int key = 0; key < KEYS; key++) begin
        for (int index = 0; index < expected[key].size(); index++) begin
          if (undecided(expected[key][index]) && group < 0) group = expected[key][index].group;
          if (undecided(expected[key][index]) && expected[key][index].group == group)
            left[expected[key][index].branch]++;
        end
      end
      if (group < 0) break;
      take_branch(group, int'(left[1] < left[0]), "the end of the run");
    end
  endfunction

  function automatic void score(input dgn_record got);
    int    key;
    int    match;
    string difference;
    key = got.key();
    received_total++;
    if (!allow_drops) begin
      forever begin
        while (expected[key].size() != 0 && expected[key][0].optional &&
               got.compare(expected[key][0]) != "") void'(expected[key].pop_front());
        if (expected[key].size() == 0 || !undecided(expected[key][0])) break;
        if (follow_branches(key, got)) return;
      end
    end
    if (expected[key].size() == 0) begin
      fail($sformatf(
           "unexpected record %0d (sequence %0d, %s):%s",
           received_total,
           got.sequence_number,
           got.header_text(),
           got.words_text()
           ));
      return;
    end
    if (!allow_drops) begin
      difference = got.compare(expected[key][0]);
      check_channel_order(got, expected[key][0]);
      if (difference != "") begin
        fail($sformatf(
             "record %0d (sequence %0d) against expect.txt line %0d: %s",
             received_total,
             got.sequence_number,
             expected[key][0].line,
             difference
             ));
        $display("dgn_tb:   got      %s:%s", got.header_text(), got.words_text());
        $display("dgn_tb:   expected %s:%s", expected[key][0].header_text(),
                 expected[key][0].words_text());
      end
      void'(expected[key].pop_front());
      return;
    end
    forever begin
      match = -1;
      for (int index = 0; index < expected[key].size(); index++) begin
        if (match < 0 && got.compare(expected[key][index]) == "") match = index;
      end
      if (match < 0 || !undecided(expected[key][match])) break;
      take_branch(expected[key][match].group, expected[key][match].branch,
                  $sformatf("record %0d", received_total));
    end
    if (match < 0) begin
      fail($sformatf(
           "record %0d (sequence %0d) matches no remaining expected record of %s:%s",
           received_total,
           got.sequence_number,
           got.header_text(),
           got.words_text()
           ));
      $display("dgn_tb:   next expected, line %0d: %s", expected[key][0].line, got.compare(
               expected[key][0]));
      return;
    end
    check_channel_order(got, expected[key][match]);
    for (int index = 0; index < match; index++) begin
      if (expected[key][index].optional) optional_missing++;
      else missing_total++;
    end
    repeat (match + 1) void'(expected[key].pop_front());
  endfunction

  function automatic void take_word(input logic [31:0] word);
    if (partial == null) begin
      partial = new;
      partial.record_type = 32'(word[`DGN_RECORD_TYPE]);
      partial.source = 32'(word[`DGN_RECORD_SOURCE]);
      partial.length = 32'(word[`DGN_RECORD_LENGTH]);
      partial.sequence_number = 32'(word[`DGN_RECORD_SEQUENCE]);
      partial_start = core_clocks;
      if (word[`DGN_RECORD_SEQUENCE] != next_sequence)
        fail($sformatf(
             "record header %08h has sequence %0d, expected %0d",
             word,
             word[`DGN_RECORD_SEQUENCE],
             next_sequence
             ));
      next_sequence = word[`DGN_RECORD_SEQUENCE] + 16'd1;
    end else begin
      partial.words.push_back(word);
      partial.masks.push_back(FULL_MASK);
    end
    if (partial.words.size() == partial.length) begin
      score(partial);
      partial = null;
    end
  endfunction

  // fifo reader

  function automatic bit reader_active();
    return !reader_stop && (reader_enabled || reader_forced);
  endfunction

  task automatic run_reader();
    logic [31:0] level;
    logic [31:0] word;
    logic        error;
    int          burst;
    int          epoch;
    forever begin
      if (!started || !reader_active()) begin
        reader_idle = 1;
        @(posedge core_clk);
        continue;
      end
      reader_idle = 0;
      epoch = reset_count;
      bus_read(1'b0, `DGN_REG_FIFO_LEVEL, level, error);
      if (error !== 1'b0) begin
        fail("FIFO_LEVEL read returned PSLVERR");
        continue;
      end
      if (level > FIFO_WORDS) fail($sformatf("FIFO_LEVEL read %0d", level));
      if (level != 0) last_activity = core_clocks;
      if (partial != null && epoch == reset_count &&
          core_clocks - partial_start > longint'(partial.length) + LEVEL_SLACK &&
          level < partial.length - partial.words.size())
        fail($sformatf(
             "%0d words of a %s record were not readable %0d clocks after its header",
             partial.length - partial.words.size(),
             partial.header_text(),
             core_clocks - partial_start
             ));
      if (level == 0) begin
        repeat (random_below(random_reader, POLL_PAUSE)) @(posedge core_clk);
        continue;
      end

      burst = int'(level);
      if (reader_mode == "bursty" && !reader_forced)
        burst = 1 + int'(random_below(random_reader, level));
      for (int index = 0; index < burst && reader_active() && epoch == reset_count; index++) begin
        bus_read(1'b0, `DGN_REG_FIFO_DATA, word, error);
        if (epoch != reset_count) break;
        if (error !== 1'b0) begin
          fail($sformatf("FIFO_DATA read returned PSLVERR after FIFO_LEVEL read %0d", level));
          break;
        end
        last_activity = core_clocks;
        take_word(word);
      end
      if (reader_mode == "bursty" && !reader_forced)
        repeat (random_below(random_reader, BURST_PAUSE)) @(posedge core_clk);
    end
  endtask

  // host operations

  task automatic core_reset(input int clocks);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    repeat (clocks > 0 ? clocks : 1) @(negedge core_clk);
    core_rst_n = 1'b1;
    repeat (RESET_SYNC_EDGES) @(posedge core_clk);
    restart_records();
  endtask

  // The driver releases the pin on the falling edge that starts the setup phase, so
  // the first rising edge after the release already sees the access.
  task automatic core_reset_read(input int clocks, input logic [11:0] address,
                                 output logic [31:0] read_data, output logic error);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    repeat (clocks > 1 ? clocks - 1 : 0) @(negedge core_clk);
    restart_records();
    request_release = 1'b1;
    apb_access(1'b1, 1'b0, address, '0, 4'h0, read_data, error);
  endtask

  // the reset empties the output fifo and restarts the sequence numbers
  function automatic void restart_records();
    reset_count++;
    if (partial != null) reset_lost++;
    partial = null;
    next_sequence = 0;
    for (int channel = 0; channel < CHANNEL_SOURCES; channel++) seen_status[channel].delete();
    for (int slot = 0; slot < 2 * CHANNEL_SOURCES; slot++) seen_data[slot].delete();
  endfunction

  function automatic void check_read(input host_op_t op, input string what,
                                      input logic [31:0] data, input logic error);
    if (error !== 1'b0) fail($sformatf("%s gave PSLVERR %b", what, error));
    else if (((data ^ op.data) & op.mask) != 0)
      fail($sformatf("%s gave %08h, expected %08h under mask %08h", what, data,
                     op.data & op.mask, op.mask));
  endfunction

  task automatic run_host();
    logic  [31:0] data;
    logic         error;
    string        where;
    foreach (host_ops[index]) begin
      host_op_t op;
      op = host_ops[index];
      while (lines_driven <= op.cycle) @(posedge core_clk);
      where = $sformatf("host.txt line %0d", op.line);
      case (op.kind)
        OP_WRITE, OP_WRITE_ERROR: begin
          bus_write(1'b1, op.address, op.data, op.strobe, error);
          if (error !== (op.kind == OP_WRITE_ERROR))
            fail($sformatf("%s: write %03h %08h gave PSLVERR %b", where, op.address, op.data, error
                 ));
        end
        OP_READ: begin
          bus_read(1'b1, op.address, data, error);
          check_read(op, $sformatf("%s: read %03h", where, op.address), data, error);
        end
        OP_READ_ERROR: begin
          bus_read(1'b1, op.address, data, error);
          if (error !== 1'b1 || data !== '0)
            fail($sformatf(
                 "%s: read %03h gave %08h with PSLVERR %b, expected an error and zero",
                 where,
                 op.address,
                 data,
                 error
                 ));
        end
        OP_CORE_RESET: begin
          bus_acquire(1'b1);
          core_reset(op.count);
          bus_busy = 0;
        end
        OP_CORE_RESET_READ: begin
          bus_acquire(1'b1);
          core_reset_read(op.count, op.address, data, error);
          bus_busy = 0;
          check_read(op, $sformatf("%s: read %03h at the reset release", where, op.address),
                     data, error);
        end
        OP_POLL: begin
          // reads until the value shows, each read starting within the given clocks
          longint start;
          start = core_clocks;
          forever begin
            bus_read(1'b1, op.address, data, error);
            if (error !== 1'b0) begin
              fail($sformatf("%s: poll of %03h gave PSLVERR %b", where, op.address, error));
              break;
            end
            if (((data ^ op.data) & op.mask) == 0) break;
            if (core_clocks - start >= longint'(op.count)) begin
              fail($sformatf(
                   "%s: %03h read %08h after %0d core clocks, expected %08h under mask %08h",
                   where,
                   op.address,
                   data,
                   core_clocks - start,
                   op.data & op.mask,
                   op.mask
                   ));
              break;
            end
          end
        end
        OP_LIMIT: host_limit = op.count;
        OP_READER: reader_enabled = op.count != 0;
        default: repeat (op.count) @(posedge core_clk);
      endcase
    end
    host_done = 1;
  endtask

  // sample stream

  task automatic run_stream(input string path);
    int          file;
    int          status;
    logic [31:0] value;
    file = $fopen(path, "r");
    if (file == 0) setup_error($sformatf("cannot open %s", path));
    forever begin
      @(negedge fe_clk);
      value = '0;
      if (lines_driven < cycles) begin
        status = $fscanf(file, "%h", value);
        if (status != 1)
          setup_error($sformatf(
                      "stream.hex ends after %0d lines, case.cfg gives %0d", lines_driven, cycles));
        if (value > 32'h7ff)
          setup_error($sformatf("stream.hex line %0d holds %0h", lines_driven + 1, value));
      end
      s_sample_valid = value[8];
      tic_in = value[9];
      fe_rst_n = !value[10];
      s_sample_i = value[7:4];
      s_sample_q = value[3:0];
      lines_driven++;
      started = 1;
    end
  endtask

  // end of run

  task automatic drain_and_check();
    logic   [31:0] drops;
    logic          error;
    longint        remaining;
    while (!host_done || lines_driven < cycles + SETTLE_LINES) @(posedge core_clk);

    reader_forced = 1;
    last_activity = core_clocks;
    while (core_clocks - last_activity < quiet_clocks || partial != null) @(posedge core_clk);
    reader_stop = 1;
    while (!reader_idle) @(posedge core_clk);

    bus_read(1'b1, `DGN_REG_RECORD_DROPS, drops, error);
    settle_branches();
    remaining = 0;
    for (int key = 0; key < KEYS; key++) begin
      foreach (expected[key][index]) begin
        if (expected[key][index].optional) optional_missing++;
        else remaining++;
      end
    end
    if (error !== 1'b0) fail("RECORD_DROPS read returned PSLVERR");
    else if (allow_drops && (longint'(drops) < missing_total + remaining ||
                             longint'(drops) > missing_total + remaining + optional_missing))
      fail($sformatf(
           "RECORD_DROPS reads %0d, but %0d required and %0d optional records are missing",
           drops,
           missing_total + remaining,
           optional_missing
           ));
    else if (!allow_drops && drops != 0)
      fail($sformatf("RECORD_DROPS reads %0d, expected 0", drops));
    if (!allow_drops && remaining != 0) begin
      fail($sformatf("%0d expected records never arrived", remaining));
      for (int key = 0; key < KEYS; key++)
      if (expected[key].size() != 0 && !expected[key][0].optional)
        $display(
            "dgn_tb:   %0d left of %s, first at expect.txt line %0d",
            expected[key].size(),
            expected[key][0].header_text(),
            expected[key][0].line
        );
    end
    if (reset_lost != 0)
      $display("dgn_tb: %0d partly read records were lost to core resets", reset_lost);
    finish_run();
  endtask

  initial begin
    fe_clk = 1'b0;
    core_clk = 1'b0;
    fe_rst_n = 1'b1;
    core_rst_n = 1'b1;
    s_sample_valid = 1'b0;
    s_sample_i = '0;
    s_sample_q = '0;
    tic_in = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;

    load_settings();
    load_host({case_dir, "/host.txt"});
    load_expected({case_dir, "/expect.txt"});
    if (watchdog_clocks == 0) watchdog_clocks = run_budget();
    reader_enabled = reader_mode != "late";
    $display("dgn_tb: case %s, %0d lines, %0d host operations, %0d records expected, seed %0d",
             case_dir, cycles, host_ops.size(), expected_total, seed);

    fork
      forever #(CORE_HALF) core_clk = ~core_clk;
      begin
        #(fe_phase);
        forever #(FE_HALF) fe_clk = ~fe_clk;
      end
      begin
        #(watchdog_clocks * 2 * CORE_HALF);
        fail($sformatf("watchdog: the run did not end within %0d core clocks", watchdog_clocks));
        finish_run();
      end
      begin
        // the design's flops start random, and memory enables and handshakes
        // hold those values until the first reset edges of both clocks
        $assertoff(0, u_dut);
        #(CORE_HALF / 2);
        repeat (2) @(posedge fe_clk);
        repeat (4) @(posedge core_clk);
        $asserton(0, u_dut);
      end
      begin
        // resets fall after time 0 so that asynchronous resets see an edge
        #(CORE_HALF / 2);
        fe_rst_n   = 1'b0;
        core_rst_n = 1'b0;

        // fe reset ends first so the core never sees it alone
        repeat (RESET_LINES) @(negedge fe_clk);
        fe_rst_n = 1'b1;
        repeat (RESET_LINES) @(negedge fe_clk);
        @(negedge core_clk);
        core_rst_n = 1'b1;
        repeat (START_LINES) @(negedge fe_clk);
        run_stream({case_dir, "/stream.hex"});
      end
      run_apb_driver();
      run_host();
      run_reader();
      drain_and_check();
    join
  end

endmodule
