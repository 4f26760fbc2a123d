`include "dgn_defs.vh"

// testbench variables start from their declared values
/* verilator lint_off PROCASSINIT */

module dgn_loop_tb;

  localparam int JobFields = 30;
  localparam int JobClocks = 4000;
  localparam int CfgClocks = 64;
  localparam int CfgBudget = 48;

  // ops.txt kinds
  localparam int OpWrite = 0;
  localparam int OpRead = 1;
  localparam int OpNominal = 2;
  localparam int OpJob = 3;
  localparam int OpIdle = 4;
  localparam int OpMove = 5;

  // fields of a job line
  localparam int FieldType = 0;
  localparam int FieldChannel = 1;
  localparam int FieldGeneration = 2;
  localparam int FieldFlags = 3;
  localparam int FieldPeriod = 4;
  localparam int FieldSums = 5;
  localparam int FieldHalf = 17;
  localparam int FieldInitCarrier = 21;
  localparam int FieldInitCode = 22;
  localparam int FieldOutputs = 23;
  localparam int FieldCarrier = 24;
  localparam int FieldCode = 25;
  localparam int FieldLock = 26;
  localparam int FieldLockChange = 27;
  localparam int FieldCn0 = 28;
  localparam int FieldChecks = 29;

  // compare mask of a job line
  localparam int CheckRates = 0;
  localparam int CheckLock = 1;
  localparam int CheckCn0 = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`DGN_RATE_W-1:0] code_nominal = 32'h4000_0000;
  logic [`DGN_CHANNELS*`DGN_GEN_W-1:0] channel_generation = '0;

  logic s_cfg_valid = 1'b0;
  logic s_cfg_write = 1'b0;
  logic [`DGN_ADDR_W-1:0] s_cfg_addr = '0;
  logic [`DGN_DATA_W-1:0] s_cfg_wdata = '0;
  logic s_cfg_ack;
  logic s_cfg_error;
  logic [`DGN_DATA_W-1:0] s_cfg_rdata;

  logic s_job_valid = 1'b0;
  logic s_job_ready;
  logic [`DGN_WORD_W-1:0] s_job_data = '0;
  logic s_job_last = 1'b0;

  logic [`DGN_LANES-1:0] m_rate_valid;
  logic [`DGN_LANES-1:0] m_rate_ready = '0;
  logic [`DGN_SLOT_W-1:0] m_rate_slot;
  logic [`DGN_GEN_W-1:0] m_rate_generation;
  logic [`DGN_RATE_W-1:0] m_rate_carrier;
  logic [`DGN_RATE_W-1:0] m_rate_code;
  logic [`DGN_PERIOD_LOW_W-1:0] m_rate_period;

  logic m_result_valid;
  logic m_result_ready = 1'b0;
  logic [`DGN_CHANNEL_W-1:0] m_result_channel;
  logic [`DGN_GEN_W-1:0] m_result_generation;
  logic [`DGN_RATE_W-1:0] m_result_carrier_rate;
  logic [`DGN_RATE_W-1:0] m_result_code_rate;
  logic [`DGN_PERIOD_LOW_W-1:0] m_result_period;
  logic m_result_lock;
  logic m_result_lock_change;
  logic [`DGN_CN0_W-1:0] m_result_cn0;

  always #1 clk = ~clk;

  dgn_loop_proc dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .code_nominal         (code_nominal),
      .channel_generation   (channel_generation),
      .command_held         (1'b0),
      .command_channel      ('0),
      .s_cfg_valid          (s_cfg_valid),
      .s_cfg_write          (s_cfg_write),
      .s_cfg_addr           (s_cfg_addr),
      .s_cfg_wdata          (s_cfg_wdata),
      .s_cfg_ack            (s_cfg_ack),
      .s_cfg_error          (s_cfg_error),
      .s_cfg_rdata          (s_cfg_rdata),
      .s_job_valid          (s_job_valid),
      .s_job_ready          (s_job_ready),
      .s_job_data           (s_job_data),
      .s_job_last           (s_job_last),
      .m_rate_valid         (m_rate_valid),
      .m_rate_ready         (m_rate_ready),
      .m_rate_slot          (m_rate_slot),
      .m_rate_generation    (m_rate_generation),
      .m_rate_carrier       (m_rate_carrier),
      .m_rate_code          (m_rate_code),
      .m_rate_period        (m_rate_period),
      .m_result_valid       (m_result_valid),
      .m_result_ready       (m_result_ready),
      .m_result_channel     (m_result_channel),
      .m_result_generation  (m_result_generation),
      .m_result_carrier_rate(m_result_carrier_rate),
      .m_result_code_rate   (m_result_code_rate),
      .m_result_period      (m_result_period),
      .m_result_lock        (m_result_lock),
      .m_result_lock_change (m_result_lock_change),
      .m_result_cn0         (m_result_cn0),
      .commit_valid         (),
      .commit_channel       ()
  );

  int errors = 0;
  int checks = 0;
  int jobs = 0;
  int line_number = 0;
  int ready_percent = 100;
  int shown_errors = 20;
  longint unsigned cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= shown_errors) $display("loop: line %0d: %s", line_number, message);
  endtask

  // every field is compared at 64 bits
  /* verilator lint_off WIDTHEXPAND */
  task automatic compare(input string name, input longint unsigned actual,
                         input longint unsigned expected);
    checks++;
    if (actual != expected) fail($sformatf("%s is %0h, expected %0h", name, actual, expected));
  endtask

  // random backpressure on both output ports
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int lane = 0; lane < `DGN_LANES; lane++)
    m_rate_ready[lane] <= $urandom_range(99) < ready_percent;
    m_result_ready <= $urandom_range(99) < ready_percent;
  end

  // output monitor
  int rate_fires = 0;
  int result_fires = 0;
  longint unsigned rate_cycle = 0;
  longint unsigned result_cycle = 0;
  bit job_open = 1'b0;
  logic [`DGN_CHANNEL_W-1:0] rate_channel_seen;
  logic [`DGN_GEN_W-1:0] rate_generation_seen;
  logic [`DGN_RATE_W-1:0] rate_carrier_seen;
  logic [`DGN_RATE_W-1:0] rate_code_seen;
  logic [`DGN_PERIOD_LOW_W-1:0] rate_period_seen;
  logic [`DGN_CHANNEL_W-1:0] result_channel_seen;
  logic [`DGN_GEN_W-1:0] result_generation_seen;
  logic [`DGN_RATE_W-1:0] result_carrier_seen;
  logic [`DGN_RATE_W-1:0] result_code_seen;
  logic [`DGN_PERIOD_LOW_W-1:0] result_period_seen;
  logic result_lock_seen;
  logic result_lock_change_seen;
  logic [`DGN_CN0_W-1:0] result_cn0_seen;
  logic [127:0] rate_held;
  logic [127:0] result_held;
  bit rate_stalled = 1'b0;
  bit result_stalled = 1'b0;

  wire rate_any = |m_rate_valid;
  wire rate_fire = |(m_rate_valid & m_rate_ready);
  wire rate_lane = m_rate_valid[1];
  wire [`DGN_CHANNEL_W-1:0] m_rate_channel = {rate_lane, m_rate_slot};
  wire [127:0] rate_payload = {
    38'd0,
    m_rate_valid,
    m_rate_channel,
    m_rate_generation,
    m_rate_carrier,
    m_rate_code,
    m_rate_period
  };
  wire [127:0] result_payload = {
    22'd0,
    m_result_channel,
    m_result_generation,
    m_result_carrier_rate,
    m_result_code_rate,
    m_result_period,
    m_result_lock,
    m_result_lock_change,
    m_result_cn0
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (rate_stalled && (!rate_any || rate_payload != rate_held))
        fail("rate write changed while stalled");
      if ($countones(m_rate_valid) > 1) fail("rate write to two lanes");
      if (result_stalled && (!m_result_valid || result_payload != result_held))
        fail("result changed while stalled");
      rate_stalled <= rate_any && !rate_fire;
      result_stalled <= m_result_valid && !m_result_ready;
      rate_held <= rate_payload;
      result_held <= result_payload;

      if (rate_fire) begin
        if (!job_open) fail("rate write without a job");
        rate_fires <= rate_fires + 1;
        rate_cycle <= cycle;
        rate_channel_seen <= m_rate_channel;
        rate_generation_seen <= m_rate_generation;
        rate_carrier_seen <= m_rate_carrier;
        rate_code_seen <= m_rate_code;
        rate_period_seen <= m_rate_period;
      end
      if (m_result_valid && m_result_ready) begin
        if (!job_open) fail("result without a job");
        result_fires <= result_fires + 1;
        result_cycle <= cycle;
        result_channel_seen <= m_result_channel;
        result_generation_seen <= m_result_generation;
        result_carrier_seen <= m_result_carrier_rate;
        result_code_seen <= m_result_code_rate;
        result_period_seen <= m_result_period;
        result_lock_seen <= m_result_lock;
        result_lock_change_seen <= m_result_lock_change;
        result_cn0_seen <= m_result_cn0;
      end
    end
  end

  // configuration access
  task automatic cfg_access(input bit write, input logic [31:0] addr, input logic [31:0] data,
                            input bit error_expected);
    int clocks = 0;
    @(negedge clk);
    s_cfg_valid = 1'b1;
    s_cfg_write = write;
    s_cfg_addr  = addr[`DGN_ADDR_W-1:0];
    s_cfg_wdata = write ? data : $urandom;
    forever begin
      @(posedge clk);
      clocks++;
      if (s_cfg_ack) break;
      if (clocks > CfgClocks) begin
        fail($sformatf("no answer to the access at %03h", addr));
        break;
      end
    end
    compare("access error", s_cfg_error, error_expected);
    if (!write && !error_expected) compare($sformatf("read of %03h", addr), s_cfg_rdata, data);
    @(negedge clk);
    s_cfg_valid = 1'b0;
  endtask

  // An access to one of the job's channel registers while the job runs, answered within the
  // configuration bus's limit. A read's value is not known here, so only its timing and status
  // are checked. A write goes to a staged aiding register with the value it already holds, as
  // the last write of the case left it, so the reference is not changed by it.
  int busy_reads = 0;
  int busy_writes = 0;
  logic [`DGN_DATA_W-1:0] staged[logic [`DGN_ADDR_W-1:0]];

  task automatic busy_access(input logic [`DGN_CHANNEL_W-1:0] channel);
    int clocks = 0;
    bit write = $urandom_range(1);
    logic [6:0] offset;
    if (write) offset = $urandom_range(1) ? `DGN_CH_CARRIER_AIDING : `DGN_CH_CODE_AIDING;
    else do offset = 7'h40 + 7'(4 * $urandom_range(15)); while (offset == `DGN_CH_AIDING_COMMIT);
    @(negedge clk);
    s_cfg_valid = 1'b1;
    s_cfg_write = write;
    s_cfg_addr  = `DGN_CHANNEL_BASE + {1'b0, channel, offset};
    s_cfg_wdata = staged.exists(s_cfg_addr) ? staged[s_cfg_addr] : '0;
    forever begin
      @(posedge clk);
      clocks++;
      if (s_cfg_ack) break;
      if (clocks >= CfgBudget) begin
        fail($sformatf("access at %03h during a job not answered in time", s_cfg_addr));
        break;
      end
    end
    compare("access error during a job", s_cfg_error, 0);
    if (write) busy_writes++;
    else busy_reads++;
    @(negedge clk);
    s_cfg_valid = 1'b0;
  endtask

  // longest job of each type without the clocks its outputs were held back
  int longest[8] = '{default: 0};

  // The channel's generation as the sequencer holds it. INIT, STOP and RESUME set it as they
  // are sent, and a move line sets it a given number of clocks into the next job.
  bit move_armed = 1'b0;
  int move_clocks = 0;
  logic [`DGN_CHANNEL_W-1:0] move_channel;
  logic [`DGN_GEN_W-1:0] move_generation;
  int moves = 0;

  task automatic set_generation(input logic [`DGN_CHANNEL_W-1:0] channel,
                                input logic [`DGN_GEN_W-1:0] generation);
    channel_generation[channel*`DGN_GEN_W+:`DGN_GEN_W] = generation;
  endtask

  task automatic run_job(input logic [31:0] field[JobFields]);
    int clocks = 0;
    int held = 0;
    int count;
    int sent = 0;
    logic [`DGN_WORD_W-1:0] words[`DGN_JOB_FLL_WORDS];
    logic [`DGN_JOB_TYPE_W-1:0] job_type;

    // header and payload words
    job_type = field[FieldType][`DGN_JOB_TYPE_W-1:0];
    words[0] = '0;
    words[0][`DGN_JOB_HDR_TYPE] = job_type;
    words[0][`DGN_JOB_HDR_CHANNEL] = field[FieldChannel][`DGN_CHANNEL_W-1:0];
    words[0][`DGN_JOB_HDR_GENERATION] = field[FieldGeneration][`DGN_GEN_W-1:0];
    words[0][`DGN_JOB_HDR_FLAGS] = field[FieldFlags][`DGN_JOB_FLAGS_W-1:0];
    words[0][`DGN_JOB_HDR_PERIOD] = field[FieldPeriod][`DGN_PERIOD_LOW_W-1:0];
    for (int k = 0; k < `DGN_SUMS; k++) words[1+k] = field[FieldSums+k];
    for (int k = 0; k < 4; k++) words[1+`DGN_SUMS+k] = field[FieldHalf+k];
    case (job_type)
      `DGN_JOB_TRACK, `DGN_JOB_COSTAS, `DGN_JOB_COAST: count = `DGN_JOB_SUM_WORDS;
      `DGN_JOB_FLL: count = `DGN_JOB_FLL_WORDS;
      `DGN_JOB_INIT: begin
        count = `DGN_JOB_INIT_WORDS;
        words[1] = field[FieldInitCarrier];
        words[2] = field[FieldInitCode];
      end
      default: count = 1;
    endcase

    rate_fires = 0;
    result_fires = 0;
    job_open = 1'b1;

    if (job_type == `DGN_JOB_INIT || job_type == `DGN_JOB_STOP || job_type == `DGN_JOB_RESUME)
      set_generation(field[FieldChannel][`DGN_CHANNEL_W-1:0], field[FieldGeneration][`DGN_GEN_W-1:0]);
    if (move_armed) begin
      move_armed = 1'b0;
      moves++;
      fork
        begin
          repeat (move_clocks) @(negedge clk);
          set_generation(move_channel, move_generation);
        end
      join_none
    end

    // the header waits for ready, then one word a clock while ready stays high
    @(negedge clk);
    while (!s_job_ready) begin
      @(negedge clk);
      clocks++;
      if (clocks > JobClocks) begin
        fail("job never taken");
        break;
      end
    end
    while (sent < count) begin
      bit taken;
      s_job_valid = 1'b1;
      s_job_data = words[sent];
      s_job_last = sent == count - 1;
      taken = s_job_ready;
      @(negedge clk);
      clocks++;
      if (taken) sent++;
      if (clocks > JobClocks) begin
        fail("job words not taken");
        break;
      end
    end
    s_job_valid = 1'b0;
    s_job_last  = 1'b0;
    s_job_data  = $urandom;

    // A job is finished when the processor has nothing left to do. Host reads of the job's
    // channel meet its memory steps on the way and must still be answered in time.
    fork
      begin
        forever begin
          if ((rate_any && !rate_fire) || (m_result_valid && !m_result_ready)) held++;
          if (dut.job_idle) break;
          @(negedge clk);
          clocks++;
          if (clocks > JobClocks) begin
            fail("job did not finish");
            break;
          end
        end
      end
      begin
        int reads = $urandom_range(3);
        for (int k = 0; k < reads; k++) begin
          repeat ($urandom_range(60)) @(negedge clk);
          busy_access(field[FieldChannel][`DGN_CHANNEL_W-1:0]);
        end
      end
    join
    job_open = 1'b0;
    jobs++;
    if (clocks - held > longest[job_type]) longest[job_type] = clocks - held;

    if (field[FieldOutputs] == 0) begin
      compare("rate writes", rate_fires, 0);
      compare("results", result_fires, 0);
      return;
    end
    compare("rate writes", rate_fires, 1);
    compare("results", result_fires, 1);
    if (rate_fires != 1 || result_fires != 1) return;
    checks++;
    if (result_cycle <= rate_cycle) fail("result came before its rate write");
    compare("rate channel", rate_channel_seen, field[FieldChannel]);
    compare("rate generation", rate_generation_seen, field[FieldGeneration]);
    compare("rate period", rate_period_seen, field[FieldPeriod]);
    compare("result channel", result_channel_seen, field[FieldChannel]);
    compare("result generation", result_generation_seen, field[FieldGeneration]);
    compare("result period", result_period_seen, field[FieldPeriod]);
    if (field[FieldChecks][CheckRates]) begin
      compare("carrier rate", rate_carrier_seen, field[FieldCarrier]);
      compare("code rate", rate_code_seen, field[FieldCode]);
      compare("result carrier rate", result_carrier_seen, field[FieldCarrier]);
      compare("result code rate", result_code_seen, field[FieldCode]);
    end
    if (field[FieldChecks][CheckLock]) begin
      compare("lock", result_lock_seen, field[FieldLock]);
      compare("lock change", result_lock_change_seen, field[FieldLockChange]);
    end
    if (field[FieldChecks][CheckCn0]) compare("c/n0", result_cn0_seen, field[FieldCn0]);
  endtask

  /* verilator lint_on WIDTHEXPAND */

  initial begin
    string folder;
    int seed;
    int file;
    int kind;
    int count;
    logic [31:0] field[JobFields];

    if (!$value$plusargs("case=%s", folder)) $fatal(1, "loop: +case=FOLDER is missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("shown_errors=%d", shown_errors));
    void'($urandom(seed));
    file = $fopen({folder, "/ops.txt"}, "r");
    if (file == 0) $fatal(1, "loop: cannot open %s/ops.txt", folder);

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    while ($fscanf(
        file, "%h", kind
    ) == 1) begin
      line_number++;
      if (line_number % 300 == 0) ready_percent = (ready_percent == 100) ? 30 : 100;
      repeat ($urandom_range(2)) @(posedge clk);
      case (kind)
        OpWrite, OpRead: begin
          count = $fscanf(file, "%h %h %h", field[0], field[1], field[2]);
          if (count != 3) $fatal(1, "loop: line %0d is short", line_number);
          cfg_access(kind == OpWrite, field[0], field[1], field[2][0]);
          if (kind == OpWrite && !field[2][0] && (field[0][6:0] == `DGN_CH_CARRIER_AIDING ||
                                                  field[0][6:0] == `DGN_CH_CODE_AIDING))
            staged[field[0][`DGN_ADDR_W-1:0]] = field[1];
        end
        OpNominal: begin
          if ($fscanf(file, "%h", field[0]) != 1) $fatal(1, "loop: line %0d is short", line_number);
          @(negedge clk);
          code_nominal = field[0];
        end
        OpJob: begin
          for (int k = 0; k < JobFields; k++)
          if ($fscanf(file, "%h", field[k]) != 1) $fatal(1, "loop: line %0d is short", line_number);
          run_job(field);
        end
        OpIdle: begin
          if ($fscanf(file, "%h", field[0]) != 1) $fatal(1, "loop: line %0d is short", line_number);
          repeat (field[0]) @(posedge clk);
        end
        OpMove: begin
          count = $fscanf(file, "%h %h %h", field[0], field[1], field[2]);
          if (count != 3) $fatal(1, "loop: line %0d is short", line_number);
          move_armed = 1'b1;
          move_channel = field[0][`DGN_CHANNEL_W-1:0];
          move_generation = field[1][`DGN_GEN_W-1:0];
          move_clocks = field[2];
        end
        default: $fatal(1, "loop: line %0d has kind %0d", line_number, kind);
      endcase
    end
    $fclose(file);
    repeat (10) @(posedge clk);

    if (jobs == 0) fail("no jobs in the case");
    if (moves == 0) fail("no generation moves in the case");
    $display(
        "loop: longest jobs in clocks: TRACK %0d, FLL %0d, COSTAS %0d, coast %0d, INIT %0d, RESUME %0d, STOP %0d",
        longest[`DGN_JOB_TRACK], longest[`DGN_JOB_FLL], longest[`DGN_JOB_COSTAS],
        longest[`DGN_JOB_COAST], longest[`DGN_JOB_INIT], longest[`DGN_JOB_RESUME],
        longest[`DGN_JOB_STOP]);
    $display(
        "loop: %0d lines, %0d jobs, %0d moves, %0d checks, %0d reads and %0d writes during jobs, %0d errors",
        line_number, jobs, moves, checks, busy_reads, busy_writes, errors);
    if (errors == 0) $display("loop: PASS");
    else $error("loop: FAIL");
    $finish;
  end

endmodule
