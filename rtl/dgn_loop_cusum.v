`include "dgn_loop_defs.vh"

module dgn_loop_cusum #(
    parameter ACC_W     = 64,
    parameter RATE_W    = 32,
    parameter MOMENT2_W = 31,
    parameter MOMENT4_W = 54,
    parameter ANGLE_W   = 26,
    parameter STEP_W    = 6
) (
    input wire        [`DGN_LOOP_STATE_W-1:0] state_reg,
    input wire        [           STEP_W-1:0] step_reg,
    input wire                                ram_grant,
    input wire signed [            ACC_W-1:0] acc,
    input wire        [           RATE_W-1:0] carrier_rate_reg,
    input wire                                toggled_reg,
    input wire                                crossed_reg,
    input wire                                h_reg,

    output reg [`DGN_LOOP_STATE_W-1:0] state_next,
    output reg [   `DGN_LOOP_OP_W-1:0] acc_op,
    output reg [`DGN_LOOP_SOURCE_W-1:0] acc_source,

    output reg carrier_rate_load,
    output reg [RATE_W-1:0] carrier_rate_value,
    output reg moment2_load,
    output reg [MOMENT2_W-1:0] moment2_value,
    output reg moment4_load,
    output reg [MOMENT4_W-1:0] moment4_value,
    output reg crossed_load,
    output reg crossed_value,
    output reg h_load,
    output reg h_value,
    output reg toggled_load,
    output reg toggled_value,
    output reg angle_load,
    output reg [ANGLE_W-1:0] angle_value
);

  localparam STATE_W = `DGN_LOOP_STATE_W;
  localparam OP_W = `DGN_LOOP_OP_W;
  localparam SOURCE_W = `DGN_LOOP_SOURCE_W;

  localparam [OP_W-1:0] OP_ADD = `DGN_LOOP_OP_ADD;
  localparam [OP_W-1:0] OP_HALVE = `DGN_LOOP_OP_HALVE;
  localparam [OP_W-1:0] OP_HOLD = `DGN_LOOP_OP_HOLD;
  localparam [OP_W-1:0] OP_LIMIT = `DGN_LOOP_OP_LIMIT;
  localparam [OP_W-1:0] OP_LOAD = `DGN_LOOP_OP_LOAD;
  localparam [OP_W-1:0] OP_SUBTRACT = `DGN_LOOP_OP_SUBTRACT;
  localparam [OP_W-1:0] OP_WRAP = `DGN_LOOP_OP_WRAP;
  localparam [SOURCE_W-1:0] SOURCE_ANGLE = `DGN_LOOP_SOURCE_ANGLE;
  localparam [SOURCE_W-1:0] SOURCE_CARRIER_RATE = `DGN_LOOP_SOURCE_CARRIER_RATE;
  localparam [SOURCE_W-1:0] SOURCE_COEF = `DGN_LOOP_SOURCE_COEF;
  localparam [SOURCE_W-1:0] SOURCE_HALF_CYCLE = `DGN_LOOP_SOURCE_HALF_CYCLE;
  localparam [SOURCE_W-1:0] SOURCE_MOMENT2 = `DGN_LOOP_SOURCE_MOMENT2;
  localparam [SOURCE_W-1:0] SOURCE_MOMENT4 = `DGN_LOOP_SOURCE_MOMENT4;
  localparam [SOURCE_W-1:0] SOURCE_Z = `DGN_LOOP_SOURCE_Z;
  localparam [SOURCE_W-1:0] SOURCE_ZERO = `DGN_LOOP_SOURCE_ZERO;
  localparam [STATE_W-1:0] CUSUM_DIFFERENCE = `DGN_LOOP_CUSUM_DIFFERENCE;
  localparam [STATE_W-1:0] CUSUM_ERROR = `DGN_LOOP_CUSUM_ERROR;
  localparam [STATE_W-1:0] CUSUM_NEGATIVE = `DGN_LOOP_CUSUM_NEGATIVE;
  localparam [STATE_W-1:0] CUSUM_POSITIVE = `DGN_LOOP_CUSUM_POSITIVE;
  localparam [STATE_W-1:0] CUSUM_TEST = `DGN_LOOP_CUSUM_TEST;
  localparam [STATE_W-1:0] CUSUM_TOGGLE = `DGN_LOOP_CUSUM_TOGGLE;
  localparam [STATE_W-1:0] READ_DRIFT = `DGN_LOOP_READ_DRIFT;
  localparam [STATE_W-1:0] READ_THRESHOLD = `DGN_LOOP_READ_THRESHOLD;
  localparam [STATE_W-1:0] WRITE_GP = `DGN_LOOP_WRITE_GP;
  // dd within an eighth of a cycle
  wire dd_small = (~|carrier_rate_reg[RATE_W-1:21]) ||
      ((&carrier_rate_reg[RATE_W-1:21]) && (|carrier_rate_reg[20:0]));

  always @(*) begin
    state_next         = state_reg;
    acc_op             = OP_HOLD;
    acc_source         = SOURCE_ZERO;
    carrier_rate_load  = 1'b0;
    carrier_rate_value = acc[RATE_W-1:0];
    moment2_load       = 1'b0;
    moment2_value      = {MOMENT2_W{1'b0}};
    moment4_load       = 1'b0;
    moment4_value      = {MOMENT4_W{1'b0}};
    crossed_load       = 1'b0;
    crossed_value      = 1'b0;
    h_load             = 1'b0;
    h_value            = 1'b0;
    toggled_load       = 1'b0;
    toggled_value      = 1'b0;
    angle_load         = 1'b0;
    angle_value        = acc[ANGLE_W-1:0];

    case (state_reg)
      READ_DRIFT: if (ram_grant) state_next = CUSUM_DIFFERENCE;

      // cusum on the data minus pilot phase
      CUSUM_DIFFERENCE: begin
        case (step_reg)
          6'd0: begin
            acc_op     = OP_LOAD;
            acc_source = SOURCE_Z;
          end
          6'd1: begin
            acc_op     = OP_ADD;
            acc_source = SOURCE_HALF_CYCLE;
          end
          6'd2: begin
            acc_op     = OP_SUBTRACT;
            acc_source = SOURCE_ANGLE;
          end
          6'd3: acc_op = OP_WRAP;
          default: begin
            carrier_rate_load  = 1'b1;
            carrier_rate_value = acc[RATE_W-1:0];
            state_next         = toggled_reg ? CUSUM_ERROR : CUSUM_POSITIVE;
          end
        endcase
      end
      CUSUM_POSITIVE, CUSUM_NEGATIVE: begin
        case (step_reg)
          6'd0: begin
            acc_op     = OP_LOAD;
            acc_source = (state_reg == CUSUM_POSITIVE) ? SOURCE_MOMENT2 : SOURCE_MOMENT4;
          end
          6'd1: begin
            acc_op     = (state_reg == CUSUM_POSITIVE) ? OP_ADD : OP_SUBTRACT;
            acc_source = SOURCE_CARRIER_RATE;
          end
          6'd2: begin
            acc_op     = OP_SUBTRACT;
            acc_source = SOURCE_COEF;
          end
          6'd3: acc_op = OP_LIMIT;
          default: begin
            if (state_reg == CUSUM_POSITIVE) begin
              moment2_load = 1'b1;
              moment2_value = acc[MOMENT2_W-1:0];
              state_next = CUSUM_NEGATIVE;
            end else begin
              moment4_load = 1'b1;
              moment4_value = {{(MOMENT4_W - MOMENT2_W) {1'b0}}, acc[MOMENT2_W-1:0]};
              state_next = READ_THRESHOLD;
            end
          end
        endcase
      end
      READ_THRESHOLD: if (ram_grant) state_next = CUSUM_TEST;
      CUSUM_TEST: begin
        case (step_reg)
          6'd0: begin
            acc_op     = OP_LOAD;
            acc_source = SOURCE_MOMENT2;
          end
          6'd1, 6'd3: begin
            acc_op     = OP_SUBTRACT;
            acc_source = SOURCE_COEF;
          end
          6'd2: begin
            crossed_load  = 1'b1;
            crossed_value = !acc[ACC_W-1];
            acc_op        = OP_LOAD;
            acc_source    = SOURCE_MOMENT4;
          end
          default: state_next = (crossed_reg || !acc[ACC_W-1]) ? CUSUM_TOGGLE : CUSUM_ERROR;
        endcase
      end
      CUSUM_TOGGLE: begin
        h_load = 1'b1;
        h_value = !h_reg;
        moment2_load = 1'b1;
        moment2_value = {MOMENT2_W{1'b0}};
        moment4_load = 1'b1;
        moment4_value = {MOMENT4_W{1'b0}};
        toggled_load = 1'b1;
        toggled_value = 1'b1;
        state_next = CUSUM_DIFFERENCE;
      end
      // mean of the two errors across the wrap: ep + (dd >>> 1)
      CUSUM_ERROR: begin
        case (step_reg)
          6'd0: begin
            acc_op     = OP_LOAD;
            acc_source = SOURCE_CARRIER_RATE;
            if (!dd_small) state_next = WRITE_GP;
          end
          6'd1: acc_op = OP_HALVE;
          6'd2: begin
            acc_op     = OP_ADD;
            acc_source = SOURCE_ANGLE;
          end
          default: begin
            angle_load  = 1'b1;
            angle_value = acc[ANGLE_W-1:0];
            state_next  = WRITE_GP;
          end
        endcase
      end
      default:        ;
    endcase
  end

endmodule
