`include "dgn_defs.vh"

module dgn_loop_proc #(
    parameter CHANNELS = `DGN_CHANNELS
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`DGN_RATE_W-1:0] code_nominal,

    input  wire                   s_cfg_valid,
    input  wire                   s_cfg_write,
    input  wire [`DGN_ADDR_W-1:0] s_cfg_addr,
    input  wire [`DGN_DATA_W-1:0] s_cfg_wdata,
    output wire                   s_cfg_ack,
    output wire                   s_cfg_error,
    output wire [`DGN_DATA_W-1:0] s_cfg_rdata,

    input  wire                            s_job_valid,
    output wire                            s_job_ready,
    input  wire [     `DGN_JOB_TYPE_W-1:0] s_job_type,
    input  wire [      `DGN_CHANNEL_W-1:0] s_job_channel,
    input  wire [          `DGN_GEN_W-1:0] s_job_generation,
    input  wire [    `DGN_JOB_FLAGS_W-1:0] s_job_flags,
    input  wire [   `DGN_PERIOD_LOW_W-1:0] s_job_period,
    input  wire [`DGN_COHERENT_SUMS_W-1:0] s_job_sums,
    input  wire [    `DGN_HALF_SUMS_W-1:0] s_job_half_sums,
    input  wire [         `DGN_RATE_W-1:0] s_job_init_carrier,
    input  wire [         `DGN_RATE_W-1:0] s_job_init_code,

    output wire                         m_rate_valid,
    input  wire                         m_rate_ready,
    output wire [   `DGN_CHANNEL_W-1:0] m_rate_channel,
    output wire [       `DGN_GEN_W-1:0] m_rate_generation,
    output wire [      `DGN_RATE_W-1:0] m_rate_carrier,
    output wire [      `DGN_RATE_W-1:0] m_rate_code,
    output wire [`DGN_PERIOD_LOW_W-1:0] m_rate_period,

    output wire                         m_result_valid,
    input  wire                         m_result_ready,
    output wire [   `DGN_CHANNEL_W-1:0] m_result_channel,
    output wire [       `DGN_GEN_W-1:0] m_result_generation,
    output wire [      `DGN_RATE_W-1:0] m_result_carrier_rate,
    output wire [      `DGN_RATE_W-1:0] m_result_code_rate,
    output wire [`DGN_PERIOD_LOW_W-1:0] m_result_period,
    output wire                         m_result_lock,
    output wire                         m_result_lock_change,
    output wire [       `DGN_CN0_W-1:0] m_result_cn0
);

  localparam RATE_W = `DGN_RATE_W;
  localparam SUM_W = `DGN_COHERENT_W;
  localparam GEN_W = `DGN_GEN_W;
  localparam CN0_W = `DGN_CN0_W;
  localparam ACC_W = 64;
  localparam HEAD_W = ACC_W - RATE_W;
  localparam MUL_W = 17;
  localparam PRODUCT_W = 2 * MUL_W;
  localparam HALF_W = 16;
  localparam SHIFT_W = 5;
  localparam SPREAD_W = 17;
  localparam SELECT_W = 5;
  localparam STEP_W = 6;
  localparam CORDIC_X_W = 34;
  localparam CORDIC_Y_W = 36;
  localparam ANGLE_W = 26;
  localparam DEN_W = 36;
  localparam MOMENT2_W = 31;
  localparam MOMENT4_W = 54;
  localparam MOMENT4_HIGH_W = MOMENT4_W - RATE_W;
  localparam COUNT_W = 8;
  localparam RUN_W = 6;
  localparam POWER_HIGH_W = 8;
  localparam LOG_W = 13;
  localparam FACTOR_W = 13;
  localparam WRAP_W = 24;
  localparam [RATE_W-1:0] CODE_PER_CARRIER = `DGN_CODE_PER_CARRIER;
  localparam [RATE_W-1:0] SAT_MAX = {1'b0, {(RATE_W - 1) {1'b1}}};
  localparam [RATE_W-1:0] SAT_MIN = {1'b1, {(RATE_W - 1) {1'b0}}};
  localparam [ACC_W-1:0] HALF_CYCLE = 64'd8388608;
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

  // rows of a channel's memory block: loop state, then aiding and host registers
  localparam ROW_W = 5;
  localparam OFFSET_W = 7;
  localparam [OFFSET_W-1:0] CARRIER_COEF0_OFFSET = `DGN_CH_CARRIER_COEF0;
  localparam [OFFSET_W-1:0] CARRIER_COEF1_OFFSET = `DGN_CH_CARRIER_COEF1;
  localparam [OFFSET_W-1:0] CARRIER_COEF2_OFFSET = `DGN_CH_CARRIER_COEF2;
  localparam [OFFSET_W-1:0] CODE_COEF0_OFFSET = `DGN_CH_CODE_COEF0;
  localparam [OFFSET_W-1:0] CODE_COEF1_OFFSET = `DGN_CH_CODE_COEF1;
  localparam [OFFSET_W-1:0] CUSUM_DRIFT_OFFSET = `DGN_CH_CUSUM_DRIFT;
  localparam [OFFSET_W-1:0] CUSUM_THRESHOLD_OFFSET = `DGN_CH_CUSUM_THRESHOLD;
  localparam [OFFSET_W-1:0] LOCK_CONFIG_OFFSET = `DGN_CH_LOCK_CONFIG;
  localparam [OFFSET_W-1:0] FLL_COEF_OFFSET = `DGN_CH_FLL_COEF;
  localparam [OFFSET_W-1:0] PULLIN_COEF0_OFFSET = `DGN_CH_PULLIN_COEF0;
  localparam [OFFSET_W-1:0] PULLIN_COEF1_OFFSET = `DGN_CH_PULLIN_COEF1;
  localparam [OFFSET_W-1:0] CN0_CONFIG_OFFSET = `DGN_CH_CN0_CONFIG;
  localparam [ROW_W-1:0] CARRIER_COEF0_ROW = CARRIER_COEF0_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CARRIER_COEF1_ROW = CARRIER_COEF1_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CARRIER_COEF2_ROW = CARRIER_COEF2_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CODE_COEF0_ROW = CODE_COEF0_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CODE_COEF1_ROW = CODE_COEF1_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CUSUM_DRIFT_ROW = CUSUM_DRIFT_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CUSUM_THRESHOLD_ROW = CUSUM_THRESHOLD_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] LOCK_CONFIG_ROW = LOCK_CONFIG_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] FLL_COEF_ROW = FLL_COEF_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] PULLIN_COEF0_ROW = PULLIN_COEF0_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] PULLIN_COEF1_ROW = PULLIN_COEF1_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CN0_CONFIG_ROW = CN0_CONFIG_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] W1C_ROW = 5'd0;
  localparam [ROW_W-1:0] W2C_ROW = 5'd1;
  localparam [ROW_W-1:0] W1D_ROW = 5'd2;
  localparam [ROW_W-1:0] GP_ROW = 5'd3;
  localparam [ROW_W-1:0] GN_ROW = 5'd4;
  localparam [ROW_W-1:0] LOCK_ROW = 5'd5;
  localparam [ROW_W-1:0] S2_ROW = 5'd6;
  localparam [ROW_W-1:0] S4_LOW_ROW = 5'd7;
  localparam [ROW_W-1:0] S4_HIGH_ROW = 5'd8;
  localparam [ROW_W-1:0] GENERATION_ROW = 5'd13;
  localparam [ROW_W-1:0] ACTIVE_CARRIER_ROW = 5'd14;
  localparam [ROW_W-1:0] ACTIVE_CODE_ROW = 5'd15;

  // read destinations
  localparam DEST_W = 4;
  localparam [DEST_W-1:0] DEST_CARRIER_AIDING = 4'd0;
  localparam [DEST_W-1:0] DEST_CODE_AIDING = 4'd1;
  localparam [DEST_W-1:0] DEST_NONE = 4'd2;
  localparam [DEST_W-1:0] DEST_COEF = 4'd5;
  localparam [DEST_W-1:0] DEST_GP = 4'd6;
  localparam [DEST_W-1:0] DEST_GN = 4'd7;
  localparam [DEST_W-1:0] DEST_LOCK = 4'd8;
  localparam [DEST_W-1:0] DEST_S2 = 4'd9;
  localparam [DEST_W-1:0] DEST_S4_LOW = 4'd10;
  localparam [DEST_W-1:0] DEST_S4_HIGH = 4'd11;

  // accumulator operations, also carried by the multiplier as product tags
  localparam OP_W = 4;
  localparam [OP_W-1:0] OP_HOLD = 4'd0;
  localparam [OP_W-1:0] OP_LOAD = 4'd1;
  localparam [OP_W-1:0] OP_ADD = 4'd2;
  localparam [OP_W-1:0] OP_SUBTRACT = 4'd3;
  localparam [OP_W-1:0] OP_REVERSE = 4'd4;
  localparam [OP_W-1:0] OP_SHIFT_ADD = 4'd5;
  localparam [OP_W-1:0] OP_LEFT_ADD = 4'd6;
  localparam [OP_W-1:0] OP_SATURATE = 4'd7;
  localparam [OP_W-1:0] OP_WRAP = 4'd8;
  localparam [OP_W-1:0] OP_LIMIT = 4'd9;
  localparam [OP_W-1:0] OP_HALVE = 4'd10;
  localparam [OP_W-1:0] OP_DOUBLE = 4'd11;
  localparam [OP_W-1:0] OP_QUADRUPLE = 4'd12;

  localparam SOURCE_W = 5;
  localparam [SOURCE_W-1:0] SOURCE_READ = 5'd0;
  localparam [SOURCE_W-1:0] SOURCE_CARRIER_AIDING = 5'd3;
  localparam [SOURCE_W-1:0] SOURCE_CODE_AIDING = 5'd4;
  localparam [SOURCE_W-1:0] SOURCE_NOMINAL = 5'd5;
  localparam [SOURCE_W-1:0] SOURCE_CODE_RATE = 5'd6;
  localparam [SOURCE_W-1:0] SOURCE_INIT_CARRIER = 5'd7;
  localparam [SOURCE_W-1:0] SOURCE_INIT_CODE = 5'd8;
  localparam [SOURCE_W-1:0] SOURCE_ZERO = 5'd9;
  localparam [SOURCE_W-1:0] SOURCE_Z = 5'd10;
  localparam [SOURCE_W-1:0] SOURCE_ANGLE = 5'd11;
  localparam [SOURCE_W-1:0] SOURCE_HALF_CYCLE = 5'd12;
  localparam [SOURCE_W-1:0] SOURCE_COEF = 5'd13;
  localparam [SOURCE_W-1:0] SOURCE_CARRIER_RATE = 5'd14;
  localparam [SOURCE_W-1:0] SOURCE_MOMENT2 = 5'd15;
  localparam [SOURCE_W-1:0] SOURCE_MOMENT4 = 5'd16;
  localparam [SOURCE_W-1:0] SOURCE_HOLD = 5'd17;
  localparam [SOURCE_W-1:0] SOURCE_LOG = 5'd18;

  // values on the select port
  localparam [SELECT_W-1:0] SELECT_FIRST_HALF = 5'd12;
  localparam [SELECT_W-1:0] SELECT_SECOND_HALF = 5'd16;

  // job states
  localparam STATE_W = 7;
  localparam [STATE_W-1:0] IDLE = 7'd0;
  localparam [STATE_W-1:0] READ_CARRIER_AIDING = 7'd1;
  localparam [STATE_W-1:0] READ_CODE_AIDING = 7'd2;
  localparam [STATE_W-1:0] READ_W1C = 7'd3;
  localparam [STATE_W-1:0] READ_W2C = 7'd4;
  localparam [STATE_W-1:0] READ_W1D = 7'd5;
  localparam [STATE_W-1:0] READ_LOCK = 7'd6;
  localparam [STATE_W-1:0] READ_GP = 7'd7;
  localparam [STATE_W-1:0] READ_GN = 7'd8;
  localparam [STATE_W-1:0] FLL_SPREAD = 7'd9;
  localparam [STATE_W-1:0] FLL_NORMALIZE = 7'd10;
  localparam [STATE_W-1:0] FLL_DOT = 7'd11;
  localparam [STATE_W-1:0] STORE_DOT = 7'd12;
  localparam [STATE_W-1:0] FLL_CROSS = 7'd13;
  localparam [STATE_W-1:0] CARRIER_START = 7'd14;
  localparam [STATE_W-1:0] CARRIER_WAIT = 7'd15;
  localparam [STATE_W-1:0] FOLD_START = 7'd16;
  localparam [STATE_W-1:0] FOLD_WAIT = 7'd17;
  localparam [STATE_W-1:0] READ_DRIFT = 7'd18;
  localparam [STATE_W-1:0] CUSUM_DIFFERENCE = 7'd19;
  localparam [STATE_W-1:0] CUSUM_POSITIVE = 7'd20;
  localparam [STATE_W-1:0] CUSUM_NEGATIVE = 7'd21;
  localparam [STATE_W-1:0] READ_THRESHOLD = 7'd22;
  localparam [STATE_W-1:0] CUSUM_TEST = 7'd23;
  localparam [STATE_W-1:0] CUSUM_TOGGLE = 7'd24;
  localparam [STATE_W-1:0] CUSUM_ERROR = 7'd25;
  localparam [STATE_W-1:0] READ_C2 = 7'd26;
  localparam [STATE_W-1:0] MULTIPLY_T2 = 7'd27;
  localparam [STATE_W-1:0] ADD_W2C = 7'd28;
  localparam [STATE_W-1:0] STORE_W2C = 7'd29;
  localparam [STATE_W-1:0] READ_C1 = 7'd30;
  localparam [STATE_W-1:0] MULTIPLY_T1 = 7'd31;
  localparam [STATE_W-1:0] ADD_W1C = 7'd32;
  localparam [STATE_W-1:0] ADD_W1C_W2C = 7'd33;
  localparam [STATE_W-1:0] STORE_W1C = 7'd34;
  localparam [STATE_W-1:0] FLL_RATE = 7'd35;
  localparam [STATE_W-1:0] READ_C0 = 7'd36;
  localparam [STATE_W-1:0] MULTIPLY_T0 = 7'd37;
  localparam [STATE_W-1:0] ADD_OUT_C = 7'd38;
  localparam [STATE_W-1:0] CLAMP_OUT_C = 7'd39;
  localparam [STATE_W-1:0] ADD_CARRIER_AIDING = 7'd40;
  localparam [STATE_W-1:0] LOAD_CARRIER_AIDING = 7'd41;
  localparam [STATE_W-1:0] STORE_CARRIER_RATE = 7'd42;
  localparam [STATE_W-1:0] SPREAD = 7'd43;
  localparam [STATE_W-1:0] NORMALIZE = 7'd44;
  localparam [STATE_W-1:0] DENOMINATOR = 7'd45;
  localparam [STATE_W-1:0] STORE_DENOMINATOR = 7'd46;
  localparam [STATE_W-1:0] NUMERATOR = 7'd47;
  localparam [STATE_W-1:0] CODE_START = 7'd48;
  localparam [STATE_W-1:0] CODE_WAIT = 7'd49;
  localparam [STATE_W-1:0] READ_K1 = 7'd50;
  localparam [STATE_W-1:0] MULTIPLY_U1 = 7'd51;
  localparam [STATE_W-1:0] ADD_W1D = 7'd52;
  localparam [STATE_W-1:0] STORE_W1D = 7'd53;
  localparam [STATE_W-1:0] READ_K0 = 7'd54;
  localparam [STATE_W-1:0] MULTIPLY_U0 = 7'd55;
  localparam [STATE_W-1:0] ADD_OUT_D = 7'd56;
  localparam [STATE_W-1:0] STORE_OUT_D = 7'd57;
  localparam [STATE_W-1:0] MULTIPLY_AID = 7'd58;
  localparam [STATE_W-1:0] ADD_CODE_AIDING = 7'd59;
  localparam [STATE_W-1:0] ADD_NOMINAL = 7'd60;
  localparam [STATE_W-1:0] ADD_OUT_D_RATE = 7'd61;
  localparam [STATE_W-1:0] STORE_CODE_RATE = 7'd62;
  localparam [STATE_W-1:0] INIT_LOAD_CARRIER = 7'd63;
  localparam [STATE_W-1:0] INIT_SUBTRACT_AIDING = 7'd64;
  localparam [STATE_W-1:0] INIT_STORE_W1C = 7'd65;
  localparam [STATE_W-1:0] INIT_REVERSE_CODE = 7'd66;
  localparam [STATE_W-1:0] INIT_STORE_W1D = 7'd67;
  localparam [STATE_W-1:0] READ_W2C_NEW = 7'd68;
  localparam [STATE_W-1:0] WRITE_W2C = 7'd69;
  localparam [STATE_W-1:0] READ_W1C_NEW = 7'd70;
  localparam [STATE_W-1:0] SEND_RATE = 7'd71;
  localparam [STATE_W-1:0] READ_LOCK_CONFIG = 7'd72;
  localparam [STATE_W-1:0] READ_CN0_CONFIG = 7'd73;
  localparam [STATE_W-1:0] READ_S2 = 7'd74;
  localparam [STATE_W-1:0] READ_S4_LOW = 7'd75;
  localparam [STATE_W-1:0] READ_S4_HIGH = 7'd76;
  localparam [STATE_W-1:0] PHASE_FACTORS = 7'd77;
  localparam [STATE_W-1:0] PHASE_PRODUCTS = 7'd78;
  localparam [STATE_W-1:0] PHASE_TEST = 7'd79;
  localparam [STATE_W-1:0] MOMENT_SHIFT = 7'd80;
  localparam [STATE_W-1:0] MOMENT_POWER = 7'd81;
  localparam [STATE_W-1:0] MOMENT_S2 = 7'd82;
  localparam [STATE_W-1:0] MOMENT_S4 = 7'd83;
  localparam [STATE_W-1:0] MOMENT_COUNT = 7'd84;
  localparam [STATE_W-1:0] ESTIMATE_D = 7'd85;
  localparam [STATE_W-1:0] ESTIMATE_SIGN = 7'd86;
  localparam [STATE_W-1:0] ROOT = 7'd87;
  localparam [STATE_W-1:0] ROOT_LOAD = 7'd88;
  localparam [STATE_W-1:0] LOG_ROOT = 7'd89;
  localparam [STATE_W-1:0] ERROR_LOAD = 7'd90;
  localparam [STATE_W-1:0] ERROR_SUBTRACT = 7'd91;
  localparam [STATE_W-1:0] ERROR_TEST = 7'd92;
  localparam [STATE_W-1:0] LOG_ERROR = 7'd93;
  localparam [STATE_W-1:0] LOG_DIFFERENCE = 7'd94;
  localparam [STATE_W-1:0] SCALE = 7'd95;
  localparam [STATE_W-1:0] ESTIMATE_STORE = 7'd96;
  localparam [STATE_W-1:0] MOMENT_RESTART = 7'd97;
  localparam [STATE_W-1:0] LOCK_UPDATE = 7'd98;
  localparam [STATE_W-1:0] CLEAR_STATE = 7'd99;
  localparam [STATE_W-1:0] WRITE_GP = 7'd100;
  localparam [STATE_W-1:0] WRITE_GN = 7'd101;
  localparam [STATE_W-1:0] WRITE_LOCK = 7'd102;
  localparam [STATE_W-1:0] WRITE_S2 = 7'd103;
  localparam [STATE_W-1:0] WRITE_S4_LOW = 7'd104;
  localparam [STATE_W-1:0] WRITE_S4_HIGH = 7'd105;
  localparam [STATE_W-1:0] SEND_RESULT = 7'd106;
  localparam [STATE_W-1:0] DONE = 7'd107;
  localparam [STATE_W-1:0] READ_W1D_NEW = 7'd108;
  localparam [STATE_W-1:0] READ_GENERATION = 7'd109;
  localparam [STATE_W-1:0] CHECK_GENERATION = 7'd110;
  localparam [STATE_W-1:0] WRITE_GENERATION = 7'd111;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [STEP_W-1:0] step_reg;
  reg [STEP_W-1:0] step_next;
  reg [CHANNELS-1:0] started_reg;
  reg read_pending_reg;
  reg read_pending_next;
  reg read_zero_reg;
  reg read_zero_next;
  reg [DEST_W-1:0] read_dest_reg;
  reg [DEST_W-1:0] read_dest_next;
  reg [SHIFT_W-1:0] shift_reg;
  reg [SHIFT_W-1:0] shift_next;
  reg [SPREAD_W-1:0] spread_reg;
  reg [SPREAD_W-1:0] spread_next;
  reg toggled_reg;
  reg toggled_next;
  reg crossed_reg;
  reg crossed_next;
  reg phase_hit_reg;
  reg phase_hit_next;
  reg change_reg;
  reg change_next;

  reg [RATE_W-1:0] carrier_aiding_reg;
  reg [RATE_W-1:0] carrier_aiding_next;
  reg [RATE_W-1:0] code_aiding_reg;
  reg [RATE_W-1:0] code_aiding_next;
  reg [RATE_W-1:0] coef_reg;
  reg [RATE_W-1:0] coef_next;
  reg [RATE_W-1:0] carrier_rate_reg;
  reg [RATE_W-1:0] carrier_rate_next;
  reg [RATE_W-1:0] code_rate_reg;
  reg [RATE_W-1:0] code_rate_next;
  reg [DEN_W-1:0] den_reg;
  reg [DEN_W-1:0] den_next;
  reg signed [MUL_W-1:0] hold_reg;
  reg signed [MUL_W-1:0] hold_next;
  reg signed [ACC_W-1:0] acc_reg;
  reg signed [ACC_W-1:0] acc_next;
  reg [ANGLE_W-1:0] angle_reg;
  reg [ANGLE_W-1:0] angle_next;

  // channel state between its rows and the datapath; gp and gn ride in the moment registers
  reg h_reg;
  reg h_next;
  reg [MOMENT2_W-1:0] moment2_reg;
  reg [MOMENT2_W-1:0] moment2_next;
  reg [MOMENT4_W-1:0] moment4_reg;
  reg [MOMENT4_W-1:0] moment4_next;
  reg locked_reg;
  reg locked_next;
  reg [RUN_W-1:0] run_reg;
  reg [RUN_W-1:0] run_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [CN0_W-1:0] cn0_reg;
  reg [CN0_W-1:0] cn0_next;

  // job fields
  wire [`DGN_JOB_FLAGS_W-1:0] flags = s_job_flags;
  wire is_track = s_job_type == `DGN_JOB_TRACK;
  wire is_init = s_job_type == `DGN_JOB_INIT;
  wire is_stop = s_job_type == `DGN_JOB_STOP;
  wire is_fll = s_job_type == `DGN_JOB_FLL;
  wire is_costas = s_job_type == `DGN_JOB_COSTAS;
  wire is_resume = s_job_type == `DGN_JOB_RESUME;
  wire carrier_aided = flags[`DGN_JOB_CARRIER_AIDED];
  wire carrier_order3 = is_track && flags[`DGN_JOB_CARRIER_ORDER3];
  wire code_order2 = flags[`DGN_JOB_CODE_ORDER2];
  wire code_only = is_track && flags[`DGN_JOB_TRACK_MODE] == `DGN_TRACK_CODE_ONLY;
  wire dual_carrier = is_track && flags[`DGN_JOB_TRACK_MODE] == `DGN_TRACK_DUAL_CUSUM;

  wire [SUM_W-1:0] sum_ppi = s_job_sums[`DGN_SUM_PPI*SUM_W+:SUM_W];
  wire [SUM_W-1:0] sum_ppq = s_job_sums[`DGN_SUM_PPQ*SUM_W+:SUM_W];
  wire [SUM_W-1:0] sum_dpi = s_job_sums[`DGN_SUM_DPI*SUM_W+:SUM_W];
  wire [SUM_W-1:0] sum_dpq = s_job_sums[`DGN_SUM_DPQ*SUM_W+:SUM_W];

  // after the rate write the aiding registers hold the lock and C/N0 settings
  wire [TEST_W-1:0] lock_test = carrier_aiding_reg[TEST_W-1:0];
  wire [RUN_W-1:0] lock_hits = carrier_aiding_reg[HITS_LSB+:RUN_W];
  wire [RUN_W-1:0] lock_misses = carrier_aiding_reg[MISSES_LSB+:RUN_W];
  wire [MINIMUM_W-1:0] lock_minimum = carrier_aiding_reg[MINIMUM_LSB+:MINIMUM_W];
  wire [COUNT_W-1:0] cn0_jobs = code_aiding_reg[COUNT_W-1:0];
  wire [CN0_SHIFT_W-1:0] cn0_shift = code_aiding_reg[CN0_SHIFT_LSB+:CN0_SHIFT_W];
  wire signed [CN0_W-1:0] cn0_offset = code_aiding_reg[CN0_OFFSET_LSB+:CN0_W];
  wire [FACTOR_W-1:0] factor_in_phase = LOCK_UNITY - {1'b0, lock_test};
  wire [FACTOR_W-1:0] factor_quadrature = LOCK_UNITY + {1'b0, lock_test};

  // normalization shifts from the spread of the values seen
  reg [SHIFT_W-1:0] code_shift;
  reg [SHIFT_W-1:0] pullin_shift;
  integer bit_index;
  always @(*) begin
    code_shift   = {SHIFT_W{1'b0}};
    pullin_shift = {SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < SPREAD_W; bit_index = bit_index + 1) begin
      if (spread_reg[bit_index]) begin
        code_shift   = bit_index[SHIFT_W-1:0];
        pullin_shift = bit_index[SHIFT_W-1:0] + 1'b1;
      end
    end
  end

  // sum selection
  reg [SELECT_W-1:0] select;
  reg [1:0] difference_index;
  wire signed [MUL_W-1:0] short_value;
  wire signed [MUL_W-1:0] power_value;
  wire [SPREAD_W-1:0] spread;

  dgn_loop_select #(
      .SELECT_W(SELECT_W),
      .SHIFT_W (SHIFT_W),
      .SPREAD_W(SPREAD_W),
      .MUL_W   (MUL_W)
  ) u_select (
      .clk             (clk),
      .sums            (s_job_sums),
      .half_sums       (s_job_half_sums),
      .select          (select),
      .difference_index(difference_index),
      .shift           (shift_reg),
      .short_value     (short_value),
      .power_value     (power_value),
      .spread          (spread)
  );

  // multiplier
  reg mul_issue;
  reg mul_wait;
  reg [OP_W-1:0] mul_tag;
  reg signed [MUL_W-1:0] mul_a;
  reg signed [MUL_W-1:0] mul_b;
  wire mul_pending;
  wire product_valid;
  wire [OP_W-1:0] product_tag;
  wire signed [PRODUCT_W-1:0] product;

  dgn_multiplier #(
      .OPERAND_W(MUL_W),
      .TAG_W    (OP_W)
  ) u_multiplier (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (mul_issue && !mul_pending),
      .issue_tag    (mul_tag),
      .a            (mul_a),
      .b            (mul_b),
      .pending      (mul_pending),
      .product_valid(product_valid),
      .product_tag  (product_tag),
      .product      (product)
  );

  // cordic
  reg                          cordic_start;
  reg                          cordic_linear;
  reg                          cordic_fold;
  reg                          cordic_clear;
  reg signed  [CORDIC_X_W-1:0] cordic_x;
  reg signed  [CORDIC_Y_W-1:0] cordic_y;
  wire                         cordic_busy;
  wire signed [   ANGLE_W-1:0] cordic_z;

  dgn_cordic #(
      .X_W(CORDIC_X_W),
      .Y_W(CORDIC_Y_W),
      .Z_W(ANGLE_W)
  ) u_cordic (
      .clk   (clk),
      .rst_n (rst_n),
      .start (cordic_start),
      .linear(cordic_linear),
      .fold  (cordic_fold),
      .clear (cordic_clear),
      .x_in  (cordic_x),
      .y_in  (cordic_y),
      .busy  (cordic_busy),
      .z     (cordic_z)
  );

  // 32x32 products as four 17x17 digit products, low digits first
  wire carrier_multiply = (state_reg == MULTIPLY_T2) || (state_reg == MULTIPLY_T1) ||
      (state_reg == MULTIPLY_T0);
  wire long_multiply = carrier_multiply || (state_reg == MULTIPLY_U1) ||
      (state_reg == MULTIPLY_U0) || (state_reg == MULTIPLY_AID);
  wire [RATE_W-1:0] multiplicand = (state_reg == MULTIPLY_AID) ? carrier_rate_reg : coef_reg;
  wire [RATE_W-1:0] multiplier = (state_reg == MULTIPLY_AID) ? CODE_PER_CARRIER :
      carrier_multiply ? {{(RATE_W - ANGLE_W) {angle_reg[ANGLE_W-1]}}, angle_reg} :
      {{(RATE_W - ANGLE_W) {cordic_z[ANGLE_W-1]}}, cordic_z};
  wire signed [MUL_W-1:0] multiplicand_low = {1'b0, multiplicand[HALF_W-1:0]};
  wire signed [MUL_W-1:0] multiplicand_high = {
    multiplicand[RATE_W-1], multiplicand[RATE_W-1:HALF_W]
  };
  wire signed [MUL_W-1:0] multiplier_low = {1'b0, multiplier[HALF_W-1:0]};
  wire signed [MUL_W-1:0] multiplier_high = {multiplier[RATE_W-1], multiplier[RATE_W-1:HALF_W]};
  wire drained = !mul_pending && !mul_issue;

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
      .mantissa(acc_reg[30:25]),
      .fraction(log_fraction)
  );

  wire [LOG_W-1:0] log_value = {~step_reg[4:0], log_fraction};

  // square root step
  wire [DEN_W-1:0] root_remainder = {den_reg[DEN_W-3:0], acc_reg[ACC_W-1:ACC_W-2]};
  wire [DEN_W:0] root_difference = {1'b0, root_remainder} -
      {{(DEN_W - RATE_W - 1) {1'b0}}, coef_reg, 2'b01};
  wire root_fits = !root_difference[DEN_W];

  // final estimate from the scaled logarithm ratio
  wire signed [CN0_W:0] estimate_sum = $signed(acc_reg[PRODUCT_W-1:PRODUCT_W-CN0_W]) + cn0_offset;
  wire [CN0_W-1:0] estimate_clamped = estimate_sum[CN0_W] ? {CN0_W{1'b0}} : estimate_sum[CN0_W-1:0];

  // decisions
  wire dd_small = (~|carrier_rate_reg[RATE_W-1:21]) ||
      ((&carrier_rate_reg[RATE_W-1:21]) && (|carrier_rate_reg[20:0]));
  wire error_positive = !acc_reg[ACC_W-1] && (|acc_reg[RATE_W-1:0]);
  wire [COUNT_W:0] count_up = {1'b0, count_reg} + 1'b1;
  wire lock_hit = phase_hit_reg && (cn0_reg[CN0_W-1:4] >= {4'd0, lock_minimum});
  wire [RUN_W-1:0] run_up = (&run_reg) ? run_reg : run_reg + 1'b1;
  wire [RUN_W-1:0] run_needed = locked_reg ? lock_misses : lock_hits;

  // accumulator
  reg [OP_W-1:0] acc_op;
  reg [SOURCE_W-1:0] acc_source;
  reg signed [ACC_W-1:0] acc_operand;

  always @(*) begin
    case (acc_source)
      SOURCE_READ: acc_operand = {{HEAD_W{read_data[RATE_W-1]}}, read_data};
      SOURCE_CARRIER_AIDING:
      acc_operand = {{HEAD_W{carrier_aiding_reg[RATE_W-1]}}, carrier_aiding_reg};
      SOURCE_CODE_AIDING: acc_operand = {{HEAD_W{code_aiding_reg[RATE_W-1]}}, code_aiding_reg};
      SOURCE_NOMINAL: acc_operand = {{HEAD_W{1'b0}}, code_nominal};
      SOURCE_CODE_RATE: acc_operand = {{HEAD_W{code_rate_reg[RATE_W-1]}}, code_rate_reg};
      SOURCE_INIT_CARRIER:
      acc_operand = {{HEAD_W{s_job_init_carrier[RATE_W-1]}}, s_job_init_carrier};
      SOURCE_INIT_CODE: acc_operand = {{HEAD_W{1'b0}}, s_job_init_code};
      SOURCE_Z: acc_operand = {{(ACC_W - ANGLE_W) {cordic_z[ANGLE_W-1]}}, cordic_z};
      SOURCE_ANGLE: acc_operand = {{(ACC_W - ANGLE_W) {angle_reg[ANGLE_W-1]}}, angle_reg};
      SOURCE_HALF_CYCLE: acc_operand = h_reg ? HALF_CYCLE : {ACC_W{1'b0}};
      SOURCE_COEF: acc_operand = {{HEAD_W{1'b0}}, coef_reg};
      SOURCE_CARRIER_RATE: acc_operand = {{HEAD_W{carrier_rate_reg[RATE_W-1]}}, carrier_rate_reg};
      SOURCE_MOMENT2: acc_operand = {{(ACC_W - MOMENT2_W) {1'b0}}, moment2_reg};
      SOURCE_MOMENT4: acc_operand = {{(ACC_W - MOMENT2_W) {1'b0}}, moment4_reg[MOMENT2_W-1:0]};
      SOURCE_HOLD: acc_operand = {{(ACC_W - MUL_W) {hold_reg[MUL_W-1]}}, hold_reg};
      SOURCE_LOG: acc_operand = {{(ACC_W - LOG_W) {1'b0}}, log_value};
      default: acc_operand = {ACC_W{1'b0}};
    endcase
    if (product_valid) begin
      acc_operand = {{(ACC_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product};
    end
  end

  wire [OP_W-1:0] op = product_valid ? product_tag : acc_op;
  wire acc_over = !acc_reg[ACC_W-1] && (|acc_reg[ACC_W-2:RATE_W-1]);
  wire acc_under = acc_reg[ACC_W-1] && !(&acc_reg[ACC_W-2:RATE_W-1]);
  wire [RATE_W-1:0] acc_sat = acc_over ? SAT_MAX : acc_under ? SAT_MIN : acc_reg[RATE_W-1:0];
  wire [RATE_W-1:0] acc_clamp = acc_reg[ACC_W-1] ? {RATE_W{1'b0}} :
      (|acc_reg[ACC_W-2:RATE_W]) ? {RATE_W{1'b1}} : acc_reg[RATE_W-1:0];
  wire [RATE_W-1:0] acc_limit = acc_reg[ACC_W-1] ? {RATE_W{1'b0}} : acc_over ? SAT_MAX :
      acc_reg[RATE_W-1:0];
  wire signed [ACC_W-1:0] acc_sat_wide = {{HEAD_W{acc_sat[RATE_W-1]}}, acc_sat};
  wire signed [ACC_W-1:0] acc_limit_wide = {{HEAD_W{1'b0}}, acc_limit};
  wire signed [ACC_W-1:0] acc_wrapped = {
    {(ACC_W - WRAP_W) {acc_reg[WRAP_W-1]}}, acc_reg[WRAP_W-1:0]
  };
  // shifts in signed wires of their own, since an unsigned arm in a mux would make them logical
  wire signed [ACC_W-1:0] acc_shifted = acc_reg >>> HALF_W;
  wire signed [ACC_W-1:0] acc_halved = acc_reg >>> 1;
  wire [ACC_W-1:0] adder_a = (op == OP_SHIFT_ADD) ? acc_shifted :
      (op == OP_LEFT_ADD) ? acc_reg << HALF_W : (op == OP_REVERSE) ? ~acc_reg :
      (op == OP_LOAD) ? {ACC_W{1'b0}} : acc_reg;
  wire [ACC_W-1:0] adder_b = (op == OP_SUBTRACT) ? ~acc_operand : acc_operand;
  wire carry_in = (op == OP_SUBTRACT) || (op == OP_REVERSE);
  wire [ACC_W-1:0] adder_sum = adder_a + adder_b + {{(ACC_W - 1) {1'b0}}, carry_in};

  always @(*) begin
    case (op)
      OP_HOLD:      acc_next = acc_reg;
      OP_SATURATE:  acc_next = acc_sat_wide;
      OP_WRAP:      acc_next = acc_wrapped;
      OP_LIMIT:     acc_next = acc_limit_wide;
      OP_HALVE:     acc_next = acc_halved;
      OP_DOUBLE:    acc_next = acc_reg <<< 1;
      OP_QUADRUPLE: acc_next = acc_reg <<< 2;
      default:      acc_next = adder_sum;
    endcase
  end

  // memory port
  reg                    ram_request;
  reg                    ram_write;
  reg  [      ROW_W-1:0] ram_row;
  reg  [     RATE_W-1:0] ram_wdata;
  reg  [     DEST_W-1:0] ram_dest;
  wire                   ram_grant;
  wire [`DGN_DATA_W-1:0] ram_rdata;
  // loop state rows are never filled, so they read as zero until the channel's first INIT
  wire [`DGN_DATA_W-1:0] read_data = read_zero_reg ? {`DGN_DATA_W{1'b0}} : ram_rdata;
  wire                   current = read_data[GEN_W-1:0] == s_job_generation;

  dgn_loop_regs #(
      .CHANNELS          (CHANNELS),
      .ROW_W             (ROW_W),
      .FILL_FIRST_ROW    (GENERATION_ROW),
      .ACTIVE_CARRIER_ROW(ACTIVE_CARRIER_ROW),
      .ACTIVE_CODE_ROW   (ACTIVE_CODE_ROW)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_cfg_valid     (s_cfg_valid),
      .s_cfg_write     (s_cfg_write),
      .s_cfg_addr      (s_cfg_addr),
      .s_cfg_wdata     (s_cfg_wdata),
      .s_cfg_ack       (s_cfg_ack),
      .s_cfg_error     (s_cfg_error),
      .s_cfg_rdata     (s_cfg_rdata),
      .job_ram_request (ram_request),
      .job_ram_priority(state_reg == READ_CODE_AIDING),
      .job_ram_write   (ram_write),
      .job_ram_channel (s_job_channel),
      .job_ram_row     (ram_row),
      .job_ram_wdata   (ram_wdata),
      .job_ram_grant   (ram_grant),
      .ram_rdata       (ram_rdata)
  );

  always @(*) begin
    ram_request = 1'b1;
    ram_write   = 1'b0;
    ram_row     = W1C_ROW;
    ram_wdata   = acc_sat;
    ram_dest    = DEST_COEF;
    case (state_reg)
      READ_CARRIER_AIDING: begin
        ram_row  = ACTIVE_CARRIER_ROW;
        ram_dest = DEST_CARRIER_AIDING;
      end
      READ_CODE_AIDING: begin
        ram_row  = ACTIVE_CODE_ROW;
        ram_dest = DEST_CODE_AIDING;
      end
      READ_GENERATION: begin
        ram_row  = GENERATION_ROW;
        ram_dest = DEST_NONE;
      end
      WRITE_GENERATION: begin
        ram_write = 1'b1;
        ram_row   = GENERATION_ROW;
        ram_wdata = {{(RATE_W - GEN_W) {1'b0}}, s_job_generation};
      end
      READ_W1C, READ_W1C_NEW: ram_dest = DEST_NONE;
      READ_W2C, READ_W2C_NEW: begin
        ram_row  = W2C_ROW;
        ram_dest = DEST_NONE;
      end
      READ_W1D, READ_W1D_NEW: begin
        ram_row  = W1D_ROW;
        ram_dest = DEST_NONE;
      end
      READ_LOCK: begin
        ram_row  = LOCK_ROW;
        ram_dest = DEST_LOCK;
      end
      READ_GP: begin
        ram_row  = GP_ROW;
        ram_dest = DEST_GP;
      end
      READ_GN: begin
        ram_row  = GN_ROW;
        ram_dest = DEST_GN;
      end
      READ_DRIFT: ram_row = CUSUM_DRIFT_ROW;
      READ_THRESHOLD: ram_row = CUSUM_THRESHOLD_ROW;
      READ_C2: ram_row = CARRIER_COEF2_ROW;
      READ_C1: ram_row = is_fll ? FLL_COEF_ROW : is_costas ? PULLIN_COEF1_ROW : CARRIER_COEF1_ROW;
      READ_C0: ram_row = is_costas ? PULLIN_COEF0_ROW : CARRIER_COEF0_ROW;
      READ_K1: ram_row = CODE_COEF1_ROW;
      READ_K0: ram_row = CODE_COEF0_ROW;
      READ_LOCK_CONFIG: begin
        ram_row  = LOCK_CONFIG_ROW;
        ram_dest = DEST_CARRIER_AIDING;
      end
      READ_CN0_CONFIG: begin
        ram_row  = CN0_CONFIG_ROW;
        ram_dest = DEST_CODE_AIDING;
      end
      READ_S2: begin
        ram_row  = S2_ROW;
        ram_dest = DEST_S2;
      end
      READ_S4_LOW: begin
        ram_row  = S4_LOW_ROW;
        ram_dest = DEST_S4_LOW;
      end
      READ_S4_HIGH: begin
        ram_row  = S4_HIGH_ROW;
        ram_dest = DEST_S4_HIGH;
      end
      STORE_W1C, INIT_STORE_W1C: ram_write = 1'b1;
      STORE_W2C: begin
        ram_write = 1'b1;
        ram_row   = W2C_ROW;
      end
      WRITE_W2C: begin
        ram_write = 1'b1;
        ram_row   = W2C_ROW;
        ram_wdata = {RATE_W{1'b0}};
      end
      STORE_W1D, INIT_STORE_W1D: begin
        ram_write = 1'b1;
        ram_row   = W1D_ROW;
      end
      WRITE_GP: begin
        ram_write = 1'b1;
        ram_row   = GP_ROW;
        ram_wdata = {h_reg, moment2_reg};
      end
      WRITE_GN: begin
        ram_write = 1'b1;
        ram_row   = GN_ROW;
        ram_wdata = {1'b0, moment4_reg[MOMENT2_W-1:0]};
      end
      WRITE_LOCK: begin
        ram_write = 1'b1;
        ram_row   = LOCK_ROW;
        ram_wdata = {1'b0, locked_reg, run_reg, count_reg, cn0_reg};
      end
      WRITE_S2: begin
        ram_write = 1'b1;
        ram_row   = S2_ROW;
        ram_wdata = {1'b0, moment2_reg};
      end
      WRITE_S4_LOW: begin
        ram_write = 1'b1;
        ram_row   = S4_LOW_ROW;
        ram_wdata = moment4_reg[RATE_W-1:0];
      end
      WRITE_S4_HIGH: begin
        ram_write = 1'b1;
        ram_row   = S4_HIGH_ROW;
        ram_wdata = {{(RATE_W - MOMENT4_HIGH_W) {1'b0}}, moment4_reg[MOMENT4_W-1:RATE_W]};
      end
      default: ram_request = 1'b0;
    endcase
  end

  // job sequence
  always @(*) begin
    state_next          = state_reg;
    read_pending_next   = ram_grant && !ram_write;
    read_zero_next      = (ram_row < GENERATION_ROW) && !started_reg[s_job_channel];
    read_dest_next      = ram_dest;
    shift_next          = shift_reg;
    spread_next         = spread_reg;
    toggled_next        = toggled_reg;
    crossed_next        = crossed_reg;
    phase_hit_next      = phase_hit_reg;
    change_next         = change_reg;
    carrier_aiding_next = carrier_aiding_reg;
    code_aiding_next    = code_aiding_reg;
    coef_next           = coef_reg;
    carrier_rate_next   = carrier_rate_reg;
    code_rate_next      = code_rate_reg;
    den_next            = den_reg;
    hold_next           = hold_reg;
    angle_next          = angle_reg;
    h_next              = h_reg;
    moment2_next        = moment2_reg;
    moment4_next        = moment4_reg;
    locked_next         = locked_reg;
    run_next            = run_reg;
    count_next          = count_reg;
    cn0_next            = cn0_reg;
    acc_op              = OP_HOLD;
    acc_source          = SOURCE_ZERO;
    select              = `DGN_SUM_PPI;
    difference_index    = step_reg[1:0];
    mul_issue           = 1'b0;
    mul_wait            = 1'b0;
    mul_tag             = OP_ADD;
    mul_a               = short_value;
    mul_b               = short_value;
    cordic_start        = 1'b0;
    cordic_linear       = 1'b0;
    cordic_fold         = 1'b0;
    cordic_clear        = 1'b0;
    cordic_x            = {{(CORDIC_X_W - SUM_W) {sum_ppi[SUM_W-1]}}, sum_ppi};
    cordic_y            = {{(CORDIC_Y_W - SUM_W) {sum_ppq[SUM_W-1]}}, sum_ppq};

    // capture of the previous clock's read
    if (read_pending_reg) begin
      case (read_dest_reg)
        DEST_CARRIER_AIDING: carrier_aiding_next = read_data;
        DEST_CODE_AIDING: code_aiding_next = read_data;
        DEST_NONE: ;
        DEST_GP: begin
          h_next       = read_data[RATE_W-1];
          moment2_next = read_data[MOMENT2_W-1:0];
        end
        DEST_GN: moment4_next = {{(MOMENT4_W - MOMENT2_W) {1'b0}}, read_data[MOMENT2_W-1:0]};
        DEST_LOCK: begin
          cn0_next    = read_data[CN0_W-1:0];
          count_next  = read_data[CN0_W+:COUNT_W];
          run_next    = read_data[CN0_W+COUNT_W+:RUN_W];
          locked_next = read_data[CN0_W+COUNT_W+RUN_W];
        end
        DEST_S2: moment2_next = read_data[MOMENT2_W-1:0];
        DEST_S4_LOW: moment4_next[RATE_W-1:0] = read_data;
        DEST_S4_HIGH: moment4_next[MOMENT4_W-1:RATE_W] = read_data[MOMENT4_HIGH_W-1:0];
        default: coef_next = read_data;
      endcase
    end

    // long multiply steps
    if (long_multiply) begin
      case (step_reg)
        6'd1: begin
          mul_issue = 1'b1;
          mul_tag   = OP_LOAD;
          mul_a     = multiplicand_low;
          mul_b     = multiplier_low;
        end
        6'd2: begin
          mul_issue = 1'b1;
          mul_tag   = OP_SHIFT_ADD;
          mul_a     = multiplicand_low;
          mul_b     = multiplier_high;
        end
        6'd3: begin
          mul_issue = 1'b1;
          mul_tag   = OP_ADD;
          mul_a     = multiplicand_high;
          mul_b     = multiplier_low;
        end
        6'd4: begin
          mul_issue = 1'b1;
          mul_tag   = OP_SHIFT_ADD;
          mul_a     = multiplicand_high;
          mul_b     = multiplier_high;
        end
        default: ;
      endcase
    end

    case (state_reg)
      IDLE: begin
        toggled_next = 1'b0;
        change_next  = 1'b0;
        if (s_job_valid) begin
          if (is_init) state_next = READ_CARRIER_AIDING;
          else if (is_resume) state_next = READ_LOCK;
          else if (is_stop) state_next = WRITE_GENERATION;
          else state_next = READ_GENERATION;
        end
      end
      READ_GENERATION:  if (ram_grant) state_next = CHECK_GENERATION;
      CHECK_GENERATION: begin
        state_next = (current && (is_track || is_fll || is_costas)) ? READ_CARRIER_AIDING : DONE;
      end
      WRITE_GENERATION: if (ram_grant) state_next = DONE;

      // loads
      READ_CARRIER_AIDING: if (ram_grant) state_next = READ_CODE_AIDING;
      READ_CODE_AIDING: if (ram_grant) state_next = is_init ? INIT_LOAD_CARRIER : READ_LOCK;
      READ_LOCK: begin
        if (ram_grant) begin
          if (is_resume) state_next = CLEAR_STATE;
          else if (is_fll) state_next = FLL_SPREAD;
          else if (dual_carrier) state_next = READ_GP;
          else if (code_only) state_next = LOAD_CARRIER_AIDING;
          else state_next = CARRIER_START;
        end
      end
      READ_GP: if (ram_grant) state_next = READ_GN;
      READ_GN: if (ram_grant) state_next = CARRIER_START;

      // frequency discriminator across the two halves
      FLL_SPREAD: begin
        select = (step_reg < 6'd4) ? SELECT_FIRST_HALF + {3'd0, step_reg[1:0]} : SELECT_SECOND_HALF;
        if (step_reg == 6'd0) spread_next = spread;
        else if (step_reg != 6'd4) spread_next = spread_reg | spread;
        if (step_reg == 6'd8) state_next = FLL_NORMALIZE;
      end
      FLL_NORMALIZE: begin
        shift_next = pullin_shift;
        state_next = FLL_DOT;
      end
      FLL_DOT, FLL_CROSS: begin
        difference_index = (state_reg == FLL_CROSS) ? step_reg[2:1] ^ 2'd1 : step_reg[2:1];
        if (!step_reg[0]) begin
          select    = SELECT_FIRST_HALF + {3'd0, step_reg[2:1]};
          hold_next = short_value;
        end else begin
          select    = SELECT_SECOND_HALF;
          mul_issue = step_reg < 6'd8;
          mul_a     = hold_reg;
          if (step_reg[2:1] == 2'd0) mul_tag = OP_LOAD;
          else if (state_reg == FLL_CROSS && step_reg[1]) mul_tag = OP_SUBTRACT;
        end
        if (step_reg > 6'd7 && drained) begin
          state_next = (state_reg == FLL_CROSS) ? CARRIER_START : STORE_DOT;
        end
      end
      STORE_DOT: begin
        den_next   = acc_reg[DEN_W-1:0];
        state_next = FLL_CROSS;
      end

      // carrier discriminators
      CARRIER_START: begin
        cordic_start = 1'b1;
        cordic_fold  = is_costas;
        if (is_fll) begin
          cordic_x = den_reg[CORDIC_X_W-1:0];
          cordic_y = acc_reg[CORDIC_Y_W-1:0];
        end
        state_next = CARRIER_WAIT;
      end
      CARRIER_WAIT: begin
        if (!cordic_busy) begin
          angle_next = cordic_z;
          state_next = dual_carrier ? FOLD_START : carrier_order3 ? READ_C2 : READ_C1;
        end
      end
      FOLD_START: begin
        cordic_start = 1'b1;
        cordic_fold  = 1'b1;
        cordic_x     = {{(CORDIC_X_W - SUM_W) {sum_dpi[SUM_W-1]}}, sum_dpi};
        cordic_y     = {{(CORDIC_Y_W - SUM_W) {sum_dpq[SUM_W-1]}}, sum_dpq};
        state_next   = FOLD_WAIT;
      end
      FOLD_WAIT:  if (!cordic_busy) state_next = READ_DRIFT;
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
            carrier_rate_next = acc_reg[RATE_W-1:0];
            state_next        = toggled_reg ? CUSUM_ERROR : CUSUM_POSITIVE;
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
              moment2_next = acc_reg[MOMENT2_W-1:0];
              state_next   = CUSUM_NEGATIVE;
            end else begin
              moment4_next = {{(MOMENT4_W - MOMENT2_W) {1'b0}}, acc_reg[MOMENT2_W-1:0]};
              state_next   = READ_THRESHOLD;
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
            crossed_next = !acc_reg[ACC_W-1];
            acc_op       = OP_LOAD;
            acc_source   = SOURCE_MOMENT4;
          end
          default: state_next = (crossed_reg || !acc_reg[ACC_W-1]) ? CUSUM_TOGGLE : CUSUM_ERROR;
        endcase
      end
      CUSUM_TOGGLE: begin
        h_next       = !h_reg;
        moment2_next = {MOMENT2_W{1'b0}};
        moment4_next = {MOMENT4_W{1'b0}};
        toggled_next = 1'b1;
        state_next   = CUSUM_DIFFERENCE;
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
            angle_next = acc_reg[ANGLE_W-1:0];
            state_next = WRITE_GP;
          end
        endcase
      end

      // carrier filter
      READ_C2:      if (ram_grant) state_next = MULTIPLY_T2;
      MULTIPLY_T2:  if (step_reg > 6'd4 && drained) state_next = READ_W2C;
      READ_W2C:     if (ram_grant) state_next = ADD_W2C;
      ADD_W2C: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_READ;
        state_next = STORE_W2C;
      end
      STORE_W2C:    if (ram_grant) state_next = READ_C1;
      READ_C1:      if (ram_grant) state_next = MULTIPLY_T1;
      MULTIPLY_T1:  if (step_reg > 6'd4 && drained) state_next = READ_W1C;
      READ_W1C:     if (ram_grant) state_next = ADD_W1C;
      ADD_W1C: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_READ;
        state_next = carrier_order3 ? READ_W2C_NEW : STORE_W1C;
      end
      READ_W2C_NEW: if (ram_grant) state_next = ADD_W1C_W2C;
      ADD_W1C_W2C: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_READ;
        state_next = STORE_W1C;
      end
      STORE_W1C:    if (ram_grant) state_next = is_fll ? FLL_RATE : READ_C0;
      FLL_RATE: begin
        acc_op     = OP_SATURATE;
        state_next = ADD_CARRIER_AIDING;
      end
      READ_C0:      if (ram_grant) state_next = MULTIPLY_T0;
      MULTIPLY_T0:  if (step_reg > 6'd4 && drained) state_next = READ_W1C_NEW;
      READ_W1C_NEW: if (ram_grant) state_next = ADD_OUT_C;
      ADD_OUT_C: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_READ;
        state_next = CLAMP_OUT_C;
      end
      CLAMP_OUT_C: begin
        acc_op     = OP_SATURATE;
        state_next = ADD_CARRIER_AIDING;
      end
      ADD_CARRIER_AIDING: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_CARRIER_AIDING;
        state_next = STORE_CARRIER_RATE;
      end
      LOAD_CARRIER_AIDING: begin
        acc_op     = OP_LOAD;
        acc_source = SOURCE_CARRIER_AIDING;
        state_next = STORE_CARRIER_RATE;
      end
      STORE_CARRIER_RATE: begin
        carrier_rate_next = acc_sat;
        state_next        = SPREAD;
      end

      // code discriminator
      SPREAD: begin
        select = step_reg[SELECT_W-1:0];
        spread_next = (step_reg == 6'd0) ? spread : spread_reg | spread;
        if (step_reg == 6'd11) state_next = NORMALIZE;
      end
      NORMALIZE: begin
        shift_next = code_shift;
        state_next = DENOMINATOR;
      end
      DENOMINATOR: begin
        case (step_reg)
          6'd0: select = `DGN_SUM_PPI;
          6'd1: select = `DGN_SUM_PPQ;
          6'd2: select = `DGN_SUM_DPI;
          default: select = `DGN_SUM_DPQ;
        endcase
        mul_issue = step_reg < 6'd4;
        mul_tag   = (step_reg == 6'd0) ? OP_LOAD : OP_ADD;
        if (step_reg > 6'd3 && drained) begin
          state_next = STORE_DENOMINATOR;
        end
      end
      STORE_DENOMINATOR: begin
        den_next   = acc_reg[DEN_W-1:0];
        state_next = NUMERATOR;
      end
      NUMERATOR: begin
        case (step_reg)
          6'd0: select = `DGN_SUM_PEI;
          6'd1: select = `DGN_SUM_PLI;
          6'd2: select = `DGN_SUM_PPI;
          6'd3: select = `DGN_SUM_PEQ;
          6'd4: select = `DGN_SUM_PLQ;
          6'd5: select = `DGN_SUM_PPQ;
          6'd6: select = `DGN_SUM_DEI;
          6'd7: select = `DGN_SUM_DLI;
          6'd8: select = `DGN_SUM_DPI;
          6'd9: select = `DGN_SUM_DEQ;
          6'd10: select = `DGN_SUM_DLQ;
          default: select = `DGN_SUM_DPQ;
        endcase
        case (step_reg)
          6'd0, 6'd3, 6'd6, 6'd9:  hold_next = short_value;
          6'd1, 6'd4, 6'd7, 6'd10: hold_next = hold_reg - short_value;
          6'd2, 6'd5, 6'd8, 6'd11: begin
            mul_issue = 1'b1;
            mul_tag   = (step_reg == 6'd2) ? OP_LOAD : OP_ADD;
            mul_a     = hold_reg;
          end
          default:                 ;
        endcase
        if (step_reg > 6'd11 && drained) begin
          state_next = CODE_START;
        end
      end
      CODE_START: begin
        cordic_linear = 1'b1;
        cordic_x      = den_reg[CORDIC_X_W-1:0];
        cordic_y      = acc_reg[CORDIC_Y_W-1:0];
        if (den_reg == {DEN_W{1'b0}}) begin
          cordic_clear = 1'b1;
          state_next   = code_order2 ? READ_K1 : READ_K0;
        end else begin
          cordic_start = 1'b1;
          state_next   = CODE_WAIT;
        end
      end
      CODE_WAIT: if (!cordic_busy) state_next = code_order2 ? READ_K1 : READ_K0;

      // code filter
      READ_K1:      if (ram_grant) state_next = MULTIPLY_U1;
      MULTIPLY_U1:  if (step_reg > 6'd4 && drained) state_next = READ_W1D;
      READ_W1D:     if (ram_grant) state_next = ADD_W1D;
      ADD_W1D: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_READ;
        state_next = STORE_W1D;
      end
      STORE_W1D:    if (ram_grant) state_next = READ_K0;
      READ_K0:      if (ram_grant) state_next = MULTIPLY_U0;
      MULTIPLY_U0:  if (step_reg > 6'd4 && drained) state_next = READ_W1D_NEW;
      READ_W1D_NEW: if (ram_grant) state_next = ADD_OUT_D;
      ADD_OUT_D: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_READ;
        state_next = STORE_OUT_D;
      end
      STORE_OUT_D: begin
        code_rate_next = acc_sat;
        state_next     = carrier_aided ? MULTIPLY_AID : ADD_CODE_AIDING;
      end

      // code rate, shared with the start values
      MULTIPLY_AID: if (step_reg > 6'd4 && drained) state_next = ADD_CODE_AIDING;
      ADD_CODE_AIDING: begin
        acc_op     = carrier_aided ? OP_ADD : OP_LOAD;
        acc_source = SOURCE_CODE_AIDING;
        state_next = ADD_NOMINAL;
      end
      ADD_NOMINAL: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_NOMINAL;
        state_next = is_init ? INIT_REVERSE_CODE : ADD_OUT_D_RATE;
      end
      ADD_OUT_D_RATE: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_CODE_RATE;
        state_next = STORE_CODE_RATE;
      end
      STORE_CODE_RATE: begin
        code_rate_next = acc_clamp;
        state_next     = SEND_RATE;
      end

      // start values
      INIT_LOAD_CARRIER: begin
        acc_op     = OP_LOAD;
        acc_source = SOURCE_INIT_CARRIER;
        state_next = INIT_SUBTRACT_AIDING;
      end
      INIT_SUBTRACT_AIDING: begin
        carrier_rate_next = acc_reg[RATE_W-1:0];
        acc_op            = OP_SUBTRACT;
        acc_source        = SOURCE_CARRIER_AIDING;
        state_next        = INIT_STORE_W1C;
      end
      INIT_STORE_W1C: begin
        h_next       = 1'b0;
        moment2_next = {MOMENT2_W{1'b0}};
        moment4_next = {MOMENT4_W{1'b0}};
        locked_next  = 1'b0;
        run_next     = {RUN_W{1'b0}};
        count_next   = {COUNT_W{1'b0}};
        cn0_next     = {CN0_W{1'b0}};
        if (ram_grant) state_next = carrier_aided ? MULTIPLY_AID : ADD_CODE_AIDING;
      end
      INIT_REVERSE_CODE: begin
        acc_op     = OP_REVERSE;
        acc_source = SOURCE_INIT_CODE;
        state_next = INIT_STORE_W1D;
      end
      INIT_STORE_W1D: if (ram_grant) state_next = WRITE_W2C;
      WRITE_W2C:      if (ram_grant) state_next = WRITE_GP;

      // rate write
      SEND_RATE: if (m_rate_ready) state_next = is_track ? READ_LOCK_CONFIG : SEND_RESULT;

      // phase lock test
      READ_LOCK_CONFIG: if (ram_grant) state_next = READ_CN0_CONFIG;
      READ_CN0_CONFIG: if (ram_grant) state_next = READ_S2;
      READ_S2: if (ram_grant) state_next = READ_S4_LOW;
      READ_S4_LOW: if (ram_grant) state_next = READ_S4_HIGH;
      READ_S4_HIGH: if (ram_grant) state_next = PHASE_FACTORS;
      PHASE_FACTORS: begin
        select = step_reg[1] ? `DGN_SUM_PPQ : `DGN_SUM_PPI;
        mul_tag = OP_LOAD;
        mul_b    = step_reg[1] ? {{(MUL_W - FACTOR_W) {1'b0}}, factor_quadrature} :
            {{(MUL_W - FACTOR_W) {1'b0}}, factor_in_phase};
        mul_issue = step_reg == 6'd0 || step_reg == 6'd2;
        mul_wait = step_reg == 6'd1 || step_reg == 6'd3;
        if (step_reg == 6'd2) den_next = acc_reg[DEN_W-1:0];
        if (step_reg == 6'd4) begin
          coef_next  = acc_reg[RATE_W-1:0];
          state_next = PHASE_PRODUCTS;
        end
      end
      PHASE_PRODUCTS: begin
        select = step_reg[0] ? `DGN_SUM_PPQ : `DGN_SUM_PPI;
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
        phase_hit_next = !acc_reg[ACC_W-1];
        state_next     = (cn0_jobs != {COUNT_W{1'b0}}) ? MOMENT_SHIFT : MOMENT_RESTART;
      end

      // moments of the prompt power
      MOMENT_SHIFT: begin
        shift_next = {1'b0, cn0_shift};
        state_next = MOMENT_POWER;
      end
      MOMENT_POWER: begin
        select    = step_reg[0] ? `DGN_SUM_PPQ : `DGN_SUM_PPI;
        mul_a     = power_value;
        mul_b     = power_value;
        mul_tag   = step_reg[0] ? OP_ADD : OP_LOAD;
        mul_issue = step_reg < 6'd2;
        if (step_reg > 6'd1 && drained) state_next = MOMENT_S2;
      end
      MOMENT_S2: begin
        if (step_reg == 6'd0) begin
          den_next   = acc_reg[DEN_W-1:0];
          acc_op     = OP_ADD;
          acc_source = SOURCE_MOMENT2;
        end else begin
          moment2_next = acc_reg[MOMENT2_W-1:0];
          state_next   = MOMENT_S4;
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
        moment4_next = acc_reg[MOMENT4_W-1:0];
        count_next   = count_up[COUNT_W-1:0];
        state_next   = (count_up >= {1'b0, cn0_jobs}) ? ESTIMATE_D : LOCK_UPDATE;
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
        if (!acc_reg[ACC_W-1]) begin
          cn0_next   = {CN0_W{1'b0}};
          state_next = MOMENT_RESTART;
        end else begin
          acc_op     = OP_REVERSE;
          den_next   = {DEN_W{1'b0}};
          coef_next  = {RATE_W{1'b0}};
          state_next = ROOT;
        end
      end
      ROOT: begin
        acc_op    = OP_QUADRUPLE;
        den_next  = root_fits ? root_difference[DEN_W-1:0] : root_remainder;
        coef_next = {coef_reg[RATE_W-2:0], root_fits};
        if (step_reg == 6'd31) state_next = ROOT_LOAD;
      end
      ROOT_LOAD: begin
        acc_op     = OP_LOAD;
        acc_source = SOURCE_COEF;
        state_next = LOG_ROOT;
      end
      LOG_ROOT: begin
        if (acc_reg[RATE_W-1]) begin
          hold_next  = {{(MUL_W - LOG_W) {1'b0}}, log_value};
          state_next = ERROR_LOAD;
        end else begin
          acc_op = OP_DOUBLE;
        end
      end
      ERROR_LOAD: begin
        acc_op     = OP_LOAD;
        acc_source = SOURCE_MOMENT2;
        state_next = ERROR_SUBTRACT;
      end
      ERROR_SUBTRACT: begin
        acc_op     = OP_SUBTRACT;
        acc_source = SOURCE_COEF;
        state_next = ERROR_TEST;
      end
      ERROR_TEST: begin
        if (error_positive) begin
          state_next = LOG_ERROR;
        end else begin
          cn0_next   = CN0_MAX;
          state_next = MOMENT_RESTART;
        end
      end
      LOG_ERROR: begin
        if (acc_reg[RATE_W-1]) begin
          acc_op     = OP_LOAD;
          acc_source = SOURCE_LOG;
          state_next = LOG_DIFFERENCE;
        end else begin
          acc_op = OP_DOUBLE;
        end
      end
      LOG_DIFFERENCE: begin
        acc_op     = OP_REVERSE;
        acc_source = SOURCE_HOLD;
        state_next = SCALE;
      end
      SCALE: begin
        mul_issue = step_reg == 6'd0;
        mul_tag   = OP_LOAD;
        mul_a     = acc_reg[MUL_W-1:0];
        mul_b     = LOG_SCALE;
        if (step_reg > 6'd0 && drained) state_next = ESTIMATE_STORE;
      end
      ESTIMATE_STORE: begin
        cn0_next   = estimate_clamped;
        state_next = MOMENT_RESTART;
      end
      MOMENT_RESTART: begin
        moment2_next = {MOMENT2_W{1'b0}};
        moment4_next = {MOMENT4_W{1'b0}};
        count_next   = {COUNT_W{1'b0}};
        state_next   = LOCK_UPDATE;
      end

      // lock with hit and miss runs, where a count of 0 turns its change off
      LOCK_UPDATE: begin
        if (locked_reg == lock_hit) begin
          run_next = {RUN_W{1'b0}};
        end else if (run_needed != {RUN_W{1'b0}} && run_up >= run_needed) begin
          locked_next = lock_hit;
          run_next    = {RUN_W{1'b0}};
          change_next = 1'b1;
        end else begin
          run_next = run_up;
        end
        state_next = WRITE_LOCK;
      end
      CLEAR_STATE: begin
        h_next       = 1'b0;
        moment2_next = {MOMENT2_W{1'b0}};
        moment4_next = {MOMENT4_W{1'b0}};
        locked_next  = 1'b0;
        run_next     = {RUN_W{1'b0}};
        count_next   = {COUNT_W{1'b0}};
        state_next   = WRITE_GP;
      end
      WRITE_GP: if (ram_grant) state_next = WRITE_GN;
      WRITE_GN: begin
        if (ram_grant) begin
          if (!is_track) state_next = WRITE_LOCK;
          else state_next = carrier_order3 ? READ_C2 : READ_C1;
        end
      end
      WRITE_LOCK: if (ram_grant) state_next = WRITE_S2;
      WRITE_S2: if (ram_grant) state_next = WRITE_S4_LOW;
      WRITE_S4_LOW: if (ram_grant) state_next = WRITE_S4_HIGH;
      WRITE_S4_HIGH: if (ram_grant) state_next = is_track ? SEND_RESULT : WRITE_GENERATION;
      SEND_RESULT: if (m_result_ready) state_next = DONE;
      default: state_next = IDLE;
    endcase

    // the serial multiplier takes one product at a time, so a step that issues or waits holds
    if ((mul_issue && mul_pending) || (mul_wait && !drained)) begin
      state_next = state_reg;
      step_next  = step_reg;
    end else begin
      step_next = (state_next == state_reg) ? step_reg + 1'b1 : {STEP_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    carrier_aiding_reg <= carrier_aiding_next;
    code_aiding_reg    <= code_aiding_next;
    coef_reg           <= coef_next;
    carrier_rate_reg   <= carrier_rate_next;
    code_rate_reg      <= code_rate_next;
    den_reg            <= den_next;
    hold_reg           <= hold_next;
    acc_reg            <= acc_next;
    angle_reg          <= angle_next;
    spread_reg         <= spread_next;
    h_reg              <= h_next;
    moment2_reg        <= moment2_next;
    moment4_reg        <= moment4_next;
    locked_reg         <= locked_next;
    run_reg            <= run_next;
    count_reg          <= count_next;
    cn0_reg            <= cn0_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= IDLE;
      step_reg         <= {STEP_W{1'b0}};
      read_pending_reg <= 1'b0;
      read_zero_reg    <= 1'b0;
      read_dest_reg    <= DEST_CARRIER_AIDING;
      shift_reg        <= {SHIFT_W{1'b0}};
      toggled_reg      <= 1'b0;
      crossed_reg      <= 1'b0;
      phase_hit_reg    <= 1'b0;
      change_reg       <= 1'b0;
    end else begin
      state_reg        <= state_next;
      step_reg         <= step_next;
      read_pending_reg <= read_pending_next;
      read_zero_reg    <= read_zero_next;
      read_dest_reg    <= read_dest_next;
      shift_reg        <= shift_next;
      toggled_reg      <= toggled_next;
      crossed_reg      <= crossed_next;
      phase_hit_reg    <= phase_hit_next;
      change_reg       <= change_next;
    end
  end

  // whether a channel's loop state rows hold anything yet
  wire job_start = state_reg == IDLE && s_job_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {CHANNELS{1'b0}};
    end else if (job_start && is_init) begin
      started_reg[s_job_channel] <= 1'b1;
    end
  end

  assign s_job_ready           = state_reg == DONE;

  assign m_rate_valid          = state_reg == SEND_RATE;
  assign m_rate_channel        = s_job_channel;
  assign m_rate_generation     = s_job_generation;
  assign m_rate_carrier        = carrier_rate_reg;
  assign m_rate_code           = code_rate_reg;
  assign m_rate_period         = s_job_period;

  assign m_result_valid        = state_reg == SEND_RESULT;
  assign m_result_channel      = s_job_channel;
  assign m_result_generation   = s_job_generation;
  assign m_result_carrier_rate = carrier_rate_reg;
  assign m_result_code_rate    = code_rate_reg;
  assign m_result_period       = s_job_period;
  assign m_result_lock         = is_track && locked_reg;
  assign m_result_lock_change  = is_track && change_reg;
  assign m_result_cn0          = cn0_reg;

endmodule
