`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_pipe (
    input wire clk,
    input wire rst_n,

    input wire                           s0_valid,
    input wire [        `DGN_SLOT_W-1:0] s0_channel,
    input wire                           s0_enable,
    input wire                           s0_started,
    input wire                           s0_tic,
    input wire [         `DGN_GEN_W-1:0] s0_generation,
    input wire                           s0_take_data,
    input wire                           s0_take_pilot,
    input wire [`DGN_ROW_CONFIG_END-1:0] rd_data,

    input  wire [   `DGN_SAMPLE_W-1:0] frame_i,
    input  wire [   `DGN_SAMPLE_W-1:0] frame_q,
    input  wire [ `DGN_POSITION_W-1:0] frame_position,
    input  wire [`DGN_PERIOD_LOW_W-1:0] frame_period,

    input wire [      `DGN_LFSR_W-1:0] data_taps_a,
    input wire [      `DGN_LFSR_W-1:0] data_taps_b,
    input wire [      `DGN_LFSR_W-1:0] pilot_taps_a,
    input wire [      `DGN_LFSR_W-1:0] pilot_taps_b,
    input wire [      `DGN_CHIP_W-1:0] last_chip,
    input wire [      `DGN_CHIP_W-1:0] short_chip,
    input wire [      `DGN_CHIP_W-1:0] half_length,
    input wire [       `DGN_SEC_W-1:0] sec_data,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input wire [       `DGN_SEC_W-1:0] sec_pilot,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,

    input wire s1_dump_pending,

    output wire                   s1_valid,
    output wire [`DGN_SLOT_W-1:0] s1_channel,
    output wire [`DGN_SLOT_W-1:0] s2_channel,
    output wire [ `DGN_GEN_W-1:0] s2_generation,
    output wire                   s2_active,
    output wire                   s2_start,
    output wire                   s2_tic,
    output wire                   s2_dump,
    output wire                   s2_overrun,
    output wire                   s2_epoch_ahead,

    output wire                  wr_en,
    output reg  [`DGN_ROW_W-1:0] wr_data,
    output wire [`DGN_ROW_W-1:0] wr_mask,

    output wire                   bank_wr_en,
    output reg  [`DGN_BANK_W-1:0] bank_wr_data
);

  localparam ROW_W = `DGN_ROW_W;
  localparam CHIP_W = `DGN_CHIP_W;
  localparam LFSR_W = `DGN_LFSR_W;
  localparam STATES_W = 2 * `DGN_LFSR_W;
  localparam RATE_W = `DGN_RATE_W;
  localparam INDEX_W = `DGN_SEC_INDEX_W;
  localparam SUM_W = `DGN_SUM_W;
  localparam SUMS_W = `DGN_DUMP_SUMS_W;
  localparam WIPED_W = `DGN_WIPED_W;
  localparam SAMPLE_W = `DGN_SAMPLE_W;
  localparam FRACTION_TOP = 5;

  localparam [ROW_W-1:0] ONES = {ROW_W{1'b1}};
  localparam [ROW_W-1:0] MASK_RUNNING = ONES >> (ROW_W - `DGN_ROW_RUNNING_END);
  localparam [ROW_W-1:0] MASK_RATES =
      (ONES >> (ROW_W - (`DGN_ROW_RATES_END - `DGN_ROW_RUNNING_END))) << `DGN_ROW_RUNNING_END;
  localparam [ROW_W-1:0] MASK_TIC =
      (ONES >> (ROW_W - (`DGN_ROW_TIC_END - `DGN_ROW_CONFIG_END))) << `DGN_ROW_CONFIG_END;

  // slot token
  reg                   s1_valid_reg;
  reg [`DGN_SLOT_W-1:0] s1_channel_reg;
  reg                   s1_enable_reg;
  reg                   s1_started_reg;
  reg                   s1_tic_reg;
  reg [ `DGN_GEN_W-1:0] s1_generation_reg;
  reg                   s1_take_data_reg;
  reg                   s1_take_pilot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg      <= 1'b0;
      s1_channel_reg    <= {`DGN_SLOT_W{1'b0}};
      s1_enable_reg     <= 1'b0;
      s1_started_reg    <= 1'b0;
      s1_tic_reg        <= 1'b0;
      s1_take_data_reg  <= 1'b0;
      s1_take_pilot_reg <= 1'b0;
    end else begin
      s1_valid_reg      <= s0_valid;
      s1_channel_reg    <= s0_channel;
      s1_enable_reg     <= s0_enable;
      s1_started_reg    <= s0_started;
      s1_tic_reg        <= s0_tic;
      s1_take_data_reg  <= s0_take_data;
      s1_take_pilot_reg <= s0_take_pilot;
    end
  end

  // taken with the row to keep an operation wholly before or after a sample
  always @(posedge clk) begin
    s1_generation_reg <= s0_generation;
  end

  // row fields
  wire [`DGN_PHASE_W-1:0] phase = rd_data[`DGN_ROW_PHASE+:`DGN_PHASE_W];
  wire [`DGN_CYCLES_W-1:0] cycles_held = rd_data[`DGN_ROW_CYCLES+:`DGN_CYCLES_W];
  wire [1:0] cycles_held_step = rd_data[`DGN_ROW_CYCLES_STEP+:2];
  wire [`DGN_PHASE_W-1:0] fraction = rd_data[`DGN_ROW_FRACTION+:`DGN_PHASE_W];
  wire [CHIP_W-1:0] chip = rd_data[`DGN_ROW_CHIP+:CHIP_W];
  wire [STATES_W-1:0] data_states = rd_data[`DGN_ROW_DATA_STATES+:STATES_W];
  wire [STATES_W-1:0] pilot_states = rd_data[`DGN_ROW_PILOT_STATES+:STATES_W];
  wire data_prev = rd_data[`DGN_ROW_DATA_PREV];
  wire pilot_prev = rd_data[`DGN_ROW_PILOT_PREV];
  wire [SUMS_W-1:0] sums = rd_data[`DGN_ROW_SUMS+:SUMS_W];
  wire restart = rd_data[`DGN_ROW_RESTART];
  wire [INDEX_W-1:0] data_index = rd_data[`DGN_ROW_DATA_INDEX+:INDEX_W];
  wire [INDEX_W-1:0] pilot_index = rd_data[`DGN_ROW_PILOT_INDEX+:INDEX_W];
  wire [`DGN_SYMBOL_W-1:0] symbols = rd_data[`DGN_ROW_SYMBOLS+:`DGN_SYMBOL_W];
  wire [RATE_W-1:0] carrier_rate = rd_data[`DGN_ROW_CARRIER_RATE+:RATE_W];
  wire [RATE_W-1:0] code_rate = rd_data[`DGN_ROW_CODE_RATE+:RATE_W];
  wire [RATE_W-1:0] pending_carrier = rd_data[`DGN_ROW_PENDING_CARRIER+:RATE_W];
  wire [RATE_W-1:0] pending_code = rd_data[`DGN_ROW_PENDING_CODE+:RATE_W];
  wire half_dump = rd_data[`DGN_ROW_HALF_DUMP];
  wire [`DGN_SPACING_W-1:0] spacing = rd_data[`DGN_ROW_SPACING+:`DGN_SPACING_W];
  wire [`DGN_POSITION_W-1:0] arm_position = rd_data[`DGN_ROW_ARM_TIME+:`DGN_POSITION_W];
  wire [`DGN_PERIOD_LOW_W-1:0] arm_period =
      rd_data[`DGN_ROW_ARM_TIME+`DGN_POSITION_W+:`DGN_PERIOD_LOW_W];
  wire [STATES_W-1:0] init_data = rd_data[`DGN_ROW_INIT_DATA+:STATES_W];
  wire [STATES_W-1:0] init_pilot = rd_data[`DGN_ROW_INIT_PILOT+:STATES_W];
  wire [INDEX_W-1:0] take_data = rd_data[`DGN_ROW_TAKE_DATA+:INDEX_W];
  wire [INDEX_W-1:0] take_pilot = rd_data[`DGN_ROW_TAKE_PILOT+:INDEX_W];

  // arm time
  wire arm_match = (frame_position == arm_position) && (frame_period == arm_period);
  wire s1_start = s1_valid_reg && s1_enable_reg && !s1_started_reg && arm_match;
  wire s1_active = s1_valid_reg && s1_enable_reg && (s1_started_reg || arm_match);

  // carrier nco
  wire [`DGN_PHASE_W+1:0] phase_sum = {2'b00, phase} + {{2{carrier_rate[RATE_W-1]}}, carrier_rate};

  // code nco
  wire [`DGN_PHASE_W:0] fraction_sum = {1'b0, fraction} + {1'b0, code_rate};
  wire chip_carry = fraction_sum[`DGN_PHASE_W];
  wire chip_last = (chip == last_chip);
  wire chip_short = (chip == short_chip);
  wire [CHIP_W-1:0] chip_up = chip + 1'b1;

  // the half-period chip is the one before L/2, found from the increment
  wire chip_half = (chip_up == half_length);
  wire [CHIP_W-1:0] chip_next = !chip_carry ? chip : (chip_last ? {CHIP_W{1'b0}} : chip_up);
  wire s1_epoch = chip_carry && chip_last;
  wire s1_half = chip_carry && chip_half && half_dump;

  // code generators
  wire [LFSR_W-1:0] data_next_a;
  wire [LFSR_W-1:0] data_next_b;
  wire data_chip;
  wire data_next_chip;
  wire data_sec_chip;
  wire [LFSR_W-1:0] pilot_next_a;
  wire [LFSR_W-1:0] pilot_next_b;
  wire pilot_chip;
  wire pilot_next_chip;
  wire pilot_sec_chip;

  dgn_code_gen u_data_code (
      .taps_a       (data_taps_a),
      .taps_b       (data_taps_b),
      .init_a       (init_data[0+:LFSR_W]),
      .init_b       (init_data[LFSR_W+:LFSR_W]),
      .state_a      (data_states[0+:LFSR_W]),
      .state_b      (data_states[LFSR_W+:LFSR_W]),
      .restart      (chip_last),
      .short_restart(chip_short),
      .sec_code     (sec_data),
      .sec_index    (data_index),
      .next_a       (data_next_a),
      .next_b       (data_next_b),
      .chip         (data_chip),
      .next_chip    (data_next_chip),
      .sec_chip     (data_sec_chip)
  );

  dgn_code_gen u_pilot_code (
      .taps_a       (pilot_taps_a),
      .taps_b       (pilot_taps_b),
      .init_a       (init_pilot[0+:LFSR_W]),
      .init_b       (init_pilot[LFSR_W+:LFSR_W]),
      .state_a      (pilot_states[0+:LFSR_W]),
      .state_b      (pilot_states[LFSR_W+:LFSR_W]),
      .restart      (chip_last),
      .short_restart(chip_short),
      .sec_code     (sec_pilot),
      .sec_index    (pilot_index),
      .next_a       (pilot_next_a),
      .next_b       (pilot_next_b),
      .chip         (pilot_chip),
      .next_chip    (pilot_next_chip),
      .sec_chip     (pilot_sec_chip)
  );

  // early and late replicas, half the spacing from the prompt
  wire [FRACTION_TOP-1:0] fraction_top = fraction[`DGN_PHASE_W-1-:FRACTION_TOP];
  wire [FRACTION_TOP:0] early_sum = {1'b0, fraction_top} + {1'b0, spacing};
  wire early_next = early_sum[FRACTION_TOP];
  wire late_prev = (fraction_top < spacing);

  wire data_early = early_next ? data_next_chip : data_chip;
  wire data_late = late_prev ? data_prev : data_chip;
  wire pilot_early = early_next ? pilot_next_chip : pilot_chip;
  wire pilot_late = late_prev ? pilot_prev : pilot_chip;

  // carrier wipe, odd multiples of 22.5 degrees
  wire [WIPED_W-1:0] sample_i = {{(WIPED_W - SAMPLE_W) {frame_i[SAMPLE_W-1]}}, frame_i};
  wire [WIPED_W-1:0] sample_q = {{(WIPED_W - SAMPLE_W) {frame_q[SAMPLE_W-1]}}, frame_q};
  wire [WIPED_W-1:0] double_i = {sample_i[WIPED_W-2:0], 1'b0};
  wire [WIPED_W-1:0] double_q = {sample_q[WIPED_W-2:0], 1'b0};

  reg [WIPED_W-1:0] wiped_i;
  reg [WIPED_W-1:0] wiped_q;

  always @* begin
    case (phase[`DGN_PHASE_W-1-:`DGN_CARRIER_STATE_W])
      3'd0: begin
        wiped_i = double_i + sample_q;
        wiped_q = double_q - sample_i;
      end
      3'd1: begin
        wiped_i = sample_i + double_q;
        wiped_q = sample_q - double_i;
      end
      3'd2: begin
        wiped_i = double_q - sample_i;
        wiped_q = -(sample_q + double_i);
      end
      3'd3: begin
        wiped_i = sample_q - double_i;
        wiped_q = -(double_q + sample_i);
      end
      3'd4: begin
        wiped_i = -(double_i + sample_q);
        wiped_q = sample_i - double_q;
      end
      3'd5: begin
        wiped_i = -(sample_i + double_q);
        wiped_q = double_i - sample_q;
      end
      3'd6: begin
        wiped_i = sample_i - double_q;
        wiped_q = sample_q + double_i;
      end
      default: begin
        wiped_i = double_i - sample_q;
        wiped_q = double_q + sample_i;
      end
    endcase
  end

  // correlator terms: data on (Iw, Qw), pilot on (Qw, -Iw)
  wire [`DGN_SUMS-1:0] term_negate;
  wire [`DGN_SUMS*WIPED_W-1:0] term_value;

  assign term_negate[`DGN_SUM_PEI] = pilot_early;
  assign term_negate[`DGN_SUM_PEQ] = !pilot_early;
  assign term_negate[`DGN_SUM_PPI] = pilot_chip;
  assign term_negate[`DGN_SUM_PPQ] = !pilot_chip;
  assign term_negate[`DGN_SUM_PLI] = pilot_late;
  assign term_negate[`DGN_SUM_PLQ] = !pilot_late;
  assign term_negate[`DGN_SUM_DEI] = data_early;
  assign term_negate[`DGN_SUM_DEQ] = data_early;
  assign term_negate[`DGN_SUM_DPI] = data_chip;
  assign term_negate[`DGN_SUM_DPQ] = data_chip;
  assign term_negate[`DGN_SUM_DLI] = data_late;
  assign term_negate[`DGN_SUM_DLQ] = data_late;

  assign term_value[`DGN_SUM_PEI*WIPED_W+:WIPED_W] = wiped_q;
  assign term_value[`DGN_SUM_PEQ*WIPED_W+:WIPED_W] = wiped_i;
  assign term_value[`DGN_SUM_PPI*WIPED_W+:WIPED_W] = wiped_q;
  assign term_value[`DGN_SUM_PPQ*WIPED_W+:WIPED_W] = wiped_i;
  assign term_value[`DGN_SUM_PLI*WIPED_W+:WIPED_W] = wiped_q;
  assign term_value[`DGN_SUM_PLQ*WIPED_W+:WIPED_W] = wiped_i;
  assign term_value[`DGN_SUM_DEI*WIPED_W+:WIPED_W] = wiped_i;
  assign term_value[`DGN_SUM_DEQ*WIPED_W+:WIPED_W] = wiped_q;
  assign term_value[`DGN_SUM_DPI*WIPED_W+:WIPED_W] = wiped_i;
  assign term_value[`DGN_SUM_DPQ*WIPED_W+:WIPED_W] = wiped_q;
  assign term_value[`DGN_SUM_DLI*WIPED_W+:WIPED_W] = wiped_i;
  assign term_value[`DGN_SUM_DLQ*WIPED_W+:WIPED_W] = wiped_q;

  // negation as inversion plus carry in, from zero after a dump
  wire [SUMS_W-1:0] sums_base = restart ? {SUMS_W{1'b0}} : sums;
  wire [SUMS_W-1:0] sums_new;

  genvar sum_index;
  generate
    for (sum_index = 0; sum_index < `DGN_SUMS; sum_index = sum_index + 1) begin : g_sum
      wire [WIPED_W-1:0] flipped = term_value[sum_index*WIPED_W+:WIPED_W] ^
          {WIPED_W{term_negate[sum_index]}};
      wire [SUM_W-1:0] term = {{(SUM_W - WIPED_W) {flipped[WIPED_W-1]}}, flipped};

      assign sums_new[sum_index*SUM_W+:SUM_W] = sums_base[sum_index*SUM_W+:SUM_W] + term +
          {{(SUM_W - 1) {1'b0}}, term_negate[sum_index]};
    end
  endgenerate

  // the row keeps the carrier cycles one step behind, with that step beside them, so the
  // phase carry goes straight to a register instead of through a 32-bit increment
  // the step is 0, +1 or -1 (2'b11), so it is added sign-extended
  wire [`DGN_CYCLES_W-1:0] cycles = cycles_held +
      {{(`DGN_CYCLES_W - 1) {cycles_held_step[1]}}, cycles_held_step[0]};

  // epoch bookkeeping
  wire s1_dump_now = s1_active && (s1_epoch || s1_half);

  wire [INDEX_W:0] data_index_up = {1'b0, data_index} + 1'b1;
  wire [INDEX_W:0] pilot_index_up = {1'b0, pilot_index} + 1'b1;
  wire data_wrap = (data_index_up >= {1'b0, sec_data_length});
  wire pilot_wrap = (pilot_index_up >= {1'b0, sec_pilot_length});

  // indices written at an epoch, where a taken index replaces the advance and is never a wrap
  // of the symbol count; stage two picks them, because the epoch comes late from the code NCO
  wire [INDEX_W-1:0] data_advance = s1_take_data_reg ? take_data :
      (data_wrap ? {INDEX_W{1'b0}} : data_index_up[INDEX_W-1:0]);
  wire [INDEX_W-1:0] pilot_advance = s1_take_pilot_reg ? take_pilot :
      (pilot_wrap ? {INDEX_W{1'b0}} : pilot_index_up[INDEX_W-1:0]);
  wire symbol_wrap = !s1_take_data_reg && data_wrap;

  // stage two, the write-back registers
  reg [`DGN_SLOT_W-1:0] s2_channel_reg;
  reg s2_active_reg;
  reg s2_start_reg;
  reg s2_tic_reg;
  reg s2_tic_write_reg;
  reg s2_epoch_reg;
  reg s2_half_reg;
  reg s2_restart_reg;
  reg s2_dump_reg;
  reg s2_overrun_reg;
  reg [`DGN_GEN_W-1:0] s2_generation_reg;

  // the sums and cycles are registered inverted, so that the flops' inverted outputs drive
  // the memories without an inverter on each bit
  reg [SUMS_W-1:0] sums_n_reg;
  reg [`DGN_CYCLES_W-1:0] cycles_n_reg;
  reg [`DGN_PHASE_W-1:0] phase_reg;
  reg [`DGN_PHASE_W-1:0] phase_new_reg;
  reg [1:0] cycles_step_reg;
  reg [`DGN_PHASE_W-1:0] fraction_reg;
  reg [`DGN_PHASE_W-1:0] fraction_new_reg;
  reg [CHIP_W-1:0] chip_reg;
  reg [CHIP_W-1:0] chip_new_reg;
  reg [STATES_W-1:0] data_states_new_reg;
  reg [STATES_W-1:0] pilot_states_new_reg;
  reg data_prev_new_reg;
  reg pilot_prev_new_reg;
  reg [INDEX_W-1:0] data_index_reg;
  reg [INDEX_W-1:0] pilot_index_reg;
  reg [INDEX_W-1:0] data_advance_reg;
  reg [INDEX_W-1:0] pilot_advance_reg;
  reg [`DGN_SYMBOL_W-1:0] symbols_reg;
  reg [`DGN_SYMBOL_W-1:0] symbols_up_reg;
  reg symbol_wrap_reg;
  reg data_sec_reg;
  reg pilot_sec_reg;
  reg [RATE_W-1:0] pending_carrier_reg;
  reg [RATE_W-1:0] code_rate_next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_channel_reg   <= {`DGN_SLOT_W{1'b0}};
      s2_active_reg    <= 1'b0;
      s2_start_reg     <= 1'b0;
      s2_tic_reg       <= 1'b0;
      s2_tic_write_reg <= 1'b0;
      s2_epoch_reg     <= 1'b0;
      s2_half_reg      <= 1'b0;
      s2_restart_reg   <= 1'b0;
      s2_dump_reg      <= 1'b0;
      s2_overrun_reg   <= 1'b0;
    end else begin
      s2_channel_reg   <= s1_channel_reg;
      s2_active_reg    <= s1_active;
      s2_start_reg     <= s1_start;
      s2_tic_reg       <= s1_valid_reg && s1_tic_reg;
      s2_tic_write_reg <= s1_active && s1_tic_reg;
      s2_epoch_reg     <= s1_active && s1_epoch;
      s2_half_reg      <= s1_active && s1_half;
      s2_restart_reg   <= s1_dump_now;
      s2_dump_reg      <= s1_dump_now && !s1_dump_pending;
      s2_overrun_reg   <= s1_dump_now && s1_dump_pending;
    end
  end

  always @(posedge clk) begin
    sums_n_reg           <= ~sums_new;
    phase_reg            <= phase;
    phase_new_reg        <= phase_sum[`DGN_PHASE_W-1:0];
    cycles_n_reg         <= ~cycles;
    cycles_step_reg      <= phase_sum[`DGN_PHASE_W+1:`DGN_PHASE_W];
    fraction_reg         <= fraction;
    fraction_new_reg     <= fraction_sum[`DGN_PHASE_W-1:0];
    chip_reg             <= chip;
    chip_new_reg         <= chip_next;
    data_states_new_reg  <= chip_carry ? {data_next_b, data_next_a} : data_states;
    pilot_states_new_reg <= chip_carry ? {pilot_next_b, pilot_next_a} : pilot_states;
    data_prev_new_reg    <= chip_carry ? data_chip : data_prev;
    pilot_prev_new_reg   <= chip_carry ? pilot_chip : pilot_prev;
    data_index_reg       <= data_index;
    pilot_index_reg      <= pilot_index;
    data_advance_reg     <= data_advance;
    pilot_advance_reg    <= pilot_advance;
    symbols_reg          <= symbols;
    symbols_up_reg       <= symbols + 1'b1;
    symbol_wrap_reg      <= symbol_wrap;
    data_sec_reg         <= data_sec_chip;
    pilot_sec_reg        <= pilot_sec_chip;
    pending_carrier_reg  <= pending_carrier;
    code_rate_next_reg   <= s1_epoch ? pending_code : code_rate;
    s2_generation_reg    <= s1_generation_reg;
  end

  // epoch of the next sample, for the late check at the next read
  wire ahead_carry = (fraction_new_reg > ~code_rate_next_reg);

  assign s2_epoch_ahead = ahead_carry && (chip_new_reg == last_chip);

  assign s1_valid = s1_valid_reg;
  assign s1_channel = s1_channel_reg;
  assign s2_channel = s2_channel_reg;
  assign s2_generation = s2_generation_reg;
  assign s2_active = s2_active_reg;
  assign s2_start = s2_start_reg;
  assign s2_tic = s2_tic_reg;
  assign s2_dump = s2_dump_reg;
  assign s2_overrun = s2_overrun_reg;

  // write-back, every memory input straight from a register but the epoch's choices
  wire symbol_step = s2_epoch_reg && symbol_wrap_reg;
  assign wr_en = s2_active_reg;
  assign wr_mask = (s2_active_reg ? MASK_RUNNING : {ROW_W{1'b0}}) |
      (s2_epoch_reg ? MASK_RATES : {ROW_W{1'b0}}) | (s2_tic_write_reg ? MASK_TIC : {ROW_W{1'b0}});
  assign bank_wr_en = s2_dump_reg;

  always @* begin
    wr_data = {ROW_W{1'b0}};

    wr_data[`DGN_ROW_PHASE+:`DGN_PHASE_W] = phase_new_reg;
    wr_data[`DGN_ROW_CYCLES+:`DGN_CYCLES_W] = ~cycles_n_reg;
    wr_data[`DGN_ROW_CYCLES_STEP+:2] = cycles_step_reg;
    wr_data[`DGN_ROW_FRACTION+:`DGN_PHASE_W] = fraction_new_reg;
    wr_data[`DGN_ROW_CHIP+:CHIP_W] = chip_new_reg;
    wr_data[`DGN_ROW_DATA_STATES+:STATES_W] = data_states_new_reg;
    wr_data[`DGN_ROW_PILOT_STATES+:STATES_W] = pilot_states_new_reg;
    wr_data[`DGN_ROW_DATA_PREV] = data_prev_new_reg;
    wr_data[`DGN_ROW_PILOT_PREV] = pilot_prev_new_reg;
    wr_data[`DGN_ROW_SUMS+:SUMS_W] = ~sums_n_reg;
    wr_data[`DGN_ROW_DATA_INDEX+:INDEX_W] = s2_epoch_reg ? data_advance_reg : data_index_reg;
    wr_data[`DGN_ROW_PILOT_INDEX+:INDEX_W] = s2_epoch_reg ? pilot_advance_reg : pilot_index_reg;
    wr_data[`DGN_ROW_SYMBOLS+:`DGN_SYMBOL_W] = symbol_step ? symbols_up_reg : symbols_reg;
    wr_data[`DGN_ROW_RESTART] = s2_restart_reg;

    wr_data[`DGN_ROW_CARRIER_RATE+:RATE_W] = pending_carrier_reg;
    wr_data[`DGN_ROW_CODE_RATE+:RATE_W] = code_rate_next_reg;

    // these three registers feed only the row, so their flops' inverted outputs are stored
    wr_data[`DGN_ROW_TIC_CHIP+:CHIP_W] = ~chip_reg;
    wr_data[`DGN_ROW_TIC_FRACTION+:`DGN_PHASE_W] = ~fraction_reg;
    wr_data[`DGN_ROW_TIC_PHASE+:`DGN_PHASE_W] = ~phase_reg;
    wr_data[`DGN_ROW_TIC_CYCLES+:`DGN_CYCLES_W] = ~cycles_n_reg;
    wr_data[`DGN_ROW_TIC_DATA_INDEX+:INDEX_W] = data_index_reg;
    wr_data[`DGN_ROW_TIC_PILOT_INDEX+:INDEX_W] = pilot_index_reg;
    wr_data[`DGN_ROW_TIC_SYMBOLS+:`DGN_SYMBOL_W] = symbols_reg;
    wr_data[`DGN_ROW_TIC_GENERATION+:`DGN_GEN_W] = s2_generation_reg;
  end

  // the frame fields hold until the next frame, well after the write-back
  always @* begin
    bank_wr_data = {`DGN_BANK_W{1'b0}};

    bank_wr_data[`DGN_BANK_SUMS+:SUMS_W] = ~sums_n_reg;
    bank_wr_data[`DGN_BANK_DATA_CHIP] = data_sec_reg;
    bank_wr_data[`DGN_BANK_PILOT_CHIP] = pilot_sec_reg;
    bank_wr_data[`DGN_BANK_DATA_INDEX+:INDEX_W] = data_index_reg;
    bank_wr_data[`DGN_BANK_PILOT_INDEX+:INDEX_W] = pilot_index_reg;
    bank_wr_data[`DGN_BANK_POSITION+:`DGN_POSITION_W] = frame_position;
    bank_wr_data[`DGN_BANK_PERIOD+:`DGN_PERIOD_LOW_W] = frame_period;
    bank_wr_data[`DGN_BANK_GENERATION+:`DGN_GEN_W] = s2_generation_reg;
    bank_wr_data[`DGN_BANK_HALF] = s2_half_reg;
  end

endmodule
