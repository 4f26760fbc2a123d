`include "dgn_defs.vh"

module dgn_sample_front (
    input wire fe_clk,
    input wire fe_rst_n,
    input wire fe_rst_raw_n,
    input wire core_clk,
    input wire core_rst_n,
    input wire core_rst_raw_n,

    input wire                     s_sample_valid,
    input wire [`DGN_SAMPLE_W-1:0] s_sample_i,
    input wire [`DGN_SAMPLE_W-1:0] s_sample_q,
    input wire                     tic_in,

    input wire [`DGN_CHIP_W-1:0] code_length,
    input wire                   tic_block,

    input  wire                   s_cfg_valid,
    input  wire                   s_cfg_write,
    input  wire [`DGN_ADDR_W-1:0] s_cfg_addr,
    input  wire [`DGN_DATA_W-1:0] s_cfg_wdata,
    output wire                   s_cfg_ack,
    output wire                   s_cfg_error,
    output wire [`DGN_DATA_W-1:0] s_cfg_rdata,

    output wire                       m_frame_valid,
    output wire [  `DGN_SAMPLE_W-1:0] m_frame_i,
    output wire [  `DGN_SAMPLE_W-1:0] m_frame_q,
    output wire                       m_frame_tic,
    output wire [`DGN_POSITION_W-1:0] m_frame_position,
    output wire [  `DGN_PERIOD_W-1:0] m_frame_period,

    output wire sample_drop_event,
    output wire sample_gap_event,
    output wire tic_overrun_event
);

  localparam ENTRY_W = 2 * `DGN_SAMPLE_W + 1;
  localparam TIMER_W = 4;
  localparam [TIMER_W-1:0] FRAME_GAP = `DGN_FRAME_CLOCKS - 1;
  localparam HOLD_W = 16;
  localparam BINS = 9;
  localparam [`DGN_ADDR_W-1:0] ADDR_BLANK_CONFIG = `DGN_REG_BLANK_CONFIG;
  localparam [`DGN_ADDR_W-1:0] ADDR_BLANK_COUNT = `DGN_REG_BLANK_COUNT;
  localparam [`DGN_ADDR_W-1:0] ADDR_HIST_WINDOW = `DGN_REG_HIST_WINDOW;
  localparam [`DGN_ADDR_W-1:0] ADDR_HIST_I0 = `DGN_REG_HIST_I0;
  localparam [`DGN_ADDR_W-1:0] ADDR_HIST_Q0 = `DGN_REG_HIST_Q0;
  localparam WORD_W = `DGN_ADDR_W - 2;

  // front-end input register and tic tag
  reg                      input_valid_reg;
  reg  [`DGN_SAMPLE_W-1:0] input_i_reg;
  reg  [`DGN_SAMPLE_W-1:0] input_q_reg;
  reg                      input_tic_reg;
  reg                      tic_previous_reg;
  reg                      tic_pending_reg;
  wire                     tic_sync;

  // a tic already high when the reset ends is not an edge
  dgn_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_tic_sync (
      .clk  (fe_clk),
      .rst_n(fe_rst_n),
      .d    (tic_in),
      .q    (tic_sync)
  );

  wire tic_rise = tic_sync && !tic_previous_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      input_valid_reg  <= 1'b0;
      input_tic_reg    <= 1'b0;
      tic_previous_reg <= 1'b1;
      tic_pending_reg  <= 1'b0;
    end else begin
      input_valid_reg  <= s_sample_valid;
      input_tic_reg    <= tic_pending_reg;
      tic_previous_reg <= tic_sync;
      if (tic_rise) tic_pending_reg <= 1'b1;
      else if (s_sample_valid) tic_pending_reg <= 1'b0;
    end
  end

  // no load enable, the fifo writes only with input_valid_reg
  always @(posedge fe_clk) begin
    input_i_reg <= s_sample_i;
    input_q_reg <= s_sample_q;
  end

  // clock crossing
  wire               fifo_valid;
  wire               fifo_ready;
  wire [ENTRY_W-1:0] fifo_data;

  dgn_sample_fifo #(
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .fe_rst_raw_n  (fe_rst_raw_n),
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .core_rst_raw_n(core_rst_raw_n),
      .s_write_valid (input_valid_reg),
      .s_write_data  ({input_tic_reg, input_q_reg, input_i_reg}),
      .m_read_valid  (fifo_valid),
      .m_read_ready  (fifo_ready),
      .m_read_data   (fifo_data),
      .drop_event    (sample_drop_event),
      .gap_event     (sample_gap_event)
  );

  // frame timing
  reg [TIMER_W-1:0] frame_timer_reg;

  assign fifo_ready = frame_timer_reg == {TIMER_W{1'b0}};

  wire pop = fifo_valid && fifo_ready;

  always @(posedge core_clk) begin
    if (!core_rst_n) frame_timer_reg <= {TIMER_W{1'b0}};
    else if (pop) frame_timer_reg <= FRAME_GAP;
    else if (frame_timer_reg != {TIMER_W{1'b0}}) frame_timer_reg <= frame_timer_reg - 1'b1;
  end

  // blanking and look-ahead
  reg  [`DGN_SAMPLE_W-1:0] blank_threshold_reg;
  reg  [       HOLD_W-1:0] blank_hold_reg;
  wire                     blank_valid;
  wire [`DGN_SAMPLE_W-1:0] blank_i;
  wire [`DGN_SAMPLE_W-1:0] blank_q;
  wire                     blank_tic;
  wire                     blanked;

  dgn_blanker u_blanker (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .threshold(blank_threshold_reg),
      .hold     (blank_hold_reg),
      .s_valid  (pop),
      .s_i      (fifo_data[`DGN_SAMPLE_W-1:0]),
      .s_q      (fifo_data[2*`DGN_SAMPLE_W-1:`DGN_SAMPLE_W]),
      .s_tic    (fifo_data[2*`DGN_SAMPLE_W]),
      .m_valid  (blank_valid),
      .m_i      (blank_i),
      .m_q      (blank_q),
      .m_tic    (blank_tic),
      .m_blanked(blanked)
  );

  // frame and sample counters
  reg                        frame_valid_reg;
  reg  [  `DGN_SAMPLE_W-1:0] frame_i_reg;
  reg  [  `DGN_SAMPLE_W-1:0] frame_q_reg;
  reg                        frame_tic_reg;
  reg  [`DGN_POSITION_W-1:0] frame_position_reg;
  reg  [  `DGN_PERIOD_W-1:0] frame_period_reg;
  reg                        first_frame_reg;
  reg                        tic_overrun_reg;

  // the wrap is decided with the code length in force when the sample is framed
  wire [  `DGN_POSITION_W:0] position_step = {1'b0, frame_position_reg} + 1'b1;
  wire [  `DGN_POSITION_W:0] period_samples = {1'b0, code_length, 2'b00};
  wire                       period_end = position_step >= period_samples;
  wire                       new_period = first_frame_reg || period_end;
  wire [`DGN_POSITION_W-1:0] position_next =
      new_period ? {`DGN_POSITION_W{1'b0}} : position_step[`DGN_POSITION_W-1:0];

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      frame_valid_reg    <= 1'b0;
      frame_i_reg        <= {`DGN_SAMPLE_W{1'b0}};
      frame_q_reg        <= {`DGN_SAMPLE_W{1'b0}};
      frame_tic_reg      <= 1'b0;
      frame_position_reg <= {`DGN_POSITION_W{1'b0}};
      frame_period_reg   <= {`DGN_PERIOD_W{1'b0}};
      first_frame_reg    <= 1'b1;
      tic_overrun_reg    <= 1'b0;
    end else begin
      frame_valid_reg <= blank_valid;
      tic_overrun_reg <= blank_valid && blank_tic && tic_block;
      if (blank_valid) begin
        frame_i_reg        <= blank_i;
        frame_q_reg        <= blank_q;
        frame_tic_reg      <= blank_tic && !tic_block;
        frame_position_reg <= position_next;
        first_frame_reg    <= 1'b0;
        if (period_end) frame_period_reg <= frame_period_reg + 1'b1;
      end
    end
  end

  assign m_frame_valid     = frame_valid_reg;
  assign m_frame_i         = frame_i_reg;
  assign m_frame_q         = frame_q_reg;
  assign m_frame_tic       = frame_tic_reg;
  assign m_frame_position  = frame_position_reg;
  assign m_frame_period    = frame_period_reg;
  assign tic_overrun_event = tic_overrun_reg;

  // configuration decode
  reg                    cfg_ack_reg;
  reg                    cfg_error_reg;
  reg  [`DGN_DATA_W-1:0] cfg_rdata_reg;
  reg  [`DGN_DATA_W-1:0] blank_count_reg;
  reg  [`DGN_DATA_W-1:0] hist_window_reg;
  reg  [`DGN_DATA_W-1:0] read_value;

  // byte lanes are ignored, as on the bus
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DGN_ADDR_W-1:0] address = s_cfg_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     WORD_W-1:0] word = address[`DGN_ADDR_W-1:2];
  wire [     WORD_W-1:0] offset_i = word - ADDR_HIST_I0[`DGN_ADDR_W-1:2];
  wire [     WORD_W-1:0] offset_q = word - ADDR_HIST_Q0[`DGN_ADDR_W-1:2];
  wire                   hit_blank_config = word == ADDR_BLANK_CONFIG[`DGN_ADDR_W-1:2];
  wire                   hit_blank_count = word == ADDR_BLANK_COUNT[`DGN_ADDR_W-1:2];
  wire                   hit_hist_window = word == ADDR_HIST_WINDOW[`DGN_ADDR_W-1:2];
  wire                   hit_hist_i = offset_i < BINS;
  wire                   hit_hist_q = offset_q < BINS;
  wire                   hist_read = !s_cfg_write && (hit_hist_i || hit_hist_q);
  wire                   hist_ready;
  wire                   take = s_cfg_valid && !cfg_ack_reg && (!hist_read || hist_ready);
  wire                   write_take = take && s_cfg_write;
  wire                   hit_writable = hit_blank_config || hit_blank_count || hit_hist_window;
  wire                   hit_readable = hit_writable || hit_hist_i || hit_hist_q;
  wire                   cfg_error = s_cfg_write ? !hit_writable : !hit_readable;
  wire [`DGN_DATA_W-1:0] hist_count;

  always @* begin
    read_value = {`DGN_DATA_W{1'b0}};
    if (hit_blank_config) read_value = {8'd0, blank_hold_reg, 4'd0, blank_threshold_reg};
    else if (hit_blank_count) read_value = blank_count_reg;
    else if (hit_hist_window) read_value = hist_window_reg;
    else if (hit_hist_i || hit_hist_q) read_value = hist_count;
  end

  dgn_histogram u_histogram (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .window      (hist_window_reg),
      .restart     (write_take && hit_hist_window),
      .s_valid     (frame_valid_reg),
      .s_i         (frame_i_reg),
      .s_q         (frame_q_reg),
      .read_request(s_cfg_valid && hist_read && !cfg_ack_reg),
      .read_q      (hit_hist_q),
      .read_bin    (hit_hist_q ? offset_q[3:0] : offset_i[3:0]),
      .read_ready  (hist_ready),
      .read_count  (hist_count)
  );

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      cfg_ack_reg         <= 1'b0;
      cfg_error_reg       <= 1'b0;
      cfg_rdata_reg       <= {`DGN_DATA_W{1'b0}};
      blank_threshold_reg <= {`DGN_SAMPLE_W{1'b0}};
      blank_hold_reg      <= {HOLD_W{1'b0}};
      blank_count_reg     <= {`DGN_DATA_W{1'b0}};
      hist_window_reg     <= {`DGN_DATA_W{1'b0}};
    end else begin
      cfg_ack_reg   <= take;
      cfg_error_reg <= take && cfg_error;
      cfg_rdata_reg <= (take && !s_cfg_write && !cfg_error) ? read_value : {`DGN_DATA_W{1'b0}};

      if (write_take && hit_blank_config) begin
        blank_threshold_reg <= s_cfg_wdata[`DGN_SAMPLE_W-1:0];
        blank_hold_reg      <= s_cfg_wdata[8+:HOLD_W];
      end

      // a clearing write wins over a blanked sample in the same clock
      if (write_take && hit_blank_count) blank_count_reg <= {`DGN_DATA_W{1'b0}};
      else if (blanked && blank_count_reg != {`DGN_DATA_W{1'b1}})
        blank_count_reg <= blank_count_reg + 1'b1;

      if (write_take && hit_hist_window) hist_window_reg <= s_cfg_wdata;
    end
  end

  assign s_cfg_ack   = cfg_ack_reg;
  assign s_cfg_error = cfg_error_reg;
  assign s_cfg_rdata = cfg_rdata_reg;

endmodule
