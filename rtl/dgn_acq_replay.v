`include "dgn_defs.vh"

module dgn_acq_replay #(
    parameter TAPS      = 64,
    parameter ADDRESS_W = 15,
    parameter WORD_W    = 12,
    parameter VALUE_W   = 5,
    parameter TERM_W    = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `DGN_LFSR_W-1:0] data_taps_a,
    input  wire [  `DGN_LFSR_W-1:0] data_taps_b,
    input  wire [  `DGN_LFSR_W-1:0] pilot_taps_a,
    input  wire [  `DGN_LFSR_W-1:0] pilot_taps_b,
    input  wire [  `DGN_CHIP_W-1:0] code_length,
    input  wire [  `DGN_CHIP_W-1:0] short_cycle,
    input  wire                     s_start_valid,
    output wire                     s_start_ready,
    input  wire                     s_start_bank,
    input  wire [    ADDRESS_W-1:0] s_start_address,
    input  wire [  `DGN_RATE_W-1:0] s_start_rate,
    input  wire [ `DGN_PHASE_W-1:0] s_start_phase,
    input  wire [2*`DGN_LFSR_W-1:0] s_start_data_states,
    input  wire [2*`DGN_LFSR_W-1:0] s_start_pilot_states,
    input  wire                     s_start_wipe,
    input  wire [              2:0] s_start_sec,
    output wire                     read_enable,
    output wire                     read_bank,
    output wire [       WORD_W-1:0] read_address,
    input  wire [             31:0] read_data,
    output reg                      m_tap_valid,
    output reg                      m_tap_first,
    output reg                      m_tap_last,
    output wire                     m_tap_data_chip,
    output wire                     m_tap_pilot_chip,
    output wire [TAPS*2*TERM_W-1:0] m_tap_samples
);

  localparam LFSR_W = `DGN_LFSR_W;
  localparam STEP_W = ADDRESS_W + 1;
  localparam PRE_ROLL = TAPS - 1;
  localparam [3:0] ADDRESS_BITS = ADDRESS_W;

  localparam STATE_IDLE = 2'd0;
  localparam STATE_PHASE = 2'd1;
  localparam STATE_RUN = 2'd2;

  reg [             1:0] state_reg;
  reg [             1:0] state_next;

  // replay parameters
  reg                    bank_reg;
  reg [ `DGN_RATE_W-1:0] rate_reg;
  reg [`DGN_PHASE_W-1:0] phase_zero_reg;
  reg [    2*LFSR_W-1:0] data_init_reg;
  reg [    2*LFSR_W-1:0] pilot_init_reg;
  reg                    wipe_reg;
  reg [             2:0] sec_reg;

  // set-up count, one start address bit a clock, and the set-up steps
  // decoded a clock ahead for the phase adder
  reg [             3:0] bit_reg;
  reg                    setup_first_reg;
  reg                    setup_shift_reg;
  reg                    setup_last_reg;

  // address generator
  reg [   ADDRESS_W-1:0] address_reg;
  reg [`DGN_PHASE_W-1:0] phase_reg;
  reg [      STEP_W-1:0] step_reg;

  localparam [STEP_W-1:0] PRE_ROLL_STEPS = PRE_ROLL;

  wire [STEP_W-1:0] samples = {1'b0, code_length, 1'b0};
  wire [STEP_W-1:0] steps_last = samples + PRE_ROLL_STEPS - 1'b1;
  wire              address_last = ({1'b0, address_reg} == samples - 1'b1);
  wire              step_last = (step_reg == steps_last);
  wire              running = (state_reg == STATE_RUN);

  assign s_start_ready = (state_reg == STATE_IDLE);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE:  if (s_start_valid) state_next = STATE_PHASE;
      STATE_PHASE: if (bit_reg == 4'd0) state_next = STATE_RUN;
      STATE_RUN:   if (step_last) state_next = STATE_IDLE;
      default:     state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= STATE_IDLE;
      bit_reg         <= 4'd0;
      step_reg        <= {STEP_W{1'b0}};
      setup_first_reg <= 1'b0;
      setup_shift_reg <= 1'b0;
      setup_last_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      setup_first_reg <= (state_reg == STATE_IDLE) && s_start_valid;
      setup_shift_reg <= ((state_reg == STATE_IDLE) && s_start_valid) ||
          ((state_reg == STATE_PHASE) && (bit_reg > 4'd1));
      setup_last_reg <= (state_reg == STATE_PHASE) && (bit_reg == 4'd1);
      if (state_reg == STATE_IDLE && s_start_valid) bit_reg <= ADDRESS_BITS;
      else if (state_reg == STATE_PHASE && bit_reg != 4'd0) bit_reg <= bit_reg - 1'b1;
      if (state_reg == STATE_PHASE) step_reg <= {STEP_W{1'b0}};
      else if (running) step_reg <= step_reg + 1'b1;
    end
  end

  wire wrap = running && address_last;
  wire start_bit = address_reg[ADDRESS_W-1];

  // the address holds the start during the set-up, and turns once through
  // its bits, top bit first, for the phase
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && s_start_valid) begin
      bank_reg       <= s_start_bank;
      address_reg    <= s_start_address;
      rate_reg       <= s_start_rate;
      phase_zero_reg <= s_start_phase;
      data_init_reg  <= s_start_data_states;
      pilot_init_reg <= s_start_pilot_states;
      wipe_reg       <= s_start_wipe;
      sec_reg        <= s_start_sec;
    end

    if (setup_shift_reg) address_reg <= {address_reg[ADDRESS_W-2:0], address_reg[ADDRESS_W-1]};

    if (running) begin
      if (address_last) begin
        address_reg <= {ADDRESS_W{1'b0}};
        sec_reg     <= {1'b0, sec_reg[2:1]};
      end else begin
        address_reg <= address_reg + 1'b1;
      end
    end
  end

  // one adder forms the start phase by shift-and-add over the start bits,
  // and then steps it by the rate; the phase restarts at the wrap
  wire [`DGN_PHASE_W-1:0] phase_base = setup_first_reg ? {`DGN_PHASE_W{1'b0}} :
      setup_shift_reg ? {phase_reg[`DGN_PHASE_W-2:0], 1'b0} : phase_reg;
  wire [`DGN_PHASE_W-1:0] phase_step = setup_shift_reg ? (start_bit ? rate_reg : {`DGN_RATE_W{1'b0}}) :
      setup_last_reg ? phase_zero_reg : rate_reg;
  wire [`DGN_PHASE_W-1:0] phase_sum = phase_base + phase_step;

  always @(posedge clk) begin
    phase_reg <= wrap ? phase_zero_reg : phase_sum;
  end

  // one word read per eight samples, and again after the wrap
  assign read_enable  = running && (step_reg == {STEP_W{1'b0}} || address_reg[2:0] == 3'd0);
  assign read_bank    = bank_reg;
  assign read_address = address_reg[ADDRESS_W-1:3];

  // sample unpack and carrier wipe
  reg        sample_fresh_reg;
  reg [ 2:0] sample_slot_reg;
  reg [ 2:0] sample_carrier_reg;
  reg        sample_negate_reg;
  reg        sample_accumulate_reg;
  reg        sample_first_reg;
  reg        sample_last_reg;
  reg [31:0] word_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_fresh_reg      <= 1'b0;
      sample_accumulate_reg <= 1'b0;
      sample_first_reg      <= 1'b0;
      sample_last_reg       <= 1'b0;
    end else begin
      sample_fresh_reg      <= read_enable;
      sample_accumulate_reg <= running && (step_reg >= PRE_ROLL_STEPS);
      sample_first_reg      <= running && (step_reg == PRE_ROLL_STEPS);
      sample_last_reg       <= running && step_last;
    end
  end

  always @(posedge clk) begin
    sample_slot_reg    <= address_reg[2:0];
    sample_carrier_reg <= phase_reg[`DGN_PHASE_W-1-:3];
    sample_negate_reg  <= wipe_reg && sec_reg[0];
    if (sample_fresh_reg) word_hold_reg <= read_data;
  end

  wire [31:0] word = sample_fresh_reg ? read_data : word_hold_reg;
  wire [3:0] nibble = word[{sample_slot_reg, 2'b00}+:4];

  // two-bit codes: bit 0 large, bit 1 negative
  wire signed [2:0] sample_i = nibble[1] ? (nibble[0] ? -3'sd3 : -3'sd1) :
      (nibble[0] ? 3'sd3 : 3'sd1);
  wire signed [2:0] sample_q = nibble[3] ? (nibble[2] ? -3'sd3 : -3'sd1) :
      (nibble[2] ? 3'sd3 : 3'sd1);

  reg signed [2:0] cosine;
  reg signed [2:0] sine;

  always @(*) begin
    case (sample_carrier_reg)
      3'd0: begin
        cosine = 3'sd2;
        sine   = 3'sd1;
      end
      3'd1: begin
        cosine = 3'sd1;
        sine   = 3'sd2;
      end
      3'd2: begin
        cosine = -3'sd1;
        sine   = 3'sd2;
      end
      3'd3: begin
        cosine = -3'sd2;
        sine   = 3'sd1;
      end
      3'd4: begin
        cosine = -3'sd2;
        sine   = -3'sd1;
      end
      3'd5: begin
        cosine = -3'sd1;
        sine   = -3'sd2;
      end
      3'd6: begin
        cosine = 3'sd1;
        sine   = -3'sd2;
      end
      default: begin
        cosine = 3'sd2;
        sine   = -3'sd1;
      end
    endcase
  end

  wire signed [VALUE_W-1:0] wiped_i = sample_i * cosine + sample_q * sine;
  wire signed [VALUE_W-1:0] wiped_q = sample_q * cosine - sample_i * sine;

  // a wiped value w is odd, so the line keeps (w - 1) / 2, whose complement
  // stands for -w
  wire        [ TERM_W-1:0] term_i = wiped_i[VALUE_W-1:1] ^ {TERM_W{sample_negate_reg}};
  wire        [ TERM_W-1:0] term_q = wiped_q[VALUE_W-1:1] ^ {TERM_W{sample_negate_reg}};
  wire                      unused_wiped = wiped_i[0] & wiped_q[0];

  // tap line, newest sample at tap 0; odd taps are stored complemented so
  // that the inverting flops chain without inverters, and the line needs no
  // reset because the taps only add while m_tap_valid is high
  localparam LINE_W = TAPS * 2 * TERM_W;

  reg  [LINE_W-1:0] line_reg;
  wire [LINE_W-1:0] line_polarity;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_polarity
      assign line_polarity[tap*2*TERM_W+:2*TERM_W] = {2 * TERM_W{tap[0]}};
    end
  endgenerate

  always @(posedge clk) begin
    line_reg <= {~line_reg[LINE_W-2*TERM_W-1:0], term_q, term_i};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_tap_valid <= 1'b0;
      m_tap_first <= 1'b0;
      m_tap_last  <= 1'b0;
    end else begin
      m_tap_valid <= sample_accumulate_reg;
      m_tap_first <= sample_first_reg;
      m_tap_last  <= sample_last_reg;
    end
  end

  assign m_tap_samples = line_reg ^ line_polarity;

  // code generators at two samples a chip; a replay ends with the last chip
  // of the code, so the restart at the code length is never needed
  reg  [   2*LFSR_W-1:0] data_state_reg;
  reg  [   2*LFSR_W-1:0] pilot_state_reg;
  reg  [`DGN_CHIP_W-1:0] chip_reg;
  reg                    half_reg;

  wire [     LFSR_W-1:0] data_next_a;
  wire [     LFSR_W-1:0] data_next_b;
  wire [     LFSR_W-1:0] pilot_next_a;
  wire [     LFSR_W-1:0] pilot_next_b;
  wire                   unused_data_next_chip;
  wire                   unused_data_sec_chip;
  wire                   unused_pilot_next_chip;
  wire                   unused_pilot_sec_chip;
  wire                   chip_short = (chip_reg == short_cycle - 1'b1);

  always @(posedge clk) begin
    if (state_reg == STATE_PHASE) begin
      data_state_reg  <= data_init_reg;
      pilot_state_reg <= pilot_init_reg;
      chip_reg        <= {`DGN_CHIP_W{1'b0}};
      half_reg        <= 1'b0;
    end else if (m_tap_valid) begin
      half_reg <= !half_reg;
      if (half_reg) begin
        data_state_reg  <= {data_next_b, data_next_a};
        pilot_state_reg <= {pilot_next_b, pilot_next_a};
        chip_reg        <= chip_reg + 1'b1;
      end
    end
  end

  dgn_code_gen u_data_code (
      .taps_a       (data_taps_a),
      .taps_b       (data_taps_b),
      .init_a       (data_init_reg[0+:LFSR_W]),
      .init_b       (data_init_reg[LFSR_W+:LFSR_W]),
      .state_a      (data_state_reg[0+:LFSR_W]),
      .state_b      (data_state_reg[LFSR_W+:LFSR_W]),
      .restart      (1'b0),
      .short_restart(chip_short),
      .sec_code     ({`DGN_SEC_W{1'b0}}),
      .sec_index    ({`DGN_SEC_INDEX_W{1'b0}}),
      .next_a       (data_next_a),
      .next_b       (data_next_b),
      .chip         (m_tap_data_chip),
      .next_chip    (unused_data_next_chip),
      .sec_chip     (unused_data_sec_chip)
  );

  dgn_code_gen u_pilot_code (
      .taps_a       (pilot_taps_a),
      .taps_b       (pilot_taps_b),
      .init_a       (pilot_init_reg[0+:LFSR_W]),
      .init_b       (pilot_init_reg[LFSR_W+:LFSR_W]),
      .state_a      (pilot_state_reg[0+:LFSR_W]),
      .state_b      (pilot_state_reg[LFSR_W+:LFSR_W]),
      .restart      (1'b0),
      .short_restart(chip_short),
      .sec_code     ({`DGN_SEC_W{1'b0}}),
      .sec_index    ({`DGN_SEC_INDEX_W{1'b0}}),
      .next_a       (pilot_next_a),
      .next_b       (pilot_next_b),
      .chip         (m_tap_pilot_chip),
      .next_chip    (unused_pilot_next_chip),
      .sec_chip     (unused_pilot_sec_chip)
  );

endmodule
