`include "dgn_defs.vh"

module dgn_gate_reset_tb;

  // clocks in ps, ten core clocks per fe_clk period
  localparam int CORE_HALF = 1222;
  localparam int FE_HALF = CORE_HALF * `DGN_FRAME_CLOCKS;

  localparam int RESET_FE_CLOCKS = 12;
  localparam int RESET_CORE_CLOCKS = RESET_FE_CLOCKS * `DGN_FRAME_CLOCKS;
  localparam int RESET_SETTLE_CLOCKS = 8;
  localparam int RELEASE_CLOCKS = 4;
  localparam int IDLE_CLOCKS = 2000;
  localparam int ACCESS_LIMIT = 64;
  localparam int CHANNEL_STRIDE = 'h80;
  localparam int CHANNEL_BASE = 'h800;

  typedef struct {
    string       name;
    logic [11:0] address;
    logic [31:0] value;
    logic        error;
  } read_check_t;

  logic                     fe_clk = 0;
  logic                     fe_rst_n = 0;
  logic                     core_clk = 0;
  logic                     core_rst_n = 0;
  logic                     s_sample_valid = 0;
  logic [`DGN_SAMPLE_W-1:0] s_sample_i = 0;
  logic [`DGN_SAMPLE_W-1:0] s_sample_q = 0;
  logic                     tic_in = 0;
  logic                     s_apb_psel = 0;
  logic                     s_apb_penable = 0;
  logic                     s_apb_pwrite = 0;
  logic [  `DGN_ADDR_W-1:0] s_apb_paddr = 0;
  logic [  `DGN_DATA_W-1:0] s_apb_pwdata = 0;
  logic [              3:0] s_apb_pstrb = 0;
  logic [              2:0] s_apb_pprot = 0;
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

  always #(CORE_HALF) core_clk = ~core_clk;
  always #(FE_HALF) fe_clk = ~fe_clk;

  int errors = 0;
  int reads = 0;
  int watched = 0;
  bit watching = 0;
  bit in_reset = 1;
  int reset_clocks = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("dgn_gate_reset_tb: error at %0t: %s", $time, text);
  endfunction

  // control outputs, sampled away from the clock edge
  always @(negedge core_clk) begin
    if (in_reset) begin
      reset_clocks++;
      if (reset_clocks > RESET_SETTLE_CLOCKS && s_apb_pready !== 1'b0)
        fail($sformatf("s_apb_pready is %b in the core reset", s_apb_pready));
    end
    if (watching) begin
      watched++;
      if ($isunknown(irq)) fail("irq is unknown");
      if ($isunknown(s_apb_pready)) fail("s_apb_pready is unknown");
      if ($isunknown(s_apb_pslverr)) fail("s_apb_pslverr is unknown");
    end
  end

  task automatic apb_read(input read_check_t check);
    int waited;
    @(negedge core_clk);
    s_apb_psel    = 1;
    s_apb_penable = 0;
    s_apb_pwrite  = 0;
    s_apb_paddr   = check.address;
    s_apb_pstrb   = 0;
    @(negedge core_clk);
    s_apb_penable = 1;
    waited = 0;
    while (s_apb_pready !== 1'b1 && waited < ACCESS_LIMIT) begin
      @(negedge core_clk);
      waited++;
    end
    reads++;
    if (s_apb_pready !== 1'b1) begin
      fail($sformatf("%s read did not complete in %0d clocks", check.name, ACCESS_LIMIT));
    end else begin
      if ($isunknown(s_apb_prdata))
        fail($sformatf("%s reads unknown bits %h", check.name, s_apb_prdata));
      else if (s_apb_prdata !== check.value)
        fail($sformatf("%s reads %h, reset value %h", check.name, s_apb_prdata, check.value));
      if (s_apb_pslverr !== check.error)
        fail($sformatf(
             "%s gives s_apb_pslverr %b, expected %b", check.name, s_apb_pslverr, check.error));
    end
    s_apb_psel    = 0;
    s_apb_penable = 0;
  endtask

  // reset values from the register map of the interface specification
  read_check_t checks[$];

  initial begin
    checks.push_back('{"ID", 12'h000, 32'h4447_4E01, 1'b0});
    checks.push_back('{"CAPABILITY", 12'h004, 32'h0003_0210, 1'b0});
    checks.push_back('{"DATA_TAPS", 12'h010, 32'h18ED_1B00, 1'b0});
    checks.push_back('{"PILOT_TAPS", 12'h014, 32'h18ED_1B00, 1'b0});
    checks.push_back('{"CODE_LENGTH", 12'h018, 32'h1FFE_27F6, 1'b0});
    checks.push_back('{"SEC_DATA", 12'h01C, 32'h0A00_02B0, 1'b0});
    checks.push_back('{"SEC_PILOT", 12'h020, 32'h1407_2B20, 1'b0});
    checks.push_back('{"CODE_NOMINAL", 12'h024, 32'h4000_0000, 1'b0});
    checks.push_back('{"IRQ_STATUS", 12'h040, 32'h0000_0000, 1'b0});
    checks.push_back('{"IRQ_ENABLE", 12'h044, 32'h0000_0000, 1'b0});
    checks.push_back('{"FIFO_THRESHOLD", 12'h048, 32'h0000_0200, 1'b0});
    checks.push_back('{"FIFO_LEVEL", 12'h054, 32'h0000_0000, 1'b0});
    checks.push_back('{"FIFO_DATA", 12'h050, 32'h0000_0000, 1'b1});
    checks.push_back('{"RECORD_DROPS", 12'h058, 32'h0000_0000, 1'b0});
    checks.push_back('{"SAMPLE_DROPS", 12'h05C, 32'h0000_0000, 1'b0});
    checks.push_back('{"DUMP_LOSSES", 12'h060, 32'h0000_0000, 1'b0});
    checks.push_back('{"CAPTURE_THRESHOLD", 12'h224, 32'h0000_0004, 1'b0});
    checks.push_back('{"JOB_STATUS", 12'h238, 32'h0000_0000, 1'b0});
    checks.push_back('{"REACQ_CONFIG", 12'h240, 32'h000A_0102, 1'b0});
    for (int channel = 0; channel < `DGN_CHANNELS; channel += `DGN_CHANNELS - 1) begin
      checks.push_back('{$sformatf("channel %0d CONFIG", channel),
                       12'(CHANNEL_BASE + CHANNEL_STRIDE * channel + 'h04), 32'h0000_0110, 1'b0});
      checks.push_back('{$sformatf("channel %0d CHANNEL_STATUS", channel),
                       12'(CHANNEL_BASE + CHANNEL_STRIDE * channel + 'h30), 32'h0000_0000, 1'b0});
    end

    // both resets together from power-up, then released
    repeat (RESET_CORE_CLOCKS) @(posedge core_clk);
    @(negedge fe_clk);
    fe_rst_n   = 1;
    core_rst_n = 1;
    in_reset   = 0;
    watching   = 1;

    // the core leaves reset on the third edge after the release
    repeat (RELEASE_CLOCKS) @(posedge core_clk);
    foreach (checks[index]) apb_read(checks[index]);
    repeat (IDLE_CLOCKS) @(posedge core_clk);

    if (watched < IDLE_CLOCKS) fail($sformatf("outputs watched for %0d clocks only", watched));
    if (errors == 0) begin
      $display("dgn_gate_reset_tb summary: PASS reads %0d watched_clocks %0d", reads, watched);
      $finish;
    end else begin
      $display("dgn_gate_reset_tb summary: FAIL errors %0d", errors);
      $fatal(1, "dgn_gate_reset_tb: %0d errors", errors);
    end
  end

endmodule
