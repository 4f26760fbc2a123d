`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane #(
    // set by the top level, unused inside the lane
    /* verilator lint_off UNUSEDPARAM */
    parameter LANE     = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input wire                         s_frame_valid,
    input wire [    `DGN_SAMPLE_W-1:0] s_frame_i,
    input wire [    `DGN_SAMPLE_W-1:0] s_frame_q,
    input wire                         s_frame_tic,
    input wire [  `DGN_POSITION_W-1:0] s_frame_position,
    input wire [`DGN_PERIOD_LOW_W-1:0] s_frame_period,

    input wire [      `DGN_LFSR_W-1:0] data_taps_a,
    input wire [      `DGN_LFSR_W-1:0] data_taps_b,
    input wire [      `DGN_LFSR_W-1:0] pilot_taps_a,
    input wire [      `DGN_LFSR_W-1:0] pilot_taps_b,
    input wire [      `DGN_CHIP_W-1:0] code_length,
    input wire [      `DGN_CHIP_W-1:0] short_cycle,
    input wire [       `DGN_SEC_W-1:0] sec_data,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input wire [       `DGN_SEC_W-1:0] sec_pilot,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,

    input  wire                   s_ctl_valid,
    output wire                   s_ctl_ready,
    input  wire [`DGN_WORD_W-1:0] s_ctl_data,
    input  wire                   s_ctl_last,

    input  wire                         s_rate_valid,
    output wire                         s_rate_ready,
    input  wire [      `DGN_SLOT_W-1:0] s_rate_channel,
    input  wire [       `DGN_GEN_W-1:0] s_rate_generation,
    input  wire [      `DGN_RATE_W-1:0] s_rate_carrier,
    input  wire [      `DGN_RATE_W-1:0] s_rate_code,
    input  wire [`DGN_PERIOD_LOW_W-1:0] s_rate_period,

    output wire                         m_dump_valid,
    input  wire                         m_dump_ready,
    output wire [      `DGN_SLOT_W-1:0] m_dump_channel,
    output wire [       `DGN_GEN_W-1:0] m_dump_generation,
    output wire                         m_dump_half,
    output wire [ `DGN_DUMP_SUMS_W-1:0] m_dump_sums,
    output wire                         m_dump_data_chip,
    output wire                         m_dump_pilot_chip,
    output wire [ `DGN_SEC_INDEX_W-1:0] m_dump_data_index,
    output wire [ `DGN_SEC_INDEX_W-1:0] m_dump_pilot_index,
    output wire [  `DGN_POSITION_W-1:0] m_dump_position,
    output wire [`DGN_PERIOD_LOW_W-1:0] m_dump_period,

    output reg                          m_event_valid,
    input  wire                         m_event_ready,
    output reg  [`DGN_LANE_EVENT_W-1:0] m_event_type,
    output reg  [      `DGN_SLOT_W-1:0] m_event_channel,
    output reg  [       `DGN_GEN_W-1:0] m_event_generation,

    output wire                        m_tic_valid,
    input  wire                        m_tic_ready,
    output wire [     `DGN_SLOT_W-1:0] m_tic_channel,
    output wire                        m_tic_active,
    output wire                        m_tic_last,
    output wire [     `DGN_CHIP_W-1:0] m_tic_chip,
    output wire [    `DGN_PHASE_W-1:0] m_tic_fraction,
    output wire [    `DGN_PHASE_W-1:0] m_tic_phase,
    output wire [   `DGN_CYCLES_W-1:0] m_tic_cycles,
    output wire [`DGN_SEC_INDEX_W-1:0] m_tic_data_index,
    output wire [`DGN_SEC_INDEX_W-1:0] m_tic_pilot_index,
    output wire [   `DGN_SYMBOL_W-1:0] m_tic_symbols,
    output wire [      `DGN_GEN_W-1:0] m_tic_generation,

    output wire overrun_event,
    output wire late_event
);

  localparam ROW_W = `DGN_ROW_W;
  localparam BANK_W = `DGN_BANK_W;
  localparam START_COPIES = 16;

  // the dump banks take macros below the flop limit, because the macro's read data holds
  // the presented dump where flops would add a read register and multiplexer. The
  // two-channel proofs keep them in flops.
  localparam BANK_MACROS = (CHANNELS > 2) ? 1 : 0;

  localparam [ROW_W-1:0] ONES = {ROW_W{1'b1}};
  localparam [ROW_W-1:0] SUMS_BITS = (ONES >> (ROW_W - `DGN_DUMP_SUMS_W)) << `DGN_ROW_SUMS;

  // ARM writes these as start values, the pipeline at every sample
  localparam [ROW_W-1:0] SHARED_BITS = (ONES >> (ROW_W - `DGN_ROW_RATES_END)) & ~SUMS_BITS;
  localparam SLOT_W = `DGN_SLOT_W;
  localparam GEN_W = `DGN_GEN_W;
  localparam PERIOD_W = `DGN_PERIOD_LOW_W;
  localparam CHIP_W = `DGN_CHIP_W;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_IDLE = {AGE_W{1'b1}};
  localparam integer LAST = CHANNELS - 1;
  localparam [SLOT_W-1:0] LAST_CHANNEL = LAST[SLOT_W-1:0];
  localparam integer COUNT = CHANNELS;
  localparam [AGE_W-1:0] CHANNEL_AGES = COUNT[AGE_W-1:0];

  // latest frame
  reg                       frame_seen_reg;
  reg [  `DGN_SAMPLE_W-1:0] frame_i_reg;
  reg [  `DGN_SAMPLE_W-1:0] frame_q_reg;
  reg                       frame_tic_reg;
  reg [`DGN_POSITION_W-1:0] frame_position_reg;
  reg [       PERIOD_W-1:0] frame_period_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_seen_reg     <= 1'b0;
      frame_i_reg        <= {`DGN_SAMPLE_W{1'b0}};
      frame_q_reg        <= {`DGN_SAMPLE_W{1'b0}};
      frame_tic_reg      <= 1'b0;
      frame_position_reg <= {`DGN_POSITION_W{1'b0}};
      frame_period_reg   <= {PERIOD_W{1'b0}};
    end else if (s_frame_valid) begin
      frame_seen_reg     <= 1'b1;
      frame_i_reg        <= s_frame_i;
      frame_q_reg        <= s_frame_q;
      frame_tic_reg      <= s_frame_tic;
      frame_position_reg <= s_frame_position;
      frame_period_reg   <= s_frame_period;
    end
  end

  // slot timing, channel k is read in the (k+1)th clock after the frame strobe
  reg [AGE_W-1:0] age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= AGE_IDLE;
    end else if (s_frame_valid) begin
      age_reg <= {AGE_W{1'b0}};
    end else if (age_reg != AGE_IDLE) begin
      age_reg <= age_reg + 1'b1;
    end
  end

  wire read_busy = (age_reg < CHANNEL_AGES);
  wire [SLOT_W-1:0] read_channel = age_reg[SLOT_W-1:0];

  // the same slots one clock ahead, for the registered memory controls
  wire read_next_busy = s_frame_valid || (age_reg < CHANNEL_AGES - 1'b1);
  wire [SLOT_W-1:0] read_next_channel = s_frame_valid ? {SLOT_W{1'b0}} : age_reg[SLOT_W-1:0] + 1'b1;

  // code limits, stable while channels run
  reg [CHIP_W-1:0] last_chip_reg;
  reg [CHIP_W-1:0] short_chip_reg;

  always @(posedge clk) begin
    last_chip_reg  <= code_length - 1'b1;
    short_chip_reg <= short_cycle - 1'b1;
  end

  // channel flags beside the context rows
  reg  [CHANNELS-1:0] enable_reg;
  reg  [CHANNELS-1:0] started_reg;
  reg  [   GEN_W-1:0] generation_reg      [0:CHANNELS-1];
  reg  [CHANNELS-1:0] dump_pending_reg;
  reg  [CHANNELS-1:0] tic_active_reg;
  reg  [CHANNELS-1:0] start_event_reg;
  reg  [   GEN_W-1:0] start_generation_reg[0:CHANNELS-1];
  reg  [CHANNELS-1:0] epoch_ahead_reg;
  reg  [PERIOD_W-1:0] latest_epoch_reg    [0:CHANNELS-1];
  reg  [CHANNELS-1:0] take_data_reg;
  reg  [CHANNELS-1:0] take_pilot_reg;

  // pipeline
  wire [  SLOT_W-1:0] s2_channel;
  wire [   GEN_W-1:0] s2_generation;
  wire                s2_active;
  wire                s2_start;
  wire                s2_tic;
  wire                s2_dump;
  wire                s2_overrun;
  wire                s2_epoch_ahead;
  wire                s1_valid;
  wire [  SLOT_W-1:0] s1_channel;
  wire                pipe_wr_en;
  wire [   ROW_W-1:0] pipe_wr_data;
  wire [   ROW_W-1:0] pipe_wr_mask;
  wire                bank_wr_en;
  wire [  BANK_W-1:0] bank_wr_data;
  wire                bank_rd_en;
  wire [  BANK_W-1:0] bank_rd_data;
  wire [   ROW_W-1:0] rd_data;
  wire                read_epoch;

  // the epoch of the sample being read takes any recorded secondary index
  assign read_epoch = read_busy && enable_reg[read_channel] && started_reg[read_channel] &&
      epoch_ahead_reg[read_channel];

  dgn_lane_pipe u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .s0_valid        (read_busy),
      .s0_channel      (read_channel),
      .s0_enable       (enable_reg[read_channel]),
      .s0_started      (started_reg[read_channel]),
      .s0_tic          (frame_tic_reg),
      .s0_generation   (generation_reg[read_channel]),
      .s0_take_data    (read_epoch && take_data_reg[read_channel]),
      .s0_take_pilot   (read_epoch && take_pilot_reg[read_channel]),
      .rd_data         (rd_data[`DGN_ROW_CONFIG_END-1:0]),
      .frame_i         (frame_i_reg),
      .frame_q         (frame_q_reg),
      .frame_position  (frame_position_reg),
      .frame_period    (frame_period_reg),
      .data_taps_a     (data_taps_a),
      .data_taps_b     (data_taps_b),
      .pilot_taps_a    (pilot_taps_a),
      .pilot_taps_b    (pilot_taps_b),
      .last_chip       (last_chip_reg),
      .short_chip      (short_chip_reg),
      .half_length     ({1'b0, code_length[CHIP_W-1:1]}),
      .sec_data        (sec_data),
      .sec_data_length (sec_data_length),
      .sec_pilot       (sec_pilot),
      .sec_pilot_length(sec_pilot_length),
      .s1_dump_pending (dump_pending_reg[s1_channel]),
      .s1_valid        (s1_valid),
      .s1_channel      (s1_channel),
      .s2_generation   (s2_generation),
      .s2_channel      (s2_channel),
      .s2_active       (s2_active),
      .s2_start        (s2_start),
      .s2_tic          (s2_tic),
      .s2_dump         (s2_dump),
      .s2_overrun      (s2_overrun),
      .s2_epoch_ahead  (s2_epoch_ahead),
      .wr_en           (pipe_wr_en),
      .wr_data         (pipe_wr_data),
      .wr_mask         (pipe_wr_mask),
      .bank_wr_en      (bank_wr_en),
      .bank_wr_data    (bank_wr_data)
  );

  // command and rate ports
  wire [           SLOT_W-1:0] ctl_channel;
  wire                         command_go;
  wire [           SLOT_W-1:0] command_go_channel;
  wire                         command_wr_en;
  wire [     START_COPIES-1:0] command_wr_start;
  wire [           SLOT_W-1:0] command_wr_channel;
  wire [            ROW_W-1:0] command_wr_data;
  wire [            ROW_W-1:0] command_wr_mask;
  wire                         disable_valid;
  wire [           SLOT_W-1:0] disable_channel;
  wire                         finish_valid;
  wire [           SLOT_W-1:0] finish_channel;
  wire                         finish_enable;
  wire [            GEN_W-1:0] finish_generation;
  wire                         generation_valid;
  wire [           SLOT_W-1:0] generation_channel;
  wire [            GEN_W-1:0] generation_value;
  wire                         secondary_valid;
  wire [           SLOT_W-1:0] secondary_channel;
  wire [                  1:0] secondary_mask;
  wire                         command_event_valid;
  wire [`DGN_LANE_EVENT_W-1:0] command_event_type;
  wire [           SLOT_W-1:0] command_event_channel;
  wire [            GEN_W-1:0] command_event_generation;

  reg                          held_event_valid_reg;
  reg  [`DGN_LANE_EVENT_W-1:0] held_event_type_reg;
  reg  [           SLOT_W-1:0] held_event_channel_reg;
  reg  [            GEN_W-1:0] held_event_generation_reg;

  dgn_lane_command #(
      .CHANNELS    (CHANNELS),
      .START_COPIES(START_COPIES)
  ) u_command (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_ctl_valid        (s_ctl_valid),
      .s_ctl_ready        (s_ctl_ready),
      .s_ctl_data         (s_ctl_data),
      .s_ctl_last         (s_ctl_last),
      .s_rate_valid       (s_rate_valid),
      .s_rate_ready       (s_rate_ready),
      .s_rate_channel     (s_rate_channel),
      .s_rate_generation  (s_rate_generation),
      .s_rate_carrier     (s_rate_carrier),
      .s_rate_code        (s_rate_code),
      .s_rate_period      (s_rate_period),
      .frame_seen         (frame_seen_reg),
      .frame_position     (frame_position_reg),
      .frame_period       (frame_period_reg),
      .sec_data_length    (sec_data_length),
      .sec_pilot_length   (sec_pilot_length),
      .ctl_channel        (ctl_channel),
      .ctl_row_generation (generation_reg[ctl_channel]),
      .rate_row_generation(generation_reg[s_rate_channel]),
      .land_row_epoch     (latest_epoch_reg[command_wr_channel]),
      .read_next_busy     (read_next_busy),
      .read_next_channel  (read_next_channel),
      .write_next_busy    (s1_valid),
      .event_full         (held_event_valid_reg),
      .write_go           (command_go),
      .write_go_channel   (command_go_channel),
      .wr_en              (command_wr_en),
      .wr_start           (command_wr_start),
      .wr_channel         (command_wr_channel),
      .wr_data            (command_wr_data),
      .wr_mask            (command_wr_mask),
      .disable_valid      (disable_valid),
      .disable_channel    (disable_channel),
      .finish_valid       (finish_valid),
      .finish_channel     (finish_channel),
      .finish_enable      (finish_enable),
      .finish_generation  (finish_generation),
      .generation_valid   (generation_valid),
      .generation_channel (generation_channel),
      .generation_value   (generation_value),
      .secondary_valid    (secondary_valid),
      .secondary_channel  (secondary_channel),
      .secondary_mask     (secondary_mask),
      .event_valid        (command_event_valid),
      .event_type         (command_event_type),
      .event_channel      (command_event_channel),
      .event_generation   (command_event_generation),
      .late_event         (late_event)
  );

  // dump reader on its own bank memory, tic walker on the spare read slots
  wire              tic_go;
  wire [SLOT_W-1:0] tic_go_channel;
  wire              dump_clear;
  wire [SLOT_W-1:0] dump_clear_channel;
  wire              tic_start = s2_tic && (s2_channel == LAST_CHANNEL);

  dgn_lane_reader #(
      .CHANNELS(CHANNELS)
  ) u_reader (
      .clk               (clk),
      .rst_n             (rst_n),
      .dump_pending      (dump_pending_reg),
      .tic_start         (tic_start),
      .tic_active        (tic_active_reg),
      .read_next_busy    (read_next_busy),
      .write_next_valid  (s1_valid),
      .write_next_channel(s1_channel),
      .command_go        (command_go),
      .command_go_channel(command_go_channel),
      .tic_go            (tic_go),
      .tic_go_channel    (tic_go_channel),
      .rd_data           (rd_data[ROW_W-1:`DGN_ROW_CONFIG_END]),
      .dump_clear        (dump_clear),
      .dump_clear_channel(dump_clear_channel),
      .bank_rd_en        (bank_rd_en),
      .bank_rd_data      (bank_rd_data),
      .m_dump_valid      (m_dump_valid),
      .m_dump_ready      (m_dump_ready),
      .m_dump_channel    (m_dump_channel),
      .m_dump_generation (m_dump_generation),
      .m_dump_half       (m_dump_half),
      .m_dump_sums       (m_dump_sums),
      .m_dump_data_chip  (m_dump_data_chip),
      .m_dump_pilot_chip (m_dump_pilot_chip),
      .m_dump_data_index (m_dump_data_index),
      .m_dump_pilot_index(m_dump_pilot_index),
      .m_dump_position   (m_dump_position),
      .m_dump_period     (m_dump_period),
      .m_tic_valid       (m_tic_valid),
      .m_tic_ready       (m_tic_ready),
      .m_tic_channel     (m_tic_channel),
      .m_tic_active      (m_tic_active),
      .m_tic_last        (m_tic_last),
      .m_tic_chip        (m_tic_chip),
      .m_tic_fraction    (m_tic_fraction),
      .m_tic_phase       (m_tic_phase),
      .m_tic_cycles      (m_tic_cycles),
      .m_tic_data_index  (m_tic_data_index),
      .m_tic_pilot_index (m_tic_pilot_index),
      .m_tic_symbols     (m_tic_symbols),
      .m_tic_generation  (m_tic_generation)
  );

  // context rows, read controls registered one clock ahead of the slot
  reg              ram_rd_en_reg;
  reg [SLOT_W-1:0] ram_rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_rd_en_reg   <= 1'b0;
      ram_rd_addr_reg <= {SLOT_W{1'b0}};
    end else begin
      ram_rd_en_reg   <= read_next_busy || tic_go;
      ram_rd_addr_reg <= read_next_busy ? read_next_channel : tic_go_channel;
    end
  end

  wire                 ram_rd_en = ram_rd_en_reg;
  wire    [SLOT_W-1:0] ram_rd_addr = ram_rd_addr_reg;

  // the write-back and command controls are registers, and only ARM shares data bits
  wire                 ram_wr_en = pipe_wr_en || command_wr_en;
  wire    [SLOT_W-1:0] ram_wr_addr = command_wr_en ? command_wr_channel : s2_channel;
  wire    [ ROW_W-1:0] ram_wr_mask = pipe_wr_mask | command_wr_mask;
  reg     [ ROW_W-1:0] start_bits;
  integer              bit_index;

  always @* begin
    for (bit_index = 0; bit_index < ROW_W; bit_index = bit_index + 1)
    start_bits[bit_index] = SHARED_BITS[bit_index] &&
          command_wr_start[(bit_index / 2 + 1) % START_COPIES];
  end

  wire [ROW_W-1:0] ram_wr_data = ((pipe_wr_data | command_wr_data) & ~SHARED_BITS) |
      (command_wr_data & start_bits) | (pipe_wr_data & SHARED_BITS & ~start_bits);

  dgn_ram_1r1w #(
      .DEPTH (CHANNELS),
      .WIDTH (ROW_W),
      .ADDR_W(SLOT_W)
  ) u_rows (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask)
  );

  // dump banks
  dgn_ram_1r1w #(
      .DEPTH (CHANNELS),
      .WIDTH (BANK_W),
      .ADDR_W(SLOT_W),
      .MACROS(BANK_MACROS)
  ) u_banks (
      .clk    (clk),
      .rd_en  (bank_rd_en),
      .rd_addr(m_dump_channel),
      .rd_data(bank_rd_data),
      .wr_en  (bank_wr_en),
      .wr_addr(s2_channel),
      .wr_data(bank_wr_data),
      .wr_mask({BANK_W{1'b1}})
  );

  // start events waiting for the event port
  reg                  start_found;
  reg     [SLOT_W-1:0] start_pick;
  integer              pick_index;

  always @* begin
    start_found = 1'b0;
    start_pick  = {SLOT_W{1'b0}};
    for (pick_index = CHANNELS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (start_event_reg[pick_index]) begin
        start_found = 1'b1;
        start_pick  = pick_index[SLOT_W-1:0];
      end
    end
  end

  wire event_load = !m_event_valid || m_event_ready;
  wire held_taken = event_load && held_event_valid_reg;
  wire start_taken = event_load && !held_event_valid_reg && start_found;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_event_valid      <= 1'b0;
      m_event_type       <= `DGN_LANE_EVENT_START;
      m_event_channel    <= {SLOT_W{1'b0}};
      m_event_generation <= {GEN_W{1'b0}};
    end else if (event_load) begin
      m_event_valid <= held_event_valid_reg || start_found;
      if (held_event_valid_reg) begin
        m_event_type       <= held_event_type_reg;
        m_event_channel    <= held_event_channel_reg;
        m_event_generation <= held_event_generation_reg;
      end else begin
        m_event_type       <= `DGN_LANE_EVENT_START;
        m_event_channel    <= start_pick;
        m_event_generation <= start_generation_reg[start_pick];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_event_valid_reg      <= 1'b0;
      held_event_type_reg       <= `DGN_LANE_EVENT_START;
      held_event_channel_reg    <= {SLOT_W{1'b0}};
      held_event_generation_reg <= {GEN_W{1'b0}};
    end else if (command_event_valid) begin
      held_event_valid_reg      <= 1'b1;
      held_event_type_reg       <= command_event_type;
      held_event_channel_reg    <= command_event_channel;
      held_event_generation_reg <= command_event_generation;
    end else if (held_taken) begin
      held_event_valid_reg <= 1'b0;
    end
  end

  // channel flag updates
  integer channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= {CHANNELS{1'b0}};
      started_reg      <= {CHANNELS{1'b0}};
      dump_pending_reg <= {CHANNELS{1'b0}};
      tic_active_reg   <= {CHANNELS{1'b0}};
      start_event_reg  <= {CHANNELS{1'b0}};
      epoch_ahead_reg  <= {CHANNELS{1'b0}};
      take_data_reg    <= {CHANNELS{1'b0}};
      take_pilot_reg   <= {CHANNELS{1'b0}};
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        generation_reg[channel] <= {GEN_W{1'b0}};
        start_generation_reg[channel] <= {GEN_W{1'b0}};
        latest_epoch_reg[channel] <= {PERIOD_W{1'b0}};
      end
    end else begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        // pending rates and indices are taken at the read, so the epoch count moves there
        if (read_epoch && (read_channel == channel[SLOT_W-1:0])) begin
          latest_epoch_reg[channel] <= frame_period_reg;
          take_data_reg[channel] <= 1'b0;
          take_pilot_reg[channel] <= 1'b0;
        end

        if (secondary_valid && (secondary_channel == channel[SLOT_W-1:0])) begin
          if (secondary_mask[0]) take_data_reg[channel] <= 1'b1;
          if (secondary_mask[1]) take_pilot_reg[channel] <= 1'b1;
        end

        // a new generation discards an index recorded under the old one
        if (generation_valid && (generation_channel == channel[SLOT_W-1:0])) begin
          generation_reg[channel] <= generation_value;
          if (generation_value != generation_reg[channel]) begin
            take_data_reg[channel]  <= 1'b0;
            take_pilot_reg[channel] <= 1'b0;
          end
        end

        // every flag below comes from a valid slot
        if (s2_channel == channel[SLOT_W-1:0]) begin
          if (s2_active) epoch_ahead_reg[channel] <= s2_epoch_ahead;
          if (s2_start) begin
            started_reg[channel] <= 1'b1;
            start_event_reg[channel] <= 1'b1;
            start_generation_reg[channel] <= s2_generation;
          end
          if (s2_dump) dump_pending_reg[channel] <= 1'b1;
          if (s2_tic) tic_active_reg[channel] <= s2_active;
        end

        if (dump_clear && (dump_clear_channel == channel[SLOT_W-1:0]))
          dump_pending_reg[channel] <= 1'b0;
        if (start_taken && (start_pick == channel[SLOT_W-1:0])) start_event_reg[channel] <= 1'b0;
        if (disable_valid && (disable_channel == channel[SLOT_W-1:0])) enable_reg[channel] <= 1'b0;

        if (finish_valid && (finish_channel == channel[SLOT_W-1:0])) begin
          enable_reg[channel] <= finish_enable;
          started_reg[channel] <= 1'b0;
          generation_reg[channel] <= finish_generation;
          dump_pending_reg[channel] <= 1'b0;
          start_event_reg[channel] <= 1'b0;
          epoch_ahead_reg[channel] <= 1'b0;
          take_data_reg[channel] <= 1'b0;
          take_pilot_reg[channel] <= 1'b0;
        end
      end
    end
  end

  assign overrun_event = s2_overrun;

endmodule
