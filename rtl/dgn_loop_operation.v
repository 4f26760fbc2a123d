`include "dgn_loop_defs.vh"

module dgn_loop_operation #(
    parameter ACC_W  = 64,
    parameter RATE_W = 32,
    parameter STEP_W = 6
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [`DGN_LOOP_STATE_W-1:0] state_reg,
    input wire [           STEP_W-1:0] step_reg,
    input wire                         ram_grant,
    input wire                         drained,
    input wire                         is_init,
    input wire                         is_fll,
    input wire                         is_resume,
    input wire                         code_only,
    input wire                         dual_carrier,
    input wire                         carrier_aided,
    input wire                         toggled_reg,
    input wire                         crossed_reg,
    input wire [           RATE_W-1:0] carrier_rate_reg,
    input wire                         product_next_valid,
    input wire [   `DGN_LOOP_OP_W-1:0] product_next_tag,

    input wire signed [ACC_W-1:0] acc,

    output wire [    `DGN_LOOP_OP_W-1:0] op,
    output wire [`DGN_LOOP_SOURCE_W-1:0] source
);

  localparam STATE_W = `DGN_LOOP_STATE_W;
  localparam OP_W = `DGN_LOOP_OP_W;
  localparam SOURCE_W = `DGN_LOOP_SOURCE_W;

  localparam [OP_W-1:0] OP_HOLD = `DGN_LOOP_OP_HOLD;
  localparam [OP_W-1:0] OP_LOAD = `DGN_LOOP_OP_LOAD;
  localparam [OP_W-1:0] OP_ADD = `DGN_LOOP_OP_ADD;
  localparam [OP_W-1:0] OP_SUBTRACT = `DGN_LOOP_OP_SUBTRACT;
  localparam [OP_W-1:0] OP_REVERSE = `DGN_LOOP_OP_REVERSE;
  localparam [OP_W-1:0] OP_SATURATE = `DGN_LOOP_OP_SATURATE;
  localparam [OP_W-1:0] OP_WRAP = `DGN_LOOP_OP_WRAP;
  localparam [OP_W-1:0] OP_LIMIT = `DGN_LOOP_OP_LIMIT;
  localparam [OP_W-1:0] OP_HALVE = `DGN_LOOP_OP_HALVE;
  localparam [OP_W-1:0] OP_DOUBLE = `DGN_LOOP_OP_DOUBLE;
  localparam [OP_W-1:0] OP_QUADRUPLE = `DGN_LOOP_OP_QUADRUPLE;

  localparam [SOURCE_W-1:0] SOURCE_ZERO = `DGN_LOOP_SOURCE_ZERO;
  localparam [SOURCE_W-1:0] SOURCE_READ = `DGN_LOOP_SOURCE_READ;
  localparam [SOURCE_W-1:0] SOURCE_CARRIER_AIDING = `DGN_LOOP_SOURCE_CARRIER_AIDING;
  localparam [SOURCE_W-1:0] SOURCE_CODE_AIDING = `DGN_LOOP_SOURCE_CODE_AIDING;
  localparam [SOURCE_W-1:0] SOURCE_NOMINAL = `DGN_LOOP_SOURCE_NOMINAL;
  localparam [SOURCE_W-1:0] SOURCE_CODE_RATE = `DGN_LOOP_SOURCE_CODE_RATE;
  localparam [SOURCE_W-1:0] SOURCE_INIT_CARRIER = `DGN_LOOP_SOURCE_INIT_CARRIER;
  localparam [SOURCE_W-1:0] SOURCE_INIT_CODE = `DGN_LOOP_SOURCE_INIT_CODE;
  localparam [SOURCE_W-1:0] SOURCE_Z = `DGN_LOOP_SOURCE_Z;
  localparam [SOURCE_W-1:0] SOURCE_ANGLE = `DGN_LOOP_SOURCE_ANGLE;
  localparam [SOURCE_W-1:0] SOURCE_HALF_CYCLE = `DGN_LOOP_SOURCE_HALF_CYCLE;
  localparam [SOURCE_W-1:0] SOURCE_COEF = `DGN_LOOP_SOURCE_COEF;
  localparam [SOURCE_W-1:0] SOURCE_CARRIER_RATE = `DGN_LOOP_SOURCE_CARRIER_RATE;
  localparam [SOURCE_W-1:0] SOURCE_MOMENT2 = `DGN_LOOP_SOURCE_MOMENT2;
  localparam [SOURCE_W-1:0] SOURCE_MOMENT4 = `DGN_LOOP_SOURCE_MOMENT4;
  localparam [SOURCE_W-1:0] SOURCE_HOLD = `DGN_LOOP_SOURCE_HOLD;
  localparam [SOURCE_W-1:0] SOURCE_LOG = `DGN_LOOP_SOURCE_LOG;
  localparam [SOURCE_W-1:0] SOURCE_PRODUCT = `DGN_LOOP_SOURCE_PRODUCT;

  localparam [STATE_W-1:0] READ_CODE_AIDING = `DGN_LOOP_READ_CODE_AIDING;
  localparam [STATE_W-1:0] READ_W1C = `DGN_LOOP_READ_W1C;
  localparam [STATE_W-1:0] READ_W2C = `DGN_LOOP_READ_W2C;
  localparam [STATE_W-1:0] READ_W1D = `DGN_LOOP_READ_W1D;
  localparam [STATE_W-1:0] READ_LOCK = `DGN_LOOP_READ_LOCK;
  localparam [STATE_W-1:0] READ_DRIFT = `DGN_LOOP_READ_DRIFT;
  localparam [STATE_W-1:0] CUSUM_DIFFERENCE = `DGN_LOOP_CUSUM_DIFFERENCE;
  localparam [STATE_W-1:0] CUSUM_POSITIVE = `DGN_LOOP_CUSUM_POSITIVE;
  localparam [STATE_W-1:0] CUSUM_NEGATIVE = `DGN_LOOP_CUSUM_NEGATIVE;
  localparam [STATE_W-1:0] READ_THRESHOLD = `DGN_LOOP_READ_THRESHOLD;
  localparam [STATE_W-1:0] CUSUM_TEST = `DGN_LOOP_CUSUM_TEST;
  localparam [STATE_W-1:0] CUSUM_TOGGLE = `DGN_LOOP_CUSUM_TOGGLE;
  localparam [STATE_W-1:0] CUSUM_ERROR = `DGN_LOOP_CUSUM_ERROR;
  localparam [STATE_W-1:0] STORE_W1C = `DGN_LOOP_STORE_W1C;
  localparam [STATE_W-1:0] FLL_RATE = `DGN_LOOP_FLL_RATE;
  localparam [STATE_W-1:0] ADD_OUT_C = `DGN_LOOP_ADD_OUT_C;
  localparam [STATE_W-1:0] CLAMP_OUT_C = `DGN_LOOP_CLAMP_OUT_C;
  localparam [STATE_W-1:0] STORE_OUT_D = `DGN_LOOP_STORE_OUT_D;
  localparam [STATE_W-1:0] MULTIPLY_AID = `DGN_LOOP_MULTIPLY_AID;
  localparam [STATE_W-1:0] ADD_CODE_AIDING = `DGN_LOOP_ADD_CODE_AIDING;
  localparam [STATE_W-1:0] ADD_NOMINAL = `DGN_LOOP_ADD_NOMINAL;
  localparam [STATE_W-1:0] INIT_LOAD_CARRIER = `DGN_LOOP_INIT_LOAD_CARRIER;
  localparam [STATE_W-1:0] INIT_STORE_W1C = `DGN_LOOP_INIT_STORE_W1C;
  localparam [STATE_W-1:0] READ_W2C_NEW = `DGN_LOOP_READ_W2C_NEW;
  localparam [STATE_W-1:0] READ_W1C_NEW = `DGN_LOOP_READ_W1C_NEW;
  localparam [STATE_W-1:0] READ_W1D_NEW = `DGN_LOOP_READ_W1D_NEW;
  localparam [STATE_W-1:0] MOMENT_POWER = `DGN_LOOP_MOMENT_POWER;
  localparam [STATE_W-1:0] ESTIMATE_D = `DGN_LOOP_ESTIMATE_D;
  localparam [STATE_W-1:0] ESTIMATE_SIGN = `DGN_LOOP_ESTIMATE_SIGN;
  localparam [STATE_W-1:0] ROOT = `DGN_LOOP_ROOT;
  localparam [STATE_W-1:0] ROOT_LOAD = `DGN_LOOP_ROOT_LOAD;
  localparam [STATE_W-1:0] LOG_ROOT = `DGN_LOOP_LOG_ROOT;
  localparam [STATE_W-1:0] ERROR_LOAD = `DGN_LOOP_ERROR_LOAD;
  localparam [STATE_W-1:0] ERROR_TEST = `DGN_LOOP_ERROR_TEST;
  localparam [STATE_W-1:0] LOG_ERROR = `DGN_LOOP_LOG_ERROR;

  // dd within an eighth of a cycle, as the CUSUM decides it
  wire dd_small = (~|carrier_rate_reg[RATE_W-1:21]) ||
      ((&carrier_rate_reg[RATE_W-1:21]) && (|carrier_rate_reg[20:0]));
  wire acc_negative = acc[ACC_W-1];
  wire acc_top = acc[RATE_W-1];
  wire error_positive = !acc_negative && (|acc[RATE_W-1:0]);

  // operation of the next clock's step, from the step that the current one enters or else the
  // next step of the current state
  reg [OP_W-1:0] op_next;
  reg [SOURCE_W-1:0] source_next;
  reg sign_test_next;
  reg root_test_next;
  reg log_test_next;

  always @(*) begin
    op_next        = OP_HOLD;
    source_next    = SOURCE_ZERO;
    sign_test_next = 1'b0;
    root_test_next = 1'b0;
    log_test_next  = 1'b0;

    case (state_reg)
      // filter sums on a read row
      READ_W2C, READ_W1C, READ_W2C_NEW, READ_W1C_NEW, READ_W1D, READ_W1D_NEW: begin
        if (ram_grant) begin
          op_next     = OP_ADD;
          source_next = SOURCE_READ;
        end
      end

      // carrier rate
      STORE_W1C: if (ram_grant && is_fll) op_next = OP_SATURATE;
      ADD_OUT_C: op_next = OP_SATURATE;
      FLL_RATE, CLAMP_OUT_C: begin
        op_next     = OP_ADD;
        source_next = SOURCE_CARRIER_AIDING;
      end
      READ_LOCK: begin
        if (ram_grant && !is_resume && !is_fll && !dual_carrier && code_only) begin
          op_next     = OP_LOAD;
          source_next = SOURCE_CARRIER_AIDING;
        end
      end

      // code rate and start values
      STORE_OUT_D: begin
        if (!carrier_aided) begin
          op_next     = OP_LOAD;
          source_next = SOURCE_CODE_AIDING;
        end
      end
      MULTIPLY_AID: begin
        if (step_reg > 6'd4 && drained) begin
          op_next     = carrier_aided ? OP_ADD : OP_LOAD;
          source_next = SOURCE_CODE_AIDING;
        end
      end
      INIT_STORE_W1C: begin
        if (ram_grant && !carrier_aided) begin
          op_next     = OP_LOAD;
          source_next = SOURCE_CODE_AIDING;
        end
      end
      ADD_CODE_AIDING: begin
        op_next     = OP_ADD;
        source_next = SOURCE_NOMINAL;
      end
      ADD_NOMINAL: begin
        op_next     = is_init ? OP_REVERSE : OP_ADD;
        source_next = is_init ? SOURCE_INIT_CODE : SOURCE_CODE_RATE;
      end
      READ_CODE_AIDING: begin
        if (ram_grant && is_init) begin
          op_next     = OP_LOAD;
          source_next = SOURCE_INIT_CARRIER;
        end
      end
      INIT_LOAD_CARRIER: begin
        op_next     = OP_SUBTRACT;
        source_next = SOURCE_CARRIER_AIDING;
      end

      // cusum
      READ_DRIFT: begin
        if (ram_grant) begin
          op_next     = OP_LOAD;
          source_next = SOURCE_Z;
        end
      end
      CUSUM_TOGGLE: begin
        op_next     = OP_LOAD;
        source_next = SOURCE_Z;
      end
      CUSUM_DIFFERENCE: begin
        case (step_reg)
          6'd0: begin
            op_next     = OP_ADD;
            source_next = SOURCE_HALF_CYCLE;
          end
          6'd1: begin
            op_next     = OP_SUBTRACT;
            source_next = SOURCE_ANGLE;
          end
          6'd2: op_next = OP_WRAP;
          6'd3: ;
          default: begin
            op_next     = OP_LOAD;
            source_next = toggled_reg ? SOURCE_CARRIER_RATE : SOURCE_MOMENT2;
          end
        endcase
      end
      CUSUM_POSITIVE, CUSUM_NEGATIVE: begin
        case (step_reg)
          6'd0: begin
            op_next     = (state_reg == CUSUM_POSITIVE) ? OP_ADD : OP_SUBTRACT;
            source_next = SOURCE_CARRIER_RATE;
          end
          6'd1: begin
            op_next     = OP_SUBTRACT;
            source_next = SOURCE_COEF;
          end
          6'd2: op_next = OP_LIMIT;
          6'd3: ;
          default: begin
            if (state_reg == CUSUM_POSITIVE) begin
              op_next     = OP_LOAD;
              source_next = SOURCE_MOMENT4;
            end
          end
        endcase
      end
      READ_THRESHOLD: begin
        if (ram_grant) begin
          op_next     = OP_LOAD;
          source_next = SOURCE_MOMENT2;
        end
      end
      CUSUM_TEST: begin
        case (step_reg)
          6'd0, 6'd2: begin
            op_next     = OP_SUBTRACT;
            source_next = SOURCE_COEF;
          end
          6'd1: begin
            op_next     = OP_LOAD;
            source_next = SOURCE_MOMENT4;
          end
          6'd3: ;
          default: begin
            if (!crossed_reg && acc_negative) begin
              op_next     = OP_LOAD;
              source_next = SOURCE_CARRIER_RATE;
            end
          end
        endcase
      end
      CUSUM_ERROR: begin
        case (step_reg)
          6'd0:    if (dd_small) op_next = OP_HALVE;
          6'd1: begin
            op_next     = OP_ADD;
            source_next = SOURCE_ANGLE;
          end
          default: ;
        endcase
      end

      // lock and C/N0
      MOMENT_POWER: begin
        if (step_reg > 6'd1 && drained) begin
          op_next     = OP_ADD;
          source_next = SOURCE_MOMENT2;
        end
      end
      ESTIMATE_D:    sign_test_next = step_reg > 6'd8 && drained;
      ESTIMATE_SIGN: if (acc_negative) op_next = OP_QUADRUPLE;
      ROOT: begin
        if (step_reg == 6'd31) begin
          op_next     = OP_LOAD;
          source_next = SOURCE_COEF;
        end else begin
          op_next = OP_QUADRUPLE;
        end
      end
      ROOT_LOAD:     root_test_next = 1'b1;
      LOG_ROOT: begin
        if (acc_top) begin
          op_next     = OP_LOAD;
          source_next = SOURCE_MOMENT2;
        end else begin
          root_test_next = 1'b1;
        end
      end
      ERROR_LOAD: begin
        op_next     = OP_SUBTRACT;
        source_next = SOURCE_COEF;
      end
      ERROR_TEST:    log_test_next = error_positive;
      LOG_ERROR: begin
        if (acc_top) begin
          op_next     = OP_REVERSE;
          source_next = SOURCE_HOLD;
        end else begin
          log_test_next = 1'b1;
        end
      end
      default:       ;
    endcase

    // a product leaving the multiplier takes the accumulator whatever the step
    if (product_next_valid) begin
      op_next        = product_next_tag;
      source_next    = SOURCE_PRODUCT;
      sign_test_next = 1'b0;
      root_test_next = 1'b0;
      log_test_next  = 1'b0;
    end
  end

  reg [OP_W-1:0] op_reg;
  reg [SOURCE_W-1:0] source_reg;
  reg sign_test_reg;
  reg root_test_reg;
  reg log_test_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg        <= OP_HOLD;
      source_reg    <= SOURCE_ZERO;
      sign_test_reg <= 1'b0;
      root_test_reg <= 1'b0;
      log_test_reg  <= 1'b0;
    end else begin
      op_reg        <= op_next;
      source_reg    <= source_next;
      sign_test_reg <= sign_test_next;
      root_test_reg <= root_test_next;
      log_test_reg  <= log_test_next;
    end
  end

  // three steps test the accumulator they act on
  assign op = op_reg | ({OP_W{sign_test_reg && acc_negative}} & OP_REVERSE) |
      ({OP_W{root_test_reg && !acc_top}} & OP_DOUBLE) |
      ({OP_W{log_test_reg}} & (acc_top ? OP_LOAD : OP_DOUBLE));
  assign source = source_reg | ({SOURCE_W{log_test_reg && acc_top}} & SOURCE_LOG);

endmodule
