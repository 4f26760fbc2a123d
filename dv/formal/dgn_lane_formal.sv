`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_formal #(
    parameter CHANNELS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire                         frame_valid,
    input wire [    `DGN_SAMPLE_W-1:0] frame_i,
    input wire [    `DGN_SAMPLE_W-1:0] frame_q,
    input wire                         frame_tic,
    input wire [  `DGN_POSITION_W-1:0] frame_position,
    input wire [`DGN_PERIOD_LOW_W-1:0] frame_period,

    input wire                   ctl_offer,
    input wire [`DGN_WORD_W-1:0] ctl_word,

    input wire                         rate_offer,
    input wire [      `DGN_SLOT_W-1:0] rate_channel,
    input wire [       `DGN_GEN_W-1:0] rate_generation,
    input wire [      `DGN_RATE_W-1:0] rate_carrier,
    input wire [      `DGN_RATE_W-1:0] rate_code,
    input wire [`DGN_PERIOD_LOW_W-1:0] rate_period,

    input wire dump_ready,
    input wire event_ready,
    input wire tic_ready
);

  localparam ROW_W = `DGN_ROW_W;
  localparam SLOT_W = `DGN_SLOT_W;
  localparam INDEX_W = $clog2(CHANNELS);
  localparam FRAME_CLOCKS = `DGN_FRAME_CLOCKS;
  localparam SINCE_W = 4;
  localparam [SINCE_W-1:0] SINCE_IDLE = {SINCE_W{1'b1}};
  localparam [ROW_W-1:0] ONES = {ROW_W{1'b1}};
  localparam [ROW_W-1:0] MASK_RUNNING = ONES >> (ROW_W - `DGN_ROW_RUNNING_END);
  localparam [ROW_W-1:0] MASK_RATES =
      (ONES >> (ROW_W - (`DGN_ROW_RATES_END - `DGN_ROW_RUNNING_END))) << `DGN_ROW_RUNNING_END;
  localparam [ROW_W-1:0] MASK_TIC =
      (ONES >> (ROW_W - (`DGN_ROW_TIC_END - `DGN_ROW_CONFIG_END))) << `DGN_ROW_CONFIG_END;

  // short code, no short cycle, secondary codes of two and three chips
`ifdef LANE_PHASE
  // two chips a code period bring the first epoch within reach of the search
  localparam [`DGN_CHIP_W-1:0] CODE_LENGTH = 14'd2;
`else
  localparam [`DGN_CHIP_W-1:0] CODE_LENGTH = 14'd16;
`endif
  localparam [`DGN_CHIP_W-1:0] SHORT_CYCLE = CODE_LENGTH;
  localparam [`DGN_LFSR_W-1:0] TAPS_A = 13'h1B00;
  localparam [`DGN_LFSR_W-1:0] TAPS_B = 13'h18ED;

  // reset in the first clock
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) assume (!rst_n);
  end

  // frames no closer than ten clocks
  reg [SINCE_W-1:0] since_frame_reg;

  always @(posedge clk) begin
    if (!rst_n) since_frame_reg <= SINCE_IDLE;
    else if (frame_valid) since_frame_reg <= {SINCE_W{1'b0}};
    else if (since_frame_reg != SINCE_IDLE) since_frame_reg <= since_frame_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && frame_valid) assume (since_frame_reg >= FRAME_CLOCKS - 1);
  end

  // control words come free from the inputs: a header only while the lane is ready, then a
  // word a clock up to the operation's length, with last on the final one
  localparam WORD_W = `DGN_WORD_W;

  reg  [               2:0] ctl_index_reg;
  reg  [`DGN_LANE_OP_W-1:0] ctl_op_reg;
  reg  [               2:0] ctl_last_index;
  wire                      ctl_word_ready;
  wire [`DGN_LANE_OP_W-1:0] ctl_op = (ctl_index_reg == 3'd0) ? ctl_word[`DGN_CTL_OP] : ctl_op_reg;
  wire                      ctl_word_valid = (ctl_index_reg != 3'd0) || (ctl_offer && ctl_word_ready);
  wire                      ctl_word_last = (ctl_index_reg == ctl_last_index);

  always @* begin
    case (ctl_op)
      `DGN_LANE_OP_ARM: ctl_last_index = 3'd7;
      `DGN_LANE_OP_RATE: ctl_last_index = 3'd2;
      `DGN_LANE_OP_SECONDARY: ctl_last_index = 3'd1;
      default: ctl_last_index = 3'd0;
    endcase
  end

  always @(posedge clk) begin
    if (rst_n && (ctl_index_reg == 3'd0)) assume (ctl_word[`DGN_CTL_SLOT] < CHANNELS);
    assume (rate_channel < CHANNELS);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_index_reg <= 3'd0;
      ctl_op_reg    <= `DGN_LANE_OP_STOP;
    end else if (ctl_word_valid && ctl_word_ready) begin
      ctl_index_reg <= ctl_word_last ? 3'd0 : ctl_index_reg + 1'b1;
      if (ctl_index_reg == 3'd0) ctl_op_reg <= ctl_word[`DGN_CTL_OP];
    end
  end

  reg                          rate_valid_reg;
  reg  [      `DGN_SLOT_W-1:0] rate_channel_reg;
  reg  [       `DGN_GEN_W-1:0] rate_generation_reg;
  reg  [      `DGN_RATE_W-1:0] rate_carrier_reg;
  reg  [      `DGN_RATE_W-1:0] rate_code_reg;
  reg  [`DGN_PERIOD_LOW_W-1:0] rate_period_reg;
  wire                         rate_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      rate_valid_reg <= 1'b0;
    end else if (!rate_valid_reg || rate_ready) begin
      rate_valid_reg <= rate_offer;
    end
  end

  always @(posedge clk) begin
    if (!rate_valid_reg || rate_ready) begin
      rate_channel_reg    <= rate_channel;
      rate_generation_reg <= rate_generation;
      rate_carrier_reg    <= rate_carrier;
      rate_code_reg       <= rate_code;
      rate_period_reg     <= rate_period;
    end
  end

  // the lane
  wire                         dump_valid;
  wire [      `DGN_SLOT_W-1:0] dump_channel;
  wire [       `DGN_GEN_W-1:0] dump_generation;
  wire                         dump_half;
  wire [ `DGN_DUMP_SUMS_W-1:0] dump_sums;
  wire                         dump_data_chip;
  wire                         dump_pilot_chip;
  wire [ `DGN_SEC_INDEX_W-1:0] dump_data_index;
  wire [ `DGN_SEC_INDEX_W-1:0] dump_pilot_index;
  wire [  `DGN_POSITION_W-1:0] dump_position;
  wire [`DGN_PERIOD_LOW_W-1:0] dump_period;
  wire                         event_valid;
  wire [`DGN_LANE_EVENT_W-1:0] event_type;
  wire [      `DGN_SLOT_W-1:0] event_channel;
  wire [       `DGN_GEN_W-1:0] event_generation;
  wire                         tic_valid;
  wire [      `DGN_SLOT_W-1:0] tic_channel;
  wire                         tic_active;
  wire                         tic_last;
  wire [      `DGN_CHIP_W-1:0] tic_chip;
  wire [     `DGN_PHASE_W-1:0] tic_fraction;
  wire [     `DGN_PHASE_W-1:0] tic_phase;
  wire [    `DGN_CYCLES_W-1:0] tic_cycles;
  wire [ `DGN_SEC_INDEX_W-1:0] tic_data_index;
  wire [ `DGN_SEC_INDEX_W-1:0] tic_pilot_index;
  wire [    `DGN_SYMBOL_W-1:0] tic_symbols;
  wire [       `DGN_GEN_W-1:0] tic_generation;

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
      .data_taps_a       (TAPS_A),
      .data_taps_b       (TAPS_B),
      .pilot_taps_a      (TAPS_A),
      .pilot_taps_b      (TAPS_B),
      .code_length       (CODE_LENGTH),
      .short_cycle       (SHORT_CYCLE),
      .sec_data          (20'h00002),
      .sec_data_length   (5'd2),
      .sec_pilot         (20'h00005),
      .sec_pilot_length  (5'd3),
      .s_ctl_valid       (ctl_word_valid),
      .s_ctl_ready       (ctl_word_ready),
      .s_ctl_data        (ctl_word),
      .s_ctl_last        (ctl_word_last),
      .s_rate_valid      (rate_valid_reg),
      .s_rate_ready      (rate_ready),
      .s_rate_channel    (rate_channel_reg),
      .s_rate_generation (rate_generation_reg),
      .s_rate_carrier    (rate_carrier_reg),
      .s_rate_code       (rate_code_reg),
      .s_rate_period     (rate_period_reg),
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
      .overrun_event     (),
      .late_event        ()
  );

  // lane internals
  wire                read_busy = u_lane.read_busy;
  wire [  SLOT_W-1:0] read_channel = u_lane.read_channel;
  wire [CHANNELS-1:0] enable = u_lane.enable_reg;
  wire [CHANNELS-1:0] started = u_lane.started_reg;
  wire                pipe_wr_en = u_lane.pipe_wr_en;
  wire                ram_rd_en = u_lane.ram_rd_en;
  wire [  SLOT_W-1:0] ram_rd_addr = u_lane.ram_rd_addr;
  wire                ram_wr_en = u_lane.ram_wr_en;
  wire [  SLOT_W-1:0] ram_wr_addr = u_lane.ram_wr_addr;
  wire [   ROW_W-1:0] ram_wr_mask = u_lane.ram_wr_mask;
  wire                command_wr_en = u_lane.command_wr_en;
  wire [  SLOT_W-1:0] command_wr_channel = u_lane.command_wr_channel;
  wire [   ROW_W-1:0] command_wr_mask = u_lane.command_wr_mask;
  wire                s2_epoch = u_lane.u_pipe.s2_epoch_reg;
  wire [ INDEX_W-1:0] read_index = read_channel[INDEX_W-1:0];
  wire [ INDEX_W-1:0] write_index = ram_wr_addr[INDEX_W-1:0];
  wire                running = read_busy && enable[read_index] && started[read_index];

`ifdef LANE_SLOTS
  // write-backs per channel since the last frame, and the ones owed
  reg [CHANNELS-1:0] written_reg;
  reg [CHANNELS-1:0] owed1_reg;
  reg [CHANNELS-1:0] owed2_reg;
  reg [CHANNELS-1:0] tic1_reg;
  reg [CHANNELS-1:0] tic2_reg;
  reg [CHANNELS-1:0] tic3_reg;

  genvar channel;

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      localparam [SLOT_W-1:0] SLOT = channel;

      always @(posedge clk) begin
        if (!rst_n) begin
          written_reg[channel] <= 1'b0;
          owed1_reg[channel]   <= 1'b0;
          tic1_reg[channel]    <= 1'b0;
        end else begin
          if (frame_valid) written_reg[channel] <= 1'b0;
          else if (pipe_wr_en && (ram_wr_addr == SLOT)) written_reg[channel] <= 1'b1;
          owed1_reg[channel] <= running && (read_channel == SLOT);
          tic1_reg[channel]  <= running && (read_channel == SLOT) && u_lane.frame_tic_reg;
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
          // every running channel is written back
          if (owed2_reg[channel]) assert (pipe_wr_en && (ram_wr_addr == SLOT));

          // and latches its tic fields on a tic frame
          if (tic2_reg[channel])
            assert (pipe_wr_en && (ram_wr_addr == SLOT) && ((ram_wr_mask & MASK_TIC) == MASK_TIC));
          if (tic3_reg[channel]) assert (u_lane.tic_active_reg[channel]);

          // commands leave the running state of an enabled channel alone
          if (command_wr_en && (command_wr_channel == SLOT) && enable[channel])
            assert ((command_wr_mask & (MASK_RUNNING | MASK_RATES)) == {ROW_W{1'b0}});
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      owed2_reg <= {CHANNELS{1'b0}};
      tic2_reg  <= {CHANNELS{1'b0}};
      tic3_reg  <= {CHANNELS{1'b0}};
    end else begin
      owed2_reg <= owed1_reg;
      tic2_reg  <= tic1_reg;
      tic3_reg  <= tic2_reg;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // one row per clock on the two ports
      assert (!(ram_rd_en && ram_wr_en && (ram_rd_addr == ram_wr_addr)));
      assert (!(pipe_wr_en && command_wr_en));

      // write-backs only in the channel's slot of a frame, at most once
      if (pipe_wr_en) begin
        assert (ram_wr_addr < CHANNELS);
        assert (since_frame_reg == {1'b0, ram_wr_addr} + 4'd2);
        assert (!written_reg[write_index]);
      end

      // rates change only at an epoch
      assert (!(pipe_wr_en && ((ram_wr_mask & MASK_RATES) != {ROW_W{1'b0}}) && !s2_epoch));
    end
  end

`ifdef LANE_REACH
  // must fail: an active channel captured on a tic frame
  always @(posedge clk) begin
    if (rst_n) assert (!tic3_reg[CHANNELS-1]);
  end
`endif
`endif

`ifdef LANE_HANDSHAKE
  // one clock of history on the outputs
  reg past_valid_reg = 1'b0;
  reg past_dump_held_reg;
  reg past_tic_held_reg;
  reg past_event_held_reg;
  reg [`DGN_DUMP_SUMS_W+`DGN_SLOT_W+`DGN_GEN_W+`DGN_POSITION_W+`DGN_PERIOD_LOW_W+2*`DGN_SEC_INDEX_W+3-1:0]
      past_dump_reg;
  reg [`DGN_SLOT_W+2+`DGN_CHIP_W+2*`DGN_PHASE_W+`DGN_CYCLES_W+2*`DGN_SEC_INDEX_W+`DGN_SYMBOL_W+`DGN_GEN_W-1:0]
      past_tic_reg;
  reg [`DGN_LANE_EVENT_W+`DGN_SLOT_W+`DGN_GEN_W-1:0] past_event_reg;

  wire [$bits(
past_dump_reg
)-1:0] dump_payload = {
    dump_sums,
    dump_channel,
    dump_generation,
    dump_position,
    dump_period,
    dump_data_index,
    dump_pilot_index,
    dump_half,
    dump_data_chip,
    dump_pilot_chip
  };
  wire [$bits(
past_tic_reg
)-1:0] tic_payload = {
    tic_channel,
    tic_active,
    tic_last,
    tic_chip,
    tic_fraction,
    tic_phase,
    tic_cycles,
    tic_data_index,
    tic_pilot_index,
    tic_symbols,
    tic_generation
  };
  wire [$bits(past_event_reg)-1:0] event_payload = {event_type, event_channel, event_generation};

  always @(posedge clk) begin
    past_valid_reg      <= rst_n;
    past_dump_held_reg  <= dump_valid && !dump_ready;
    past_tic_held_reg   <= tic_valid && !tic_ready;
    past_event_held_reg <= event_valid && !event_ready;
    past_dump_reg       <= dump_payload;
    past_tic_reg        <= tic_payload;
    past_event_reg      <= event_payload;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!((ctl_index_reg != 3'd0) && !ctl_word_ready));
      assert (!(rate_ready && !rate_valid_reg));
    end
    if (rst_n && past_valid_reg) begin
      if (past_dump_held_reg) assert (dump_valid && (dump_payload == past_dump_reg));
      if (past_tic_held_reg) assert (tic_valid && (tic_payload == past_tic_reg));
      if (past_event_held_reg) assert (event_valid && (event_payload == past_event_reg));
    end
  end

`ifdef LANE_REACH
  // must fail: an event and a tic item each held over a clock
  always @(posedge clk) begin
    if (rst_n && past_valid_reg)
      assert (!(past_event_held_reg && event_valid && past_tic_held_reg && tic_valid));
  end
`endif
`endif

`ifdef LANE_PHASE
  // shadow of every channel's phases and rates, taken from the writes into its
  // row, and the pending rates that the sample in flight read
  localparam PHASE_W = `DGN_PHASE_W;
  localparam RATE_W = `DGN_RATE_W;
  localparam CHIP_W = `DGN_CHIP_W;
  localparam [CHIP_W-1:0] LAST_CHIP = CODE_LENGTH - 1'b1;

  wire [ROW_W-1:0] command_wr_data = u_lane.command_wr_data;
  wire [ROW_W-1:0] pipe_wr_data = u_lane.pipe_wr_data;
  wire [ROW_W-1:0] pipe_wr_mask = u_lane.pipe_wr_mask;

  reg [PHASE_W-1:0] phase_reg[0:CHANNELS-1];
  reg [PHASE_W-1:0] fraction_reg[0:CHANNELS-1];
  reg [CHIP_W-1:0] chip_reg[0:CHANNELS-1];
  reg [RATE_W-1:0] carrier_reg[0:CHANNELS-1];
  reg [RATE_W-1:0] code_reg[0:CHANNELS-1];
  reg [RATE_W-1:0] pending_carrier_reg[0:CHANNELS-1];
  reg [RATE_W-1:0] pending_code_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] phase_known_reg;
  reg [CHANNELS-1:0] rate_known_reg;
  reg [CHANNELS-1:0] pending_known_reg;
  reg [CHANNELS-1:0] committed_reg;

  reg read1_reg;
  reg read2_reg;
  reg [RATE_W-1:0] read1_carrier_reg;
  reg [RATE_W-1:0] read1_code_reg;
  reg [RATE_W-1:0] read2_carrier_reg;
  reg [RATE_W-1:0] read2_code_reg;

  wire [INDEX_W-1:0] command_index = command_wr_channel[INDEX_W-1:0];

  // the sample being written back, as the shadow predicts it
  wire [PHASE_W-1:0] phase_before = phase_reg[write_index];
  wire [PHASE_W-1:0] fraction_before = fraction_reg[write_index];
  wire [CHIP_W-1:0] chip_before = chip_reg[write_index];
  wire [PHASE_W:0] fraction_sum = {1'b0, fraction_before} + {1'b0, code_reg[write_index]};
  wire carry = fraction_sum[PHASE_W];
  wire epoch = carry && (chip_before == LAST_CHIP);
  wire [PHASE_W-1:0] phase_expected = phase_before + carrier_reg[write_index];
  wire [ CHIP_W-1:0] chip_expected = !carry ? chip_before :
      (epoch ? {CHIP_W{1'b0}} : chip_before + 1'b1);
  wire known = phase_known_reg[write_index] && rate_known_reg[write_index];

  wire [PHASE_W-1:0] phase_written = pipe_wr_data[`DGN_ROW_PHASE+:PHASE_W];
  wire [PHASE_W-1:0] fraction_written = pipe_wr_data[`DGN_ROW_FRACTION+:PHASE_W];
  wire [CHIP_W-1:0] chip_written = pipe_wr_data[`DGN_ROW_CHIP+:CHIP_W];
  wire [RATE_W-1:0] carrier_written = pipe_wr_data[`DGN_ROW_CARRIER_RATE+:RATE_W];
  wire [RATE_W-1:0] code_written = pipe_wr_data[`DGN_ROW_CODE_RATE+:RATE_W];
  wire rates_written = (pipe_wr_mask & MASK_RATES) != {ROW_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_known_reg   <= {CHANNELS{1'b0}};
      rate_known_reg    <= {CHANNELS{1'b0}};
      pending_known_reg <= {CHANNELS{1'b0}};
      committed_reg     <= {CHANNELS{1'b0}};
      read1_reg         <= 1'b0;
      read2_reg         <= 1'b0;
    end else begin
      read1_reg <= running && pending_known_reg[read_index];
      read2_reg <= read1_reg;

      if (command_wr_en) begin
        if (command_wr_mask[`DGN_ROW_PHASE]) begin
          phase_reg[command_index]       <= command_wr_data[`DGN_ROW_PHASE+:PHASE_W];
          fraction_reg[command_index]    <= command_wr_data[`DGN_ROW_FRACTION+:PHASE_W];
          chip_reg[command_index]        <= command_wr_data[`DGN_ROW_CHIP+:CHIP_W];
          phase_known_reg[command_index] <= 1'b1;
          committed_reg[command_index]   <= 1'b0;
        end
        if (command_wr_mask[`DGN_ROW_CARRIER_RATE]) begin
          carrier_reg[command_index]    <= command_wr_data[`DGN_ROW_CARRIER_RATE+:RATE_W];
          code_reg[command_index]       <= command_wr_data[`DGN_ROW_CODE_RATE+:RATE_W];
          rate_known_reg[command_index] <= 1'b1;
        end
        if (command_wr_mask[`DGN_ROW_PENDING_CARRIER]) begin
          pending_carrier_reg[command_index] <= command_wr_data[`DGN_ROW_PENDING_CARRIER+:RATE_W];
          pending_code_reg[command_index]    <= command_wr_data[`DGN_ROW_PENDING_CODE+:RATE_W];
          pending_known_reg[command_index]   <= 1'b1;
        end
      end

      if (pipe_wr_en) begin
        phase_reg[write_index]    <= phase_written;
        fraction_reg[write_index] <= fraction_written;
        chip_reg[write_index]     <= chip_written;
        if (rates_written) begin
          carrier_reg[write_index] <= carrier_written;
          code_reg[write_index] <= code_written;
          committed_reg[write_index] <= read2_reg && known &&
              (carrier_written != carrier_reg[write_index]) && (code_written != code_reg[write_index]);
        end
      end
    end
  end

  always @(posedge clk) begin
    read1_carrier_reg <= pending_carrier_reg[read_index];
    read1_code_reg    <= pending_code_reg[read_index];
    read2_carrier_reg <= read1_carrier_reg;
    read2_code_reg    <= read1_code_reg;
  end

  always @(posedge clk) begin
    if (rst_n && pipe_wr_en && known) begin
      // every sample adds exactly the active rates
      assert (phase_written == phase_expected);
      assert (fraction_written == fraction_sum[PHASE_W-1:0]);
      assert (chip_written == chip_expected);

      // rates change at the epoch and take the pending rates read with the sample
      assert (rates_written == epoch);
      if (epoch && read2_reg) begin
        assert (carrier_written == read2_carrier_reg);
        assert (code_written == read2_code_reg);
      end
    end
  end

  // the shadow is the row, for the induction
  genvar row_index;

  generate
    for (row_index = 0; row_index < CHANNELS; row_index = row_index + 1) begin : g_shadow
      wire [ROW_W-1:0] row = u_lane.u_rows.g_flops.memory[row_index];

      always @(posedge clk) begin
        if (rst_n) begin
          if (phase_known_reg[row_index]) begin
            assert (row[`DGN_ROW_PHASE+:PHASE_W] == phase_reg[row_index]);
            assert (row[`DGN_ROW_FRACTION+:PHASE_W] == fraction_reg[row_index]);
            assert (row[`DGN_ROW_CHIP+:CHIP_W] == chip_reg[row_index]);
          end
          if (rate_known_reg[row_index]) begin
            assert (row[`DGN_ROW_CARRIER_RATE+:RATE_W] == carrier_reg[row_index]);
            assert (row[`DGN_ROW_CODE_RATE+:RATE_W] == code_reg[row_index]);
          end
          if (pending_known_reg[row_index]) begin
            assert (row[`DGN_ROW_PENDING_CARRIER+:RATE_W] == pending_carrier_reg[row_index]);
            assert (row[`DGN_ROW_PENDING_CODE+:RATE_W] == pending_code_reg[row_index]);
          end
        end
      end
    end
  endgenerate

`ifdef LANE_REACH
  // must fail: a commit that changes both rates, followed by a checked sample
  always @(posedge clk) begin
    if (rst_n) assert (!(pipe_wr_en && known && committed_reg[write_index]));
  end
`endif
`endif

endmodule
