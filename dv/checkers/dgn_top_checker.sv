`include "dgn_defs.vh"

module dgn_top_checker (
    input logic                     fe_clk,
    input logic                     fe_rst_n,
    input logic                     core_clk,
    input logic                     core_rst_n,
    input logic                     s_sample_valid,
    input logic [`DGN_SAMPLE_W-1:0] s_sample_i,
    input logic [`DGN_SAMPLE_W-1:0] s_sample_q,
    input logic                     tic_in,
    input logic                     s_apb_psel,
    input logic                     s_apb_penable,
    input logic                     s_apb_pwrite,
    input logic [  `DGN_ADDR_W-1:0] s_apb_paddr,
    input logic [  `DGN_DATA_W-1:0] s_apb_pwdata,
    input logic [              3:0] s_apb_pstrb,
    input logic [              2:0] s_apb_pprot,
    input logic [  `DGN_DATA_W-1:0] s_apb_prdata,
    input logic                     s_apb_pready,
    input logic                     s_apb_pslverr,
    input logic                     irq
);

  localparam logic [2:0] ACCESS_NONE = 3'd0;
  localparam logic [2:0] ACCESS_READ = 3'd1;
  localparam logic [2:0] ACCESS_WRITE = 3'd2;
  localparam logic [2:0] ACCESS_BOTH = 3'd3;
  localparam logic [2:0] ACCESS_UNKNOWN = 3'd4;
  localparam int ACCESS_LIMIT = 64;
  localparam int CHANNEL_LIMIT = 48;
  localparam int IRQ_SETTLE = 3;
  localparam logic [`DGN_DATA_W-1:0] FIFO_WORDS = `DGN_OUT_FIFO_DEPTH;

  // register map of the interface specification
  function automatic logic [2:0] access_kind(input logic [`DGN_ADDR_W-1:0] word,
                                             input logic engine_known, input logic engine_built);
    logic [6:0] offset;
    offset = word[6:0];
    if (word >= `DGN_CHANNEL_BASE) begin
      case (offset)
        `DGN_CH_COMMAND, `DGN_CH_RATE_CODE, `DGN_CH_AIDING_COMMIT: return ACCESS_WRITE;
        `DGN_CH_STATUS: return ACCESS_READ;
        default:
        if (offset <= `DGN_CH_RATE_CARRIER ||
            (offset >= `DGN_CH_PULLIN_CONFIG && offset <= `DGN_CH_SYNC_THRESHOLD) ||
            (offset >= `DGN_CH_CARRIER_COEF0 && offset <= `DGN_CH_CODE_AIDING) ||
            (offset >= `DGN_CH_CUSUM_DRIFT && offset <= `DGN_CH_CN0_CONFIG))
          return ACCESS_BOTH;
        else return ACCESS_NONE;
      endcase
    end
    if (word < 12'h100) begin
      case (word)
        `DGN_REG_ID, `DGN_REG_CAPABILITY, `DGN_REG_SAMPLE_POS, `DGN_REG_PERIOD_COUNT,
        `DGN_REG_FIFO_DATA, `DGN_REG_FIFO_LEVEL:
        return ACCESS_READ;
        `DGN_REG_DATA_TAPS, `DGN_REG_PILOT_TAPS, `DGN_REG_CODE_LENGTH, `DGN_REG_SEC_DATA,
        `DGN_REG_SEC_PILOT, `DGN_REG_CODE_NOMINAL, `DGN_REG_IRQ_STATUS, `DGN_REG_IRQ_ENABLE,
        `DGN_REG_FIFO_THRESHOLD, `DGN_REG_RECORD_DROPS, `DGN_REG_SAMPLE_DROPS,
        `DGN_REG_DUMP_LOSSES:
        return ACCESS_BOTH;
        default: return ACCESS_NONE;
      endcase
    end
    if (word < `DGN_REG_JOB_BASE) begin
      if (word == `DGN_REG_BLANK_CONFIG || word == `DGN_REG_BLANK_COUNT ||
          word == `DGN_REG_HIST_WINDOW)
        return ACCESS_BOTH;
      if ((word >= `DGN_REG_HIST_I0 && word <= `DGN_REG_HIST_I0 + 12'h020) ||
          (word >= `DGN_REG_HIST_Q0 && word <= `DGN_REG_HIST_Q0 + 12'h020))
        return ACCESS_READ;
      return ACCESS_NONE;
    end
    if (word < 12'h300) begin
      // the search window exists only in a build with the engine
      if (!engine_known) return ACCESS_UNKNOWN;
      if (!engine_built) return ACCESS_NONE;
      if (word <= `DGN_REG_JOB_BASE + 12'h024) return ACCESS_BOTH;
      if (word == `DGN_REG_REACQ_CONFIG || word == `DGN_REG_REACQ_THRESHOLD) return ACCESS_BOTH;
      if (word == `DGN_REG_JOB_BASE + 12'h030 || word == `DGN_REG_JOB_BASE + 12'h034)
        return ACCESS_WRITE;
      if (word == `DGN_REG_JOB_BASE + 12'h038) return ACCESS_READ;
      return ACCESS_NONE;
    end
    return ACCESS_NONE;
  endfunction

  // reset as the block sees it: out of reset from the third edge after release
  logic [1:0] core_edges;
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) core_edges <= 2'd0;
    else if (core_edges != 2'd3) core_edges <= core_edges + 2'd1;
  end
  wire core_running = core_rst_n && core_edges == 2'd3;

  // State clears on the clock after the reset reaches it, so the outputs are
  // checked from the second edge of a reset on. The initial value keeps a
  // random start from arming the check before the first reset.
  logic [1:0] reset_edges = 2'd0;
  always @(posedge core_clk) begin
    if (core_running) reset_edges <= 2'd0;
    else if (!core_rst_n && reset_edges != 2'd2) reset_edges <= reset_edges + 2'd1;
  end
  wire reset_settled = !core_running && reset_edges == 2'd2;

  // transfer decode
  wire [`DGN_ADDR_W-1:0] word_address = {s_apb_paddr[`DGN_ADDR_W-1:2], 2'b00};
  wire complete = s_apb_psel && s_apb_penable && s_apb_pready;
  wire read_done = complete && !s_apb_pwrite;
  wire read_good = read_done && !s_apb_pslverr;
  wire write_good = complete && s_apb_pwrite && !s_apb_pslverr;
  logic engine_known;
  logic engine_built;
  wire [2:0] kind = access_kind(word_address, engine_known, engine_built);
  wire global_register = word_address < 12'h100 && kind != ACCESS_NONE;
  wire channel_access = s_apb_psel && word_address >= `DGN_CHANNEL_BASE;

  logic [6:0] access_clocks;
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) access_clocks <= '0;
    else if (!s_apb_psel || complete) access_clocks <= '0;
    else if (access_clocks != 7'h7f) access_clocks <= access_clocks + 7'd1;
  end

  // a transfer on the bus while the core is still in reset waits for it
  logic access_from_reset;
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) access_from_reset <= 1'b0;
    else if (!s_apb_psel || complete) access_from_reset <= 1'b0;
    else if (!core_running) access_from_reset <= 1'b1;
  end

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      engine_known <= 1'b0;
      engine_built <= 1'b0;
    end else if (read_good && word_address == `DGN_REG_CAPABILITY) begin
      engine_known <= 1'b1;
      engine_built <= s_apb_prdata[16];
    end
  end

  // interrupt bookkeeping from what the host reads and writes
  wire status_write = write_good && word_address == `DGN_REG_IRQ_STATUS;
  wire enable_write = write_good && word_address == `DGN_REG_IRQ_ENABLE;
  wire status_read = read_good && word_address == `DGN_REG_IRQ_STATUS;
  wire enable_read = read_good && word_address == `DGN_REG_IRQ_ENABLE;

  // a slave may apply a write before its completing cycle, so the interrupt
  // expectations end as soon as a write to either register is on the bus
  wire irq_write_on_bus = s_apb_psel && s_apb_pwrite &&
      (word_address == `DGN_REG_IRQ_STATUS || word_address == `DGN_REG_IRQ_ENABLE);

  logic [`DGN_IRQ_W-1:0] enable_value;
  logic [`DGN_IRQ_W-1:0] status_seen;
  logic irq_expected;
  logic irq_expected_late;
  logic [1:0] irq_history;
  logic irq_seen;
  logic [1:0] irq_settle;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      enable_value <= '0;
      status_seen <= '0;
      irq_expected <= 1'b0;
      irq_expected_late <= 1'b0;
      irq_history <= '0;
      irq_seen <= 1'b0;
      irq_settle <= '0;
    end else if (!core_running) begin
      irq_history <= '0;
      irq_seen <= 1'b0;
    end else if (irq_write_on_bus) begin
      if (enable_write) enable_value <= s_apb_pwdata[`DGN_IRQ_W-1:0];
      if (status_write) status_seen <= status_seen & ~s_apb_pwdata[`DGN_IRQ_W-1:0];
      irq_expected <= 1'b0;
      irq_expected_late <= 1'b0;
      irq_history <= '0;
      irq_seen <= 1'b0;
      irq_settle <= 2'(IRQ_SETTLE);
    end else begin
      irq_expected_late <= irq_expected;
      irq_history <= {irq_history[0], irq && irq_settle == 2'd0};
      if (irq_settle != 2'd0) irq_settle <= irq_settle - 2'd1;
      if (status_read) begin
        irq_expected <= |(s_apb_prdata[`DGN_IRQ_W-1:0] & enable_value);
        status_seen <= s_apb_prdata[`DGN_IRQ_W-1:0];
        irq_seen <= 1'b0;
      end else if (irq_history[1]) begin
        irq_seen <= 1'b1;
      end
    end
  end

  // apb4 protocol
  a_setup_then_access :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ) && $stable(
      s_apb_pprot
  ))
  else $error("apb access phase does not follow its setup phase unchanged");

  a_wait_holds :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable &&
    $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ) && $stable(
      s_apb_pprot
  ))
  else $error("apb transfer changed during a wait state");

  a_enable_ends :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) complete |=> !s_apb_penable)
  else $error("penable stayed high after the transfer completed");

  a_enable_selected :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) s_apb_penable |-> s_apb_psel)
  else $error("penable without psel");

  a_read_strobe :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    s_apb_psel && !s_apb_pwrite |-> s_apb_pstrb == 4'h0)
  else $error("read with pstrb %h", s_apb_pstrb);

  a_request_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {s_apb_psel, s_apb_penable}
  ) && (!s_apb_psel || !$isunknown(
      {s_apb_pwrite, s_apb_paddr, s_apb_pstrb}
  )))
  else $error("apb request has unknown bits");

  a_response_known :
  assert property (@(posedge core_clk) disable iff (!core_running)
    s_apb_psel && s_apb_penable |-> !$isunknown(
      s_apb_pready
  ) && (!s_apb_pready || !$isunknown(
      s_apb_pslverr
  )) && (!s_apb_pready || s_apb_pwrite || !$isunknown(
      s_apb_prdata
  )))
  else $error("apb response has unknown bits");

  a_access_bound :
  assert property (@(posedge core_clk) disable iff (!core_running)
    s_apb_psel |-> access_clocks < 7'(ACCESS_LIMIT))
  else $error("access to %03h takes more than %0d clocks", s_apb_paddr, ACCESS_LIMIT);

  a_channel_bound :
  assert property (@(posedge core_clk) disable iff (!core_running)
    channel_access |-> access_clocks < 7'(CHANNEL_LIMIT))
  else $error("access to channel register %03h takes more than %0d clocks", s_apb_paddr,
              CHANNEL_LIMIT);

  a_global_two_cycles :
  assert property (@(posedge core_clk) disable iff (!core_running)
    s_apb_psel && s_apb_penable && global_register && !access_from_reset |-> s_apb_pready)
  else $error("access to global register %03h has a wait state", s_apb_paddr);

  // reset
  a_ready_low_in_reset :
  assert property (@(posedge core_clk) reset_settled |-> !s_apb_pready)
  else $error("pready high while the core is in reset");

  a_irq_low_in_reset :
  assert property (@(posedge core_clk) reset_settled |-> !irq)
  else $error("irq high while the core is in reset");

  // error responses
  a_strobe_error :
  assert property (@(posedge core_clk) disable iff (!core_running)
    complete && s_apb_pwrite && s_apb_pstrb != 4'hf |-> s_apb_pslverr)
  else $error("write to %03h with pstrb %h completed without error", s_apb_paddr, s_apb_pstrb);

  a_unmapped_error :
  assert property (@(posedge core_clk) disable iff (!core_running)
    complete && kind == ACCESS_NONE |-> s_apb_pslverr)
  else $error("access to unmapped %03h completed without error", s_apb_paddr);

  a_read_only_error :
  assert property (@(posedge core_clk) disable iff (!core_running)
    complete && s_apb_pwrite && kind == ACCESS_READ |-> s_apb_pslverr)
  else $error("write to read-only %03h completed without error", s_apb_paddr);

  a_write_only_error :
  assert property (@(posedge core_clk) disable iff (!core_running)
    read_done && kind == ACCESS_WRITE |-> s_apb_pslverr)
  else $error("read of write-only %03h completed without error", s_apb_paddr);

  a_read_good :
  assert property (@(posedge core_clk) disable iff (!core_running)
    read_done && (kind == ACCESS_READ || kind == ACCESS_BOTH) &&
    word_address != `DGN_REG_FIFO_DATA |-> !s_apb_pslverr)
  else $error("read of %03h returned an error", s_apb_paddr);

  a_empty_read_zero :
  assert property (@(posedge core_clk) disable iff (!core_running)
    read_done && s_apb_pslverr && word_address == `DGN_REG_FIFO_DATA |-> s_apb_prdata == '0)
  else $error("empty FIFO_DATA read returned %08h", s_apb_prdata);

  // fixed values and reserved bits
  a_id :
  assert property (@(posedge core_clk) disable iff (!core_running)
    read_done && word_address == `DGN_REG_ID |-> s_apb_prdata == `DGN_ID_VALUE)
  else $error("ID reads %08h", s_apb_prdata);

  a_capability :
  assert property (@(posedge core_clk) disable iff (!core_running)
    read_done && word_address == `DGN_REG_CAPABILITY |->
    s_apb_prdata[7:0] == 8'(`DGN_CHANNELS) && s_apb_prdata[11:8] == 4'(`DGN_LANES) &&
    s_apb_prdata[15:12] == 4'h0 && s_apb_prdata[31:18] == '0 &&
    s_apb_prdata[17] == s_apb_prdata[16])
  else $error("CAPABILITY reads %08h", s_apb_prdata);

  a_level_range :
  assert property (@(posedge core_clk) disable iff (!core_running)
    read_good && word_address == `DGN_REG_FIFO_LEVEL |-> s_apb_prdata <= FIFO_WORDS)
  else $error("FIFO_LEVEL reads %08h", s_apb_prdata);

  a_position_reserved :
  assert property (@(posedge core_clk) disable iff (!core_running)
    read_good && word_address == `DGN_REG_SAMPLE_POS |-> s_apb_prdata[31:16] == '0)
  else $error("SAMPLE_POS reads %08h", s_apb_prdata);

  // interrupt against the registers
  a_enable_readback :
  assert property (@(posedge core_clk) disable iff (!core_running)
    enable_read |-> s_apb_prdata == 32'(enable_value))
  else $error("IRQ_ENABLE reads %08h, last written %04h", s_apb_prdata, enable_value);

  a_status_reserved :
  assert property (@(posedge core_clk) disable iff (!core_running)
    status_read |-> s_apb_prdata[`DGN_DATA_W-1:`DGN_IRQ_W] == '0)
  else $error("IRQ_STATUS reads %08h", s_apb_prdata);

  a_status_sticky :
  assert property (@(posedge core_clk) disable iff (!core_running)
    status_read |-> (s_apb_prdata[`DGN_IRQ_W-1:0] & status_seen) == status_seen)
  else $error("IRQ_STATUS bits %04h cleared without a write", status_seen);

  a_irq_follows_status :
  assert property (@(posedge core_clk) disable iff (!core_running)
    irq_expected_late && !irq_write_on_bus |-> irq)
  else $error("irq low although IRQ_STATUS and IRQ_ENABLE share a set bit");

  a_status_explains_irq :
  assert property (@(posedge core_clk) disable iff (!core_running)
    status_read && irq_seen |-> (s_apb_prdata[`DGN_IRQ_W-1:0] & enable_value) != '0)
  else $error("irq was high, but IRQ_STATUS %04h has no enabled bit", s_apb_prdata);

  // sample port
  a_sample_known :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) !$isunknown(
      {s_sample_valid, tic_in}
  ) && (!s_sample_valid || !$isunknown(
      {s_sample_i, s_sample_q}
  )))
  else $error("sample port has unknown bits");

  a_tic_low_time :
  assert property (@(posedge fe_clk) $fell(tic_in) |=> !tic_in)
  else $error("tic_in low for less than two fe_clk periods");

  // cover points
  c_wait_state :
  cover property (@(posedge core_clk) disable iff (!core_running)
    s_apb_psel && s_apb_penable && !s_apb_pready);
  c_error :
  cover property (@(posedge core_clk) disable iff (!core_running) complete && s_apb_pslverr);
  c_irq :
  cover property (@(posedge core_clk) disable iff (!core_running) irq);
  c_tic :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) $rose(tic_in));

endmodule

bind dgn_top dgn_top_checker u_top_checker (.*);
