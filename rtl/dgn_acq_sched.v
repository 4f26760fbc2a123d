`include "dgn_defs.vh"

module dgn_acq_sched #(
    parameter ADDRESS_W = 15,
    parameter PAIR_W    = 5,
    parameter TAG_W     = 20,
    parameter CHANNELS  = `DGN_CHANNELS
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [        `DGN_CHIP_W-1:0] code_length,
    input  wire [         `DGN_SEC_W-1:0] sec_pilot,
    input  wire [  `DGN_SEC_LENGTH_W-1:0] sec_pilot_length,
    input  wire                           s_frame_valid,
    input  wire [      `DGN_PERIOD_W-1:0] s_frame_period,
    input  wire [        `DGN_RATE_W-1:0] code_nominal,
    input  wire [           CHANNELS-1:0] channel_advanced,
    input  wire                           job_load,
    input  wire                           job_start,
    input  wire                           job_reacq,
    input  wire                           reacq_refused,
    input  wire                           job_handoff,
    input  wire [     `DGN_CHANNEL_W-1:0] job_channel,
    input  wire [         `DGN_GEN_W-1:0] job_generation,
    input  wire [        `DGN_RATE_W-1:0] job_rate,
    input  wire [                   15:0] job_first_bin,
    input  wire [                    7:0] job_bin_count,
    input  wire [                   15:0] job_bin_step,
    input  wire [                   10:0] job_first_block,
    input  wire [                    9:0] job_block_count,
    input  wire [                    4:0] job_pairs,
    input  wire [                    7:0] job_terms,
    input  wire [                    6:0] job_coherent,
    input  wire [                    1:0] job_mode,
    input  wire [   `DGN_SEC_INDEX_W-1:0] job_nh_phase,
    input  wire [      `DGN_PERIOD_W-1:0] job_reference,
    input  wire [                    3:0] job_scale,
    input  wire [      2*`DGN_LFSR_W-1:0] job_data_states,
    input  wire [      2*`DGN_LFSR_W-1:0] job_pilot_states,
    input  wire                           cancel,
    input  wire                           stop,
    output wire                           withdraw,
    output reg  [          ADDRESS_W-1:0] offset_base,
    output wire                           reacq,
    output wire [     `DGN_CHANNEL_W-1:0] channel,
    input  wire                           detected,
    input  wire [                    7:0] best_bin,
    input  wire [                   15:0] best_offset,
    output wire                           busy,
    output reg                            skip_seen_event,
    output reg                            done_event,
    output reg                            done_cancelled,
    input  wire                           record_done,
    output wire [      `DGN_PERIOD_W-1:0] captures,
    output wire [      `DGN_PERIOD_W-1:0] group_period,
    output wire                           m_replay_valid,
    input  wire                           m_replay_ready,
    output wire [      `DGN_PERIOD_W-1:0] m_replay_period,
    output wire [             PAIR_W-1:0] m_replay_pair,
    output wire                           m_replay_first_term,
    output wire                           m_replay_last_term,
    output wire                           m_replay_block_first,
    output wire                           m_replay_block_last,
    output wire                           m_replay_coherent,
    output wire                           m_replay_pilot_only,
    output reg  [                    3:0] m_replay_scale,
    output reg  [      2*`DGN_LFSR_W-1:0] m_replay_data_states,
    output reg  [      2*`DGN_LFSR_W-1:0] m_replay_pilot_states,
    output wire [              TAG_W-1:0] m_replay_tag,
    output wire [          ADDRESS_W-1:0] m_replay_address,
    output wire [        `DGN_RATE_W-1:0] m_replay_rate,
    output wire [       `DGN_PHASE_W-1:0] m_replay_phase,
    output reg  [                    2:0] m_replay_sec,
    input  wire                           skip_event,
    input  wire                           core_idle,
    output wire                           m_handoff_valid,
    input  wire                           m_handoff_ready,
    output wire [     `DGN_CHANNEL_W-1:0] m_handoff_channel,
    output wire [         `DGN_GEN_W-1:0] m_handoff_generation,
    output wire                           m_handoff_detected,
    output wire [        `DGN_RATE_W-1:0] m_handoff_carrier_rate,
    output wire [        `DGN_RATE_W-1:0] m_handoff_code_rate,
    output wire [    `DGN_ARM_TIME_W-1:0] m_handoff_arm_time,
    output wire [      2*`DGN_LFSR_W-1:0] m_handoff_data_states,
    output wire [      2*`DGN_LFSR_W-1:0] m_handoff_pilot_states
);

  localparam LO_W = 40;
  localparam HI_W = 33;
  localparam VALUE_W = 35;
  localparam [31:0] CARRIER_PER_HERTZ = 32'd53740;
  localparam [31:0] CODE_PER_CARRIER = `DGN_CODE_PER_CARRIER;
  localparam [5:0] VALUE_STEPS = VALUE_W - 1;
  localparam [5:0] PERIOD_STEPS = 6'd32;
  localparam [5:0] CODE_STEPS = 6'd26;

  // states
  localparam [4:0] STATE_IDLE = 5'd0;
  localparam [4:0] STATE_CHIPS = 5'd1;
  localparam [4:0] STATE_FIRST = 5'd2;
  localparam [4:0] STATE_FREQUENCY = 5'd4;
  localparam [4:0] STATE_SCALE = 5'd3;
  localparam [4:0] STATE_PHASE_NH = 5'd5;
  localparam [4:0] STATE_PAIR = 5'd6;
  localparam [4:0] STATE_RATE = 5'd7;
  localparam [4:0] STATE_CYCLES = 5'd8;
  localparam [4:0] STATE_DOPPLER = 5'd9;
  localparam [4:0] STATE_ELAPSED = 5'd10;
  localparam [4:0] STATE_WRAP = 5'd11;
  localparam [4:0] STATE_INDEX = 5'd13;
  localparam [4:0] STATE_GROUP = 5'd12;
  localparam [4:0] STATE_WAIT = 5'd14;
  localparam [4:0] STATE_OFFER = 5'd15;
  localparam [4:0] STATE_TAKEN = 5'd16;
  localparam [4:0] STATE_DRAIN = 5'd17;
  localparam [4:0] STATE_RECORD = 5'd18;
  localparam [4:0] STATE_ARM_LEAD = 5'd20;
  localparam [4:0] STATE_CODE = 5'd21;
  localparam [4:0] STATE_CODE_SUM = 5'd22;
  localparam [4:0] STATE_CODE_DONE = 5'd23;
  localparam [4:0] STATE_HANDOFF = 5'd24;
  localparam [4:0] STATE_BASE = 5'd25;
  localparam [4:0] STATE_BASE_DONE = 5'd26;
  localparam [4:0] STATE_PHASE = 5'd27;
  localparam [4:0] STATE_PREPARE = 5'd28;
  localparam [5:0] ARM_LEAD_STEPS = `DGN_ARM_LEAD_PERIODS - 1;

  reg [4:0] state_reg;

  // job
  reg [15:0] first_bin_reg;
  reg [7:0] bin_count_reg;
  reg [15:0] bin_step_reg;
  reg [9:0] block_count_reg;
  reg [4:0] pairs_reg;
  reg [7:0] terms_reg;
  reg pilot_only_reg;
  reg [`DGN_SEC_INDEX_W-1:0] nh_reg;
  reg [`DGN_PERIOD_W-1:0] reference_reg;
  reg cancelled_reg;
  reg [6:0] coherent_reg;
  reg [10:0] first_block_reg;

  // channel job and handoff
  reg reacq_reg;
  reg handoff_reg;
  reg handing_reg;
  reg basing_reg;
  reg detected_reg;
  reg stale_reg;
  reg [`DGN_CHANNEL_W-1:0] channel_reg;
  reg [`DGN_GEN_W-1:0] generation_reg;

  wire unused_mode = job_mode[1];

  wire [`DGN_CHIP_W:0] samples = {code_length, 1'b0};
  wire [`DGN_SEC_LENGTH_W-1:0] pilot_length = (sec_pilot_length == {`DGN_SEC_LENGTH_W{1'b0}}) ?
      {{(`DGN_SEC_LENGTH_W - 1) {1'b0}}, 1'b1} : sec_pilot_length;

  // latest frame period
  // low bits of the latest frame period, enough because a request is never
  // more than a few periods from the frames
  localparam LEAD_W = 8;

  reg [LEAD_W-1:0] frame_period_reg;

  always @(posedge clk) begin
    if (!rst_n) frame_period_reg <= {LEAD_W{1'b0}};
    else if (s_frame_valid) frame_period_reg <= s_frame_period[LEAD_W-1:0];
  end

  // serial multiplier, multiplier bits from lo[0], product shifted into lo
  reg [HI_W-1:0] hi_reg;
  reg [LO_W-1:0] lo_reg;
  reg [31:0] multiplicand_reg;
  reg [5:0] count_reg;
  reg [31:0] phase_reg;

  wire signed [HI_W:0] step_sum = $signed(
      {hi_reg[HI_W-1], hi_reg}
  ) + (lo_reg[0] ? $signed(
      {{(HI_W - 31) {multiplicand_reg[31]}}, multiplicand_reg}
  ) : $signed(
      {(HI_W + 1) {1'b0}}
  ));
  wire count_done = (count_reg == 6'd1);

  // results
  reg [31:0] rate_reg;

  // walker: pair (bin, block), group start, slot and term
  reg [7:0] bin_reg;
  reg [9:0] block_reg;
  reg [7:0] group_bin_reg;
  reg [9:0] group_block_reg;
  reg [PAIR_W-1:0] slot_reg;
  reg [PAIR_W-1:0] committed_reg;
  reg [7:0] term_reg;
  reg [6:0] capture_reg;
  reg [`DGN_PERIOD_W-1:0] period_reg;

  wire [`DGN_PERIOD_W-1:0] elapsed = period_reg - reference_reg;
  wire [`DGN_PERIOD_W-1:0] period_next = period_reg + 1'b1;

  // the last of each count is found from the increment that the walk uses
  wire [7:0] bin_next = bin_reg + 1'b1;
  wire [9:0] block_next = block_reg + 1'b1;
  wire [PAIR_W-1:0] slot_next = slot_reg + 1'b1;
  wire [7:0] term_next = term_reg + 1'b1;
  wire [6:0] capture_next = capture_reg + 1'b1;

  wire bin_last = (bin_next == bin_count_reg);
  wire block_end = (block_next == block_count_reg);
  wire pair_last = bin_last && block_end;
  wire slot_last = (slot_next == pairs_reg) || pair_last;
  wire term_first = (term_reg == 8'd0);
  wire term_last = (term_next == terms_reg);
  wire block_first = (capture_reg == 7'd0);
  wire block_last = (capture_next == coherent_reg);
  wire final_capture = term_last && block_last;

  // record periods: the period after the last capture of the latest group
  // to finish, and the job's first period, which becomes the capture count
  // as the drain ends so that the record reads it from a flop
  reg [`DGN_PERIOD_W-1:0] group_end_reg;
  reg [`DGN_PERIOD_W-1:0] captures_reg;

  assign captures = captures_reg;

  // signed block number, below 0 or past the code end for a channel's job
  wire [11:0] block_number = {first_block_reg[10], first_block_reg} + {2'b00, block_reg};

  // code start divided by 2L, the address the remainder and w the quotient modulo Lp
  reg [ADDRESS_W-1:0] remainder_reg;
  reg [`DGN_SEC_LENGTH_W-1:0] elapsed_index_reg;
  reg [`DGN_SEC_LENGTH_W-1:0] wraps_reg;

  wire [ADDRESS_W:0] remainder_double = {remainder_reg, lo_reg[VALUE_W-2]};
  wire [ADDRESS_W+1:0] remainder_less = {1'b0, remainder_double} - {2'b00, samples};
  wire quotient_bit = !remainder_less[ADDRESS_W+1];
  wire [`DGN_SEC_LENGTH_W:0] wraps_double = {wraps_reg, quotient_bit};
  wire [`DGN_SEC_LENGTH_W:0] wraps_less = wraps_double - {1'b0, pilot_length};
  wire [`DGN_SEC_LENGTH_W:0] index_double = {elapsed_index_reg, hi_reg[31]};
  wire [`DGN_SEC_LENGTH_W:0] index_less = index_double - {1'b0, pilot_length};

  // secondary index of the replay: NH + t - w modulo Lp
  wire [`DGN_SEC_LENGTH_W+1:0] index_sum = {2'b00, nh_reg} + {2'b00, elapsed_index_reg} -
      {2'b00, wraps_reg};
  wire [`DGN_SEC_LENGTH_W+1:0] index_wrapped = index_sum[`DGN_SEC_LENGTH_W+1] ?
      index_sum + {2'b00, pilot_length} :
      (index_sum >= {2'b00, pilot_length} ? index_sum - {2'b00, pilot_length} : index_sum);
  wire [`DGN_SEC_LENGTH_W-1:0] index_now = index_wrapped[`DGN_SEC_LENGTH_W-1:0];
  wire [1:0] unused_index_top = index_wrapped[`DGN_SEC_LENGTH_W+1:`DGN_SEC_LENGTH_W];
  wire [`DGN_SEC_LENGTH_W-1:0] index_before = (elapsed_index_reg == {`DGN_SEC_LENGTH_W{1'b0}}) ?
      pilot_length - 1'b1 : elapsed_index_reg - 1'b1;

  // the start of block k, or the best peak's offset for a handoff
  wire [17:0] start_offset = handing_reg ? {2'b00, best_offset} : {block_number, 6'd0};

  // the low word of t D, rounding up past one half
  wire fraction_above_half = lo_reg[LO_W-1] && (lo_reg[LO_W-2:8] != 31'd0);
  wire [31:0] start_plus = {{14{start_offset[17]}}, start_offset} + {31'd0, !fraction_above_half};

  // pad the code with zeros to the full index range to keep the read defined,
  // because the register refuses lengths past 20 and the pad is never selected
  localparam SEC_CHIPS = 1 << `DGN_SEC_LENGTH_W;

  wire [SEC_CHIPS-1:0] sec_chips = {{(SEC_CHIPS - `DGN_SEC_W) {1'b0}}, sec_pilot};

  // request timing: offered once its capture has begun
  wire [LEAD_W-1:0] period_lead = frame_period_reg - period_reg[LEAD_W-1:0];
  wire period_open = !period_lead[LEAD_W-1];
  wire [LEAD_W-2:0] unused_period_lead = period_lead[LEAD_W-2:0];

  // JOB_CANCEL leaves a channel's job alone
  wire searching = (state_reg != STATE_IDLE) && !handing_reg && (state_reg != STATE_RECORD) &&
      (state_reg != STATE_HANDOFF);
  assign withdraw = searching && ((cancel && !reacq_reg) || (stale_reg && reacq_reg));

  reg [2:0] quiet_reg;

  always @(posedge clk) begin
    if (!rst_n) quiet_reg <= 3'd0;
    else if (!core_idle || state_reg != STATE_DRAIN) quiet_reg <= 3'd0;
    else if (quiet_reg != 3'd7) quiet_reg <= quiet_reg + 1'b1;
  end

  always @(posedge clk) begin
    // data registers take no reset, so the reset is applied last and only
    // to the control state, keeping rst_n out of their enables
    skip_seen_event <= 1'b0;
    done_event      <= 1'b0;

    if (count_reg != 6'd0) count_reg <= count_reg - 1'b1;

    // multiplier step
    if (count_reg != 6'd0 && state_reg != STATE_WRAP && state_reg != STATE_CHIPS) begin
      hi_reg <= step_sum[HI_W:1];
      lo_reg <= {step_sum[0], lo_reg[LO_W-1:1]};
    end

    case (state_reg)
      STATE_IDLE: begin
        cancelled_reg <= 1'b0;
        handing_reg   <= 1'b0;
        // a channel's job is loaded from its request before its settings arrive with the start
        if (job_load) begin
          reacq_reg             <= job_reacq;
          handoff_reg           <= job_handoff;
          channel_reg           <= job_channel;
          generation_reg        <= job_generation;
          rate_reg              <= job_rate;
          detected_reg          <= 1'b0;
          first_bin_reg         <= job_first_bin;
          bin_count_reg         <= job_bin_count;
          bin_step_reg          <= job_bin_step;
          first_block_reg       <= job_first_block;
          block_count_reg       <= job_block_count;
          pairs_reg             <= job_pairs;
          nh_reg                <= job_nh_phase;
          reference_reg         <= job_reference;
          m_replay_data_states  <= job_data_states;
          m_replay_pilot_states <= job_pilot_states;
        end
        if (reacq_refused) state_reg <= STATE_HANDOFF;
        if (job_start) begin
          terms_reg      <= job_terms;
          coherent_reg   <= job_coherent;
          pilot_only_reg <= job_mode[0];
          m_replay_scale <= job_scale;
          state_reg      <= STATE_PHASE_NH;
        end
      end

      // NH phase reduced below Lp
      STATE_PHASE_NH: begin
        if ({1'b0, nh_reg} >= {1'b0, pilot_length}) nh_reg <= nh_reg - pilot_length;
        else state_reg <= STATE_FIRST;
      end

      // the first period follows the frame seen here. A channel's reference
      // is the latest period with its low bits, so one ahead of the frame is
      // moved back in the next clock.
      STATE_FIRST: begin
        if (s_frame_valid) begin
          period_reg <= s_frame_period;
          if (reacq_reg) reference_reg[`DGN_PERIOD_W-1:16] <= s_frame_period[`DGN_PERIOD_W-1:16];
          state_reg <= STATE_GROUP;
        end
      end

      STATE_GROUP: begin
        if (reacq_reg && elapsed[`DGN_PERIOD_W-1])
          reference_reg[`DGN_PERIOD_W-1:16] <= reference_reg[`DGN_PERIOD_W-1:16] - 1'b1;
        bin_reg          <= 8'd0;
        block_reg        <= 10'd0;
        group_bin_reg    <= 8'd0;
        group_block_reg  <= 10'd0;
        slot_reg         <= {PAIR_W{1'b0}};
        committed_reg    <= {PAIR_W{1'b0}};
        term_reg         <= 8'd0;
        capture_reg      <= 7'd0;
        period_reg       <= period_next;
        captures_reg     <= period_next;
        state_reg        <= STATE_BASE;
      end

      // 64 times the first block modulo 2L, where the job's first cell lies
      STATE_BASE: begin
        hi_reg     <= {HI_W{1'b0}};
        lo_reg     <= {LO_W{1'b0}};
        basing_reg <= 1'b1;
        state_reg  <= STATE_PREPARE;
      end

      STATE_BASE_DONE: begin
        offset_base <= remainder_reg;
        basing_reg  <= 1'b0;
        state_reg   <= STATE_PAIR;
      end

      // bin values for every request, a channel's from its rate
      STATE_PAIR: begin
        if (reacq_reg) begin
          hi_reg           <= {HI_W{1'b0}};
          lo_reg           <= {{(LO_W - `DGN_CHIP_W) {1'b0}}, code_length};
          multiplicand_reg <= rate_reg;
          count_reg        <= 6'd14;
          state_reg        <= STATE_CYCLES;
        end else begin
          hi_reg           <= {{(HI_W - 16) {first_bin_reg[15]}}, first_bin_reg};
          lo_reg           <= {{(LO_W - 8) {1'b0}}, bin_reg};
          multiplicand_reg <= {16'd0, bin_step_reg};
          count_reg        <= 6'd8;
          state_reg        <= STATE_FREQUENCY;
        end
      end

      // the product starts from the first bin, so it ends as first + b step
      STATE_FREQUENCY: begin
        if (count_reg == 6'd0) begin
          hi_reg           <= {HI_W{1'b0}};
          lo_reg           <= {{(LO_W - 32) {1'b0}}, CARRIER_PER_HERTZ};
          multiplicand_reg <= {hi_reg[23:0], lo_reg[LO_W-1-:8]};
          count_reg        <= 6'd16;
          state_reg        <= STATE_RATE;
        end
      end

      STATE_RATE: begin
        if (count_reg == 6'd0) begin
          rate_reg         <= {hi_reg[23:0], lo_reg[LO_W-1-:8]};
          hi_reg           <= {HI_W{1'b0}};
          lo_reg           <= {{(LO_W - `DGN_CHIP_W) {1'b0}}, code_length};
          multiplicand_reg <= {hi_reg[23:0], lo_reg[LO_W-1-:8]};
          count_reg        <= 6'd14;
          state_reg        <= STATE_CYCLES;
        end
      end

      // C = rate x 2L is the product by L shifted once, and it waits in the
      // phase register for the phase product
      STATE_CYCLES: begin
        if (count_reg == 6'd0) begin
          phase_reg        <= {hi_reg[16:0], lo_reg[LO_W-1-:14], 1'b0};
          hi_reg           <= {HI_W{1'b0}};
          lo_reg           <= {{(LO_W - `DGN_CHIP_W) {1'b0}}, code_length};
          multiplicand_reg <= CODE_PER_CARRIER;
          count_reg        <= 6'd14;
          state_reg        <= STATE_SCALE;
        end
      end

      // L x 2^32 / 115, then the rate times it
      STATE_SCALE: begin
        if (count_reg == 6'd0) begin
          hi_reg           <= {HI_W{1'b0}};
          lo_reg           <= {hi_reg[25:0], lo_reg[LO_W-1-:14]};
          multiplicand_reg <= rate_reg;
          count_reg        <= 6'd40;
          state_reg        <= STATE_DOPPLER;
        end
      end

      STATE_DOPPLER: begin
        if (count_reg == 6'd0) begin
          hi_reg           <= {HI_W{1'b0}};
          lo_reg           <= {{(LO_W - 32) {1'b0}}, elapsed};
          multiplicand_reg <= {hi_reg[21:0], lo_reg[LO_W-1-:10]};
          count_reg        <= PERIOD_STEPS;
          state_reg        <= STATE_ELAPSED;
        end
      end

      // t D, t = period - reference
      STATE_ELAPSED: begin
        if (count_reg == 6'd0) state_reg <= STATE_PREPARE;
      end

      // the start 64 k - h - c is formed in the adder as ~h + (64 k + 1 - c)
      STATE_PREPARE: begin
        hi_reg           <= ~hi_reg;
        lo_reg[0]        <= 1'b1;
        multiplicand_reg <= start_plus;
        state_reg        <= STATE_WRAP;
      end

      // 64 k - t D / 2^32 rounded to the nearest half chip, divided by 2L,
      // and t modulo Lp
      STATE_WRAP: begin
        if (count_reg == 6'd0) begin
          hi_reg <= {1'b0, elapsed};
          lo_reg[VALUE_W-1:0] <= {{(VALUE_W - HI_W - 1) {step_sum[HI_W]}}, step_sum};
          elapsed_index_reg <= {`DGN_SEC_LENGTH_W{1'b0}};
          count_reg <= VALUE_STEPS + 1'b1;
        end else if (count_reg == VALUE_STEPS + 1'b1) begin
          // the sign bit weighs -2^34, which enters as a remainder of 2L - 1
          // and a quotient of Lp - 1, both congruent to -1
          remainder_reg <= lo_reg[VALUE_W-1] ? samples - 1'b1 : {ADDRESS_W{1'b0}};
          wraps_reg <= lo_reg[VALUE_W-1] ? pilot_length - 1'b1 : {`DGN_SEC_LENGTH_W{1'b0}};
        end else begin
          lo_reg[VALUE_W-1:0] <= {lo_reg[VALUE_W-2:0], 1'b0};
          remainder_reg <= quotient_bit ? remainder_less[ADDRESS_W-1:0] :
                remainder_double[ADDRESS_W-1:0];
          wraps_reg <= wraps_less[`DGN_SEC_LENGTH_W] ? wraps_double[`DGN_SEC_LENGTH_W-1:0] :
                wraps_less[`DGN_SEC_LENGTH_W-1:0];
          if (count_reg <= PERIOD_STEPS) begin
            hi_reg <= {hi_reg[HI_W-2:0], 1'b0};
            elapsed_index_reg <= index_less[`DGN_SEC_LENGTH_W] ?
                  index_double[`DGN_SEC_LENGTH_W-1:0] : index_less[`DGN_SEC_LENGTH_W-1:0];
          end
          if (count_done)
            state_reg <= basing_reg ? STATE_BASE_DONE : handing_reg ? STATE_CODE : STATE_INDEX;
        end
      end

      // t C through the same adder once the division has freed it
      STATE_INDEX: begin
        elapsed_index_reg <= index_now;
        hi_reg            <= {HI_W{1'b0}};
        lo_reg            <= {{(LO_W - 32) {1'b0}}, elapsed};
        multiplicand_reg  <= phase_reg;
        count_reg         <= PERIOD_STEPS;
        state_reg         <= STATE_PHASE;
      end

      STATE_PHASE: begin
        if (count_reg == 6'd0) begin
          phase_reg <= lo_reg[LO_W-1-:32];
          count_reg <= 6'd2;
          state_reg <= STATE_CHIPS;
        end
      end

      // chips n, n - 1 and n - 2, one a clock from the registered index
      STATE_CHIPS: begin
        m_replay_sec      <= {sec_chips[elapsed_index_reg], m_replay_sec[2:1]};
        elapsed_index_reg <= index_before;
        if (count_reg == 6'd0) state_reg <= STATE_WAIT;
      end

      STATE_WAIT: begin
        if (period_open) state_reg <= STATE_OFFER;
      end

      STATE_OFFER: begin
        if (m_replay_ready) state_reg <= STATE_TAKEN;
      end

      // the skip of the request just taken shows in this clock
      STATE_TAKEN: begin
        if (final_capture && slot_last) group_end_reg <= period_next;
        if (skip_event) begin
          skip_seen_event <= 1'b1;
          if (final_capture && slot_reg > committed_reg) committed_reg <= slot_reg;
          bin_reg     <= group_bin_reg;
          block_reg   <= group_block_reg;
          slot_reg    <= {PAIR_W{1'b0}};
          term_reg    <= 8'd0;
          capture_reg <= 7'd0;
          period_reg  <= period_next;
          state_reg   <= STATE_PAIR;
        end else if (!slot_last) begin
          slot_reg  <= slot_next;
          state_reg <= STATE_PAIR;
          if (block_end) begin
            block_reg <= 10'd0;
            bin_reg   <= bin_next;
          end else begin
            block_reg <= block_next;
          end
        end else if (!final_capture) begin
          bin_reg   <= group_bin_reg;
          block_reg <= group_block_reg;
          slot_reg  <= {PAIR_W{1'b0}};
          if (block_last) begin
            term_reg    <= term_next;
            capture_reg <= 7'd0;
          end else begin
            capture_reg <= capture_next;
          end
          period_reg <= period_next;
          state_reg  <= STATE_PAIR;
        end else if (pair_last) begin
          state_reg <= STATE_DRAIN;
        end else begin
          if (block_end) begin
            block_reg       <= 10'd0;
            bin_reg         <= bin_next;
            group_block_reg <= 10'd0;
            group_bin_reg   <= bin_next;
          end else begin
            block_reg       <= block_next;
            group_block_reg <= block_next;
            group_bin_reg   <= bin_reg;
          end
          slot_reg      <= {PAIR_W{1'b0}};
          committed_reg <= {PAIR_W{1'b0}};
          term_reg      <= 8'd0;
          capture_reg   <= 7'd0;
          period_reg    <= period_next;
          state_reg     <= STATE_PAIR;
        end
      end

      // the last cells leave the core before the record, and meanwhile the
      // group's first period is formed as the period after it less K M
      STATE_DRAIN: begin
        if (quiet_reg == 3'd0) begin
          hi_reg           <= {1'b0, group_end_reg};
          lo_reg           <= {{(LO_W - 8) {1'b0}}, terms_reg};
          multiplicand_reg <= 32'd0 - {25'd0, coherent_reg};
          count_reg        <= 6'd8;
        end
        if (quiet_reg == 3'd7) begin
          captures_reg   <= group_end_reg - captures_reg;
          done_event     <= 1'b1;
          done_cancelled <= cancelled_reg;
          state_reg      <= cancelled_reg ? STATE_IDLE : STATE_RECORD;
        end
      end

      // a detected job hands off from its best peak, a channel's undetected
      // one hands off undetected, and the rest end here
      STATE_RECORD: begin
        if (record_done) begin
          detected_reg <= detected;
          if (handoff_reg && detected) begin
            period_reg  <= group_end_reg;
            count_reg   <= ARM_LEAD_STEPS;
            bin_reg     <= best_bin;
            handing_reg <= 1'b1;
            state_reg   <= STATE_ARM_LEAD;
          end else begin
            state_reg <= reacq_reg ? STATE_HANDOFF : STATE_IDLE;
          end
        end
      end

      // arm period, the period after the last capture plus the lead
      STATE_ARM_LEAD: begin
        if (count_reg != 6'd0) period_reg <= period_next;
        else state_reg <= STATE_PAIR;
      end

      // code rate, CODE_NOMINAL plus (r x 37,347,542) >>> 32
      STATE_CODE: begin
        hi_reg           <= {HI_W{1'b0}};
        lo_reg           <= {{(LO_W - 32) {1'b0}}, CODE_PER_CARRIER};
        multiplicand_reg <= {rate_reg[31], rate_reg[31:1]};
        count_reg        <= CODE_STEPS;
        state_reg        <= STATE_CODE_SUM;
      end

      STATE_CODE_SUM: begin
        if (count_reg == 6'd0) begin
          hi_reg           <= {1'b0, code_nominal};
          lo_reg           <= {{(LO_W - 1) {1'b0}}, 1'b1};
          multiplicand_reg <= {{(32 - HI_W + 6) {hi_reg[HI_W-1]}}, hi_reg[HI_W-1:6]};
          count_reg        <= 6'd1;
          state_reg        <= STATE_CODE_DONE;
        end
      end

      STATE_CODE_DONE: begin
        if (count_reg == 6'd0) state_reg <= STATE_HANDOFF;
      end

      STATE_HANDOFF: begin
        if (m_handoff_ready) state_reg <= STATE_IDLE;
      end

      default: state_reg <= STATE_IDLE;
    endcase

    // a cancel or a stop withdraws the request on offer and waits for the core
    if ((withdraw || (stop && searching)) && !(state_reg == STATE_DRAIN && quiet_reg == 3'd7)) begin
      state_reg <= STATE_DRAIN;
      if (withdraw) cancelled_reg <= 1'b1;
    end

    // a channel's job goes stale when the channel's generation moves on after
    // the load, and a host job then hands nothing off; the job file has
    // compared the generation up to the load
    stale_reg <= !job_load && (stale_reg || channel_advanced[channel_reg]);
    if (stale_reg && !reacq_reg && state_reg != STATE_IDLE) handoff_reg <= 1'b0;

    if (!rst_n) begin
      state_reg       <= STATE_IDLE;
      cancelled_reg   <= 1'b0;
      reacq_reg       <= 1'b0;
      handing_reg     <= 1'b0;
      stale_reg       <= 1'b0;
      basing_reg      <= 1'b0;
      skip_seen_event <= 1'b0;
      done_event      <= 1'b0;
      done_cancelled  <= 1'b0;
      count_reg       <= 6'd0;
    end
  end

  assign busy = (state_reg != STATE_IDLE);
  assign reacq = reacq_reg;
  assign channel = channel_reg;

  // handoff values, held from the last arithmetic step
  wire [HI_W:0] code_sum = {hi_reg, lo_reg[LO_W-1]};

  // the record reads the group's first period from the product of the drain
  assign group_period = {hi_reg[23:0], lo_reg[LO_W-1-:8]};

  assign m_handoff_valid = (state_reg == STATE_HANDOFF);
  assign m_handoff_channel = channel_reg;
  assign m_handoff_generation = generation_reg;
  assign m_handoff_detected = detected_reg;
  assign m_handoff_carrier_rate = {rate_reg[31], rate_reg[31:1]};
  assign m_handoff_code_rate = code_sum[HI_W] ? 32'd0 : code_sum[HI_W-1] ? 32'hFFFF_FFFF :
      code_sum[31:0];
  assign m_handoff_arm_time = {period_reg[15:0], remainder_reg, 1'b0};
  assign m_handoff_data_states = m_replay_data_states;
  assign m_handoff_pilot_states = m_replay_pilot_states;

  assign m_replay_valid = (state_reg == STATE_OFFER);
  assign m_replay_period = period_reg;
  assign m_replay_pair = slot_reg;
  assign m_replay_first_term = term_first;
  assign m_replay_last_term = term_last;
  assign m_replay_block_first = block_first;
  assign m_replay_block_last = block_last;
  assign m_replay_coherent = (coherent_reg != 7'd1);
  assign m_replay_pilot_only = pilot_only_reg;
  assign m_replay_tag = {
    final_capture && slot_last, final_capture && (slot_reg < committed_reg), bin_reg, block_reg
  };
  // the remainder stays put until the next request's reduction
  assign m_replay_address = remainder_reg[ADDRESS_W-1:0];
  assign m_replay_rate = rate_reg;
  assign m_replay_phase = phase_reg;

endmodule
