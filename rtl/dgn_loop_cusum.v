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

      // cusum on the data minus pilot phase, with the accumulator steps planned in
      // dgn_loop_operation
      CUSUM_DIFFERENCE: begin
        if (step_reg > 6'd3) begin
          carrier_rate_load  = 1'b1;
          carrier_rate_value = acc[RATE_W-1:0];
          state_next         = toggled_reg ? CUSUM_ERROR : CUSUM_POSITIVE;
        end
      end
      CUSUM_POSITIVE, CUSUM_NEGATIVE: begin
        if (step_reg > 6'd3) begin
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
      end
      READ_THRESHOLD: if (ram_grant) state_next = CUSUM_TEST;
      CUSUM_TEST: begin
        if (step_reg == 6'd2) begin
          crossed_load  = 1'b1;
          crossed_value = !acc[ACC_W-1];
        end
        if (step_reg > 6'd3) begin
          state_next = (crossed_reg || !acc[ACC_W-1]) ? CUSUM_TOGGLE : CUSUM_ERROR;
        end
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
        if (step_reg == 6'd0 && !dd_small) state_next = WRITE_GP;
        if (step_reg > 6'd2) begin
          angle_load  = 1'b1;
          angle_value = acc[ANGLE_W-1:0];
          state_next  = WRITE_GP;
        end
      end
      default:        ;
    endcase
  end

endmodule
