`include "dgn_defs.vh"
`include "dgn_loop_defs.vh"

module dgn_loop_status #(
    parameter ACC_W     = 64,
    parameter RATE_W    = 32,
    parameter DEN_W     = 36,
    parameter MUL_W     = 17,
    parameter MOMENT2_W = 31,
    parameter MOMENT4_W = 54,
    parameter COUNT_W   = 8,
    parameter RUN_W     = 6,
    parameter SHIFT_W   = 5,
    parameter STEP_W    = 6,
    parameter LOG_W     = 13
) (
    input wire [`DGN_LOOP_STATE_W-1:0] state_reg,
    input wire [           STEP_W-1:0] step_reg,
    input wire                         drained,

    input wire signed [     ACC_W-1:0] acc,
    input wire        [     DEN_W-1:0] den_reg,
    input wire        [    RATE_W-1:0] coef_reg,
    input wire        [ MOMENT2_W-1:0] moment2_reg,
    input wire        [ MOMENT4_W-1:0] moment4_reg,
    input wire        [   COUNT_W-1:0] count_reg,
    input wire        [`DGN_CN0_W-1:0] cn0_reg,
    input wire        [     RUN_W-1:0] run_reg,
    input wire                         locked_reg,
    input wire                         phase_hit_reg,
    input wire        [    RATE_W-1:0] lock_config,
    // bits 15:12 of CN0_CONFIG are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [    RATE_W-1:0] cn0_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire signed [     MUL_W-1:0] short_value,
    input wire signed [     MUL_W-1:0] power_value,

    output reg        [`DGN_LOOP_STATE_W-1:0] state_next,
    output reg                                mul_issue,
    output reg                                mul_wait,
    output reg        [   `DGN_LOOP_OP_W-1:0] mul_tag,
    output reg signed [            MUL_W-1:0] mul_a,
    output reg signed [            MUL_W-1:0] mul_b,
    output wire       [            LOG_W-1:0] log_value,

    output reg                         den_load,
    output reg        [     DEN_W-1:0] den_value,
    output reg                         coef_load,
    output reg        [    RATE_W-1:0] coef_value,
    output reg                         hold_load,
    output reg signed [     MUL_W-1:0] hold_value,
    output reg                         moment2_load,
    output reg        [ MOMENT2_W-1:0] moment2_value,
    output reg                         moment4_load,
    output reg        [ MOMENT4_W-1:0] moment4_value,
    output reg                         count_load,
    output reg        [   COUNT_W-1:0] count_value,
    output reg                         cn0_load,
    output reg        [`DGN_CN0_W-1:0] cn0_value,
    output reg                         run_load,
    output reg        [     RUN_W-1:0] run_value,
    output reg                         locked_load,
    output reg                         locked_value,
    output reg                         change_load,
    output reg                         change_value,
    output reg                         phase_hit_load,
    output reg                         phase_hit_value,
    output reg                         shift_load,
    output reg        [   SHIFT_W-1:0] shift_value
);

  localparam STATE_W = `DGN_LOOP_STATE_W;
  localparam OP_W = `DGN_LOOP_OP_W;
  localparam CN0_W = `DGN_CN0_W;
  localparam HALF_W = 16;
  localparam PRODUCT_W = 2 * MUL_W;
  localparam POWER_HIGH_W = 8;
  localparam FACTOR_W = 13;
  localparam [FACTOR_W-1:0] LOCK_UNITY = 13'd4096;
  localparam signed [MUL_W-1:0] LOG_SCALE = 17'sd49321;
  localparam signed [MUL_W-1:0] UNITY = 17'sd1;
  localparam [CN0_W-1:0] CN0_MAX = 16'hFFFF;

  // LOCK_CONFIG and CN0_CONFIG fields
  localparam TEST_W = 12;
  localparam HITS_LSB = 12;
  localparam MISSES_LSB = 18;
  localparam MINIMUM_LSB = 24;
  localparam MINIMUM_W = 8;
  localparam CN0_SHIFT_LSB = 8;
  localparam CN0_SHIFT_W = 4;
  localparam CN0_OFFSET_LSB = 16;

  localparam [OP_W-1:0] OP_LOAD = `DGN_LOOP_OP_LOAD;
  localparam [OP_W-1:0] OP_ADD = `DGN_LOOP_OP_ADD;
  localparam [OP_W-1:0] OP_SUBTRACT = `DGN_LOOP_OP_SUBTRACT;
  localparam [OP_W-1:0] OP_LEFT_ADD = `DGN_LOOP_OP_LEFT_ADD;

  localparam [STATE_W-1:0] PHASE_FACTORS = `DGN_LOOP_PHASE_FACTORS;
  localparam [STATE_W-1:0] PHASE_PRODUCTS = `DGN_LOOP_PHASE_PRODUCTS;
  localparam [STATE_W-1:0] PHASE_TEST = `DGN_LOOP_PHASE_TEST;
  localparam [STATE_W-1:0] MOMENT_SHIFT = `DGN_LOOP_MOMENT_SHIFT;
  localparam [STATE_W-1:0] MOMENT_POWER = `DGN_LOOP_MOMENT_POWER;
  localparam [STATE_W-1:0] MOMENT_S2 = `DGN_LOOP_MOMENT_S2;
  localparam [STATE_W-1:0] MOMENT_S4 = `DGN_LOOP_MOMENT_S4;
  localparam [STATE_W-1:0] MOMENT_COUNT = `DGN_LOOP_MOMENT_COUNT;
  localparam [STATE_W-1:0] ESTIMATE_D = `DGN_LOOP_ESTIMATE_D;
  localparam [STATE_W-1:0] ESTIMATE_SIGN = `DGN_LOOP_ESTIMATE_SIGN;
  localparam [STATE_W-1:0] ROOT = `DGN_LOOP_ROOT;
  localparam [STATE_W-1:0] ROOT_LOAD = `DGN_LOOP_ROOT_LOAD;
  localparam [STATE_W-1:0] LOG_ROOT = `DGN_LOOP_LOG_ROOT;
  localparam [STATE_W-1:0] ERROR_LOAD = `DGN_LOOP_ERROR_LOAD;
  localparam [STATE_W-1:0] ERROR_SUBTRACT = `DGN_LOOP_ERROR_SUBTRACT;
  localparam [STATE_W-1:0] ERROR_TEST = `DGN_LOOP_ERROR_TEST;
  localparam [STATE_W-1:0] LOG_ERROR = `DGN_LOOP_LOG_ERROR;
  localparam [STATE_W-1:0] LOG_DIFFERENCE = `DGN_LOOP_LOG_DIFFERENCE;
  localparam [STATE_W-1:0] SCALE = `DGN_LOOP_SCALE;
  localparam [STATE_W-1:0] ESTIMATE_STORE = `DGN_LOOP_ESTIMATE_STORE;
  localparam [STATE_W-1:0] MOMENT_RESTART = `DGN_LOOP_MOMENT_RESTART;
  localparam [STATE_W-1:0] LOCK_UPDATE = `DGN_LOOP_LOCK_UPDATE;
  localparam [STATE_W-1:0] WRITE_LOCK = `DGN_LOOP_WRITE_LOCK;

  // settings read after the rate write
  wire [TEST_W-1:0] lock_test = lock_config[TEST_W-1:0];
  wire [RUN_W-1:0] lock_hits = lock_config[HITS_LSB+:RUN_W];
  wire [RUN_W-1:0] lock_misses = lock_config[MISSES_LSB+:RUN_W];
  wire [MINIMUM_W-1:0] lock_minimum = lock_config[MINIMUM_LSB+:MINIMUM_W];
  wire [COUNT_W-1:0] cn0_jobs = cn0_config[COUNT_W-1:0];
  wire [CN0_SHIFT_W-1:0] cn0_shift = cn0_config[CN0_SHIFT_LSB+:CN0_SHIFT_W];
  wire signed [CN0_W-1:0] cn0_offset = cn0_config[CN0_OFFSET_LSB+:CN0_W];
  wire [FACTOR_W-1:0] factor_in_phase = LOCK_UNITY - {1'b0, lock_test};
  wire [FACTOR_W-1:0] factor_quadrature = LOCK_UNITY + {1'b0, lock_test};

  // digits of the lock test factors, the moments and the power
  wire signed [MUL_W-1:0] in_phase_high = {{(MUL_W - 13) {den_reg[28]}}, den_reg[28:16]};
  wire signed [MUL_W-1:0] in_phase_low = {1'b0, den_reg[HALF_W-1:0]};
  wire signed [MUL_W-1:0] quadrature_high = {{(MUL_W - 13) {coef_reg[28]}}, coef_reg[28:16]};
  wire signed [MUL_W-1:0] quadrature_low = {1'b0, coef_reg[HALF_W-1:0]};
  wire signed [MUL_W-1:0] power_high = {
    {(MUL_W - POWER_HIGH_W) {1'b0}}, den_reg[HALF_W+:POWER_HIGH_W]
  };
  wire signed [MUL_W-1:0] power_low = {1'b0, den_reg[HALF_W-1:0]};
  wire signed [MUL_W-1:0] moment4_digit3 = {{(MUL_W - 6) {1'b0}}, moment4_reg[3*HALF_W+:6]};
  wire signed [MUL_W-1:0] moment4_digit2 = {1'b0, moment4_reg[2*HALF_W+:HALF_W]};
  wire signed [MUL_W-1:0] moment4_digit1 = {1'b0, moment4_reg[HALF_W+:HALF_W]};
  wire signed [MUL_W-1:0] moment4_digit0 = {1'b0, moment4_reg[HALF_W-1:0]};
  wire signed [MUL_W-1:0] moment2_high = {2'b00, moment2_reg[MOMENT2_W-1:HALF_W]};
  wire signed [MUL_W-1:0] moment2_high_double = {1'b0, moment2_reg[MOMENT2_W-1:HALF_W], 1'b0};
  wire signed [MUL_W-1:0] moment2_low = {1'b0, moment2_reg[HALF_W-1:0]};
  wire signed [MUL_W-1:0] jobs_value = {{(MUL_W - COUNT_W) {1'b0}}, cn0_jobs};

  // logarithm of a value shifted up until its top bit is set
  wire [7:0] log_fraction;

  dgn_loop_log_table u_log_table (
      .mantissa(acc[30:25]),
      .fraction(log_fraction)
  );

  assign log_value = {~step_reg[4:0], log_fraction};

  // square root step
  wire [DEN_W-1:0] root_remainder = {den_reg[DEN_W-3:0], acc[ACC_W-1:ACC_W-2]};
  wire [DEN_W:0] root_difference = {1'b0, root_remainder} -
      {{(DEN_W - RATE_W - 1) {1'b0}}, coef_reg, 2'b01};
  wire root_fits = !root_difference[DEN_W];

  // final estimate from the scaled logarithm ratio
  wire signed [CN0_W:0] estimate_sum = $signed(acc[PRODUCT_W-1:PRODUCT_W-CN0_W]) + cn0_offset;
  wire [CN0_W-1:0] estimate_clamped = estimate_sum[CN0_W] ? {CN0_W{1'b0}} : estimate_sum[CN0_W-1:0];

  // decisions
  wire error_positive = !acc[ACC_W-1] && (|acc[RATE_W-1:0]);
  wire [COUNT_W:0] count_up = {1'b0, count_reg} + 1'b1;
  wire lock_hit = phase_hit_reg && (cn0_reg[CN0_W-1:4] >= {4'd0, lock_minimum});
  wire [RUN_W-1:0] run_up = (&run_reg) ? run_reg : run_reg + 1'b1;
  wire [RUN_W-1:0] run_needed = locked_reg ? lock_misses : lock_hits;

  // one step per clock, with the register loads for the proc to apply
  always @(*) begin
    state_next      = state_reg;
    mul_issue       = 1'b0;
    mul_wait        = 1'b0;
    mul_tag         = OP_ADD;
    mul_a           = short_value;
    mul_b           = short_value;
    den_load        = 1'b0;
    den_value       = den_reg;
    coef_load       = 1'b0;
    coef_value      = coef_reg;
    hold_load       = 1'b0;
    hold_value      = {MUL_W{1'b0}};
    moment2_load    = 1'b0;
    moment2_value   = moment2_reg;
    moment4_load    = 1'b0;
    moment4_value   = moment4_reg;
    count_load      = 1'b0;
    count_value     = count_reg;
    cn0_load        = 1'b0;
    cn0_value       = cn0_reg;
    run_load        = 1'b0;
    run_value       = run_reg;
    locked_load     = 1'b0;
    locked_value    = locked_reg;
    change_load     = 1'b0;
    change_value    = 1'b0;
    phase_hit_load  = 1'b0;
    phase_hit_value = 1'b0;
    shift_load      = 1'b0;
    shift_value     = {SHIFT_W{1'b0}};

    case (state_reg)
      PHASE_FACTORS: begin
        mul_tag = OP_LOAD;
        mul_b    = step_reg[1] ? {{(MUL_W - FACTOR_W) {1'b0}}, factor_quadrature} :
            {{(MUL_W - FACTOR_W) {1'b0}}, factor_in_phase};
        mul_issue = step_reg == 6'd0 || step_reg == 6'd2;
        mul_wait = step_reg == 6'd1 || step_reg == 6'd3;
        if (step_reg == 6'd2) begin
          den_load  = 1'b1;
          den_value = acc[DEN_W-1:0];
        end
        if (step_reg == 6'd4) begin
          coef_load  = 1'b1;
          coef_value = acc[RATE_W-1:0];
          state_next = PHASE_PRODUCTS;
        end
      end
      PHASE_PRODUCTS: begin
        case (step_reg)
          6'd0: begin
            mul_tag = OP_LOAD;
            mul_b   = in_phase_high;
          end
          6'd1: begin
            mul_tag = OP_SUBTRACT;
            mul_b   = quadrature_high;
          end
          6'd2: begin
            mul_tag = OP_LEFT_ADD;
            mul_b   = in_phase_low;
          end
          default: begin
            mul_tag = OP_SUBTRACT;
            mul_b   = quadrature_low;
          end
        endcase
        mul_issue = step_reg < 6'd4;
        if (step_reg > 6'd3 && drained) state_next = PHASE_TEST;
      end
      PHASE_TEST: begin
        phase_hit_load  = 1'b1;
        phase_hit_value = !acc[ACC_W-1];
        state_next      = (cn0_jobs != {COUNT_W{1'b0}}) ? MOMENT_SHIFT : MOMENT_RESTART;
      end

      // moments of the prompt power
      MOMENT_SHIFT: begin
        shift_load  = 1'b1;
        shift_value = {1'b0, cn0_shift};
        state_next  = MOMENT_POWER;
      end
      MOMENT_POWER: begin
        mul_a     = power_value;
        mul_b     = power_value;
        mul_tag   = step_reg[0] ? OP_ADD : OP_LOAD;
        mul_issue = step_reg < 6'd2;
        if (step_reg > 6'd1 && drained) state_next = MOMENT_S2;
      end
      MOMENT_S2: begin
        if (step_reg == 6'd0) begin
          den_load  = 1'b1;
          den_value = acc[DEN_W-1:0];
        end else begin
          moment2_load = 1'b1;
          moment2_value = acc[MOMENT2_W-1:0];
          state_next = MOMENT_S4;
        end
      end
      MOMENT_S4: begin
        mul_issue = step_reg < 6'd8;
        case (step_reg)
          6'd0: begin
            mul_tag = OP_LOAD;
            mul_a   = moment4_digit3;
            mul_b   = UNITY;
          end
          6'd1: begin
            mul_tag = OP_LEFT_ADD;
            mul_a   = moment4_digit2;
            mul_b   = UNITY;
          end
          6'd2: begin
            mul_a = power_high;
            mul_b = power_high;
          end
          6'd3: begin
            mul_tag = OP_LEFT_ADD;
            mul_a   = moment4_digit1;
            mul_b   = UNITY;
          end
          6'd4, 6'd5: begin
            mul_a = power_high;
            mul_b = power_low;
          end
          6'd6: begin
            mul_tag = OP_LEFT_ADD;
            mul_a   = moment4_digit0;
            mul_b   = UNITY;
          end
          default: begin
            mul_a = power_low;
            mul_b = power_low;
          end
        endcase
        if (step_reg > 6'd7 && drained) state_next = MOMENT_COUNT;
      end
      MOMENT_COUNT: begin
        moment4_load = 1'b1;
        moment4_value = acc[MOMENT4_W-1:0];
        count_load = 1'b1;
        count_value = count_up[COUNT_W-1:0];
        state_next = (count_up >= {1'b0, cn0_jobs}) ? ESTIMATE_D : LOCK_UPDATE;
      end

      // estimate, from minus D = N S4 - 2 S2^2 in 16-bit digits
      ESTIMATE_D: begin
        mul_issue = step_reg < 6'd9;
        mul_tag   = OP_SUBTRACT;
        mul_a     = jobs_value;
        case (step_reg)
          6'd0: begin
            mul_tag = OP_LOAD;
            mul_b   = moment4_digit3;
          end
          6'd1: begin
            mul_tag = OP_LEFT_ADD;
            mul_b   = moment4_digit2;
          end
          6'd2: begin
            mul_a = moment2_high;
            mul_b = moment2_high_double;
          end
          6'd3: begin
            mul_tag = OP_LEFT_ADD;
            mul_b   = moment4_digit1;
          end
          6'd4, 6'd5: begin
            mul_a = moment2_high_double;
            mul_b = moment2_low;
          end
          6'd6: begin
            mul_tag = OP_LEFT_ADD;
            mul_b   = moment4_digit0;
          end
          default: begin
            mul_a = moment2_low;
            mul_b = moment2_low;
          end
        endcase
        if (step_reg > 6'd8 && drained) state_next = ESTIMATE_SIGN;
      end
      ESTIMATE_SIGN: begin
        if (!acc[ACC_W-1]) begin
          cn0_load   = 1'b1;
          cn0_value  = {CN0_W{1'b0}};
          state_next = MOMENT_RESTART;
        end else begin
          den_load   = 1'b1;
          den_value  = {DEN_W{1'b0}};
          coef_load  = 1'b1;
          coef_value = {RATE_W{1'b0}};
          state_next = ROOT;
        end
      end
      ROOT: begin
        den_load   = 1'b1;
        den_value  = root_fits ? root_difference[DEN_W-1:0] : root_remainder;
        coef_load  = 1'b1;
        coef_value = {coef_reg[RATE_W-2:0], root_fits};
        if (step_reg == 6'd31) state_next = ROOT_LOAD;
      end
      ROOT_LOAD:      state_next = LOG_ROOT;
      LOG_ROOT: begin
        if (acc[RATE_W-1]) begin
          hold_load  = 1'b1;
          hold_value = {{(MUL_W - LOG_W) {1'b0}}, log_value};
          state_next = ERROR_LOAD;
        end
      end
      ERROR_LOAD:     state_next = ERROR_SUBTRACT;
      ERROR_SUBTRACT: state_next = ERROR_TEST;
      ERROR_TEST: begin
        if (error_positive) begin
          state_next = LOG_ERROR;
        end else begin
          cn0_load   = 1'b1;
          cn0_value  = CN0_MAX;
          state_next = MOMENT_RESTART;
        end
      end
      LOG_ERROR:      if (acc[RATE_W-1]) state_next = LOG_DIFFERENCE;
      LOG_DIFFERENCE: state_next = SCALE;
      SCALE: begin
        mul_issue = step_reg == 6'd0;
        mul_tag   = OP_LOAD;
        mul_a     = acc[MUL_W-1:0];
        mul_b     = LOG_SCALE;
        if (step_reg > 6'd0 && drained) state_next = ESTIMATE_STORE;
      end
      ESTIMATE_STORE: begin
        cn0_load   = 1'b1;
        cn0_value  = estimate_clamped;
        state_next = MOMENT_RESTART;
      end
      MOMENT_RESTART: begin
        moment2_load = 1'b1;
        moment2_value = {MOMENT2_W{1'b0}};
        moment4_load = 1'b1;
        moment4_value = {MOMENT4_W{1'b0}};
        count_load = 1'b1;
        count_value = {COUNT_W{1'b0}};
        state_next = LOCK_UPDATE;
      end

      // lock with hit and miss runs, where a count of 0 turns its change off
      LOCK_UPDATE: begin
        if (locked_reg == lock_hit) begin
          run_load  = 1'b1;
          run_value = {RUN_W{1'b0}};
        end else if (run_needed != {RUN_W{1'b0}} && run_up >= run_needed) begin
          locked_load = 1'b1;
          locked_value = lock_hit;
          run_load = 1'b1;
          run_value = {RUN_W{1'b0}};
          change_load = 1'b1;
          change_value = 1'b1;
        end else begin
          run_load  = 1'b1;
          run_value = run_up;
        end
        state_next = WRITE_LOCK;
      end
      default: ;
    endcase
  end

endmodule
