`include "dgn_defs.vh"
`include "dgn_loop_defs.vh"

module dgn_loop_proc #(
    parameter CHANNELS = `DGN_CHANNELS,
    parameter LANES    = `DGN_LANES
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

    input  wire                   s_job_valid,
    output wire                   s_job_ready,
    input  wire [`DGN_WORD_W-1:0] s_job_data,
    input  wire                   s_job_last,

    output wire [            LANES-1:0] m_rate_valid,
    input  wire [            LANES-1:0] m_rate_ready,
    output wire [      `DGN_SLOT_W-1:0] m_rate_slot,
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
  localparam LOG_W = 13;
  localparam [RATE_W-1:0] CODE_PER_CARRIER = `DGN_CODE_PER_CARRIER;
  localparam [ACC_W-1:0] HALF_CYCLE = 64'd8388608;

  // rows of a channel's memory block read by the proc itself
  localparam ROW_W = 5;
  localparam [ROW_W-1:0] GENERATION_ROW = 5'd13;
  localparam [ROW_W-1:0] ACTIVE_CARRIER_ROW = 5'd14;
  localparam [ROW_W-1:0] ACTIVE_CODE_ROW = 5'd15;

  // read destinations
  localparam DEST_W = `DGN_LOOP_DEST_W;
  localparam [DEST_W-1:0] DEST_CARRIER_AIDING = `DGN_LOOP_DEST_CARRIER_AIDING;
  localparam [DEST_W-1:0] DEST_CODE_AIDING = `DGN_LOOP_DEST_CODE_AIDING;
  localparam [DEST_W-1:0] DEST_NONE = `DGN_LOOP_DEST_NONE;
  localparam [DEST_W-1:0] DEST_GP = `DGN_LOOP_DEST_GP;
  localparam [DEST_W-1:0] DEST_GN = `DGN_LOOP_DEST_GN;
  localparam [DEST_W-1:0] DEST_LOCK = `DGN_LOOP_DEST_LOCK;
  localparam [DEST_W-1:0] DEST_S2 = `DGN_LOOP_DEST_S2;
  localparam [DEST_W-1:0] DEST_S4_LOW = `DGN_LOOP_DEST_S4_LOW;
  localparam [DEST_W-1:0] DEST_S4_HIGH = `DGN_LOOP_DEST_S4_HIGH;

  // accumulator operations, also carried by the multiplier as product tags
  localparam OP_W = `DGN_LOOP_OP_W;
  localparam [OP_W-1:0] OP_LOAD = `DGN_LOOP_OP_LOAD;
  localparam [OP_W-1:0] OP_ADD = `DGN_LOOP_OP_ADD;
  localparam [OP_W-1:0] OP_SUBTRACT = `DGN_LOOP_OP_SUBTRACT;
  localparam [OP_W-1:0] OP_SHIFT_ADD = `DGN_LOOP_OP_SHIFT_ADD;

  localparam SOURCE_W = `DGN_LOOP_SOURCE_W;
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

  // values on the select port
  localparam [SELECT_W-1:0] SELECT_FIRST_HALF = 5'd12;
  localparam [SELECT_W-1:0] SELECT_SECOND_HALF = 5'd16;

  // job states
  localparam STATE_W = `DGN_LOOP_STATE_W;
  localparam [STATE_W-1:0] IDLE = `DGN_LOOP_IDLE;
  localparam [STATE_W-1:0] READ_CARRIER_AIDING = `DGN_LOOP_READ_CARRIER_AIDING;
  localparam [STATE_W-1:0] READ_CODE_AIDING = `DGN_LOOP_READ_CODE_AIDING;
  localparam [STATE_W-1:0] READ_W1C = `DGN_LOOP_READ_W1C;
  localparam [STATE_W-1:0] READ_W2C = `DGN_LOOP_READ_W2C;
  localparam [STATE_W-1:0] READ_W1D = `DGN_LOOP_READ_W1D;
  localparam [STATE_W-1:0] READ_LOCK = `DGN_LOOP_READ_LOCK;
  localparam [STATE_W-1:0] READ_GP = `DGN_LOOP_READ_GP;
  localparam [STATE_W-1:0] READ_GN = `DGN_LOOP_READ_GN;
  localparam [STATE_W-1:0] FLL_SPREAD = `DGN_LOOP_FLL_SPREAD;
  localparam [STATE_W-1:0] FLL_NORMALIZE = `DGN_LOOP_FLL_NORMALIZE;
  localparam [STATE_W-1:0] FLL_DOT = `DGN_LOOP_FLL_DOT;
  localparam [STATE_W-1:0] STORE_DOT = `DGN_LOOP_STORE_DOT;
  localparam [STATE_W-1:0] FLL_CROSS = `DGN_LOOP_FLL_CROSS;
  localparam [STATE_W-1:0] CARRIER_START = `DGN_LOOP_CARRIER_START;
  localparam [STATE_W-1:0] CARRIER_WAIT = `DGN_LOOP_CARRIER_WAIT;
  localparam [STATE_W-1:0] FOLD_START = `DGN_LOOP_FOLD_START;
  localparam [STATE_W-1:0] FOLD_WAIT = `DGN_LOOP_FOLD_WAIT;
  localparam [STATE_W-1:0] READ_DRIFT = `DGN_LOOP_READ_DRIFT;
  localparam [STATE_W-1:0] CUSUM_ERROR = `DGN_LOOP_CUSUM_ERROR;
  localparam [STATE_W-1:0] READ_C2 = `DGN_LOOP_READ_C2;
  localparam [STATE_W-1:0] MULTIPLY_T2 = `DGN_LOOP_MULTIPLY_T2;
  localparam [STATE_W-1:0] ADD_W2C = `DGN_LOOP_ADD_W2C;
  localparam [STATE_W-1:0] STORE_W2C = `DGN_LOOP_STORE_W2C;
  localparam [STATE_W-1:0] READ_C1 = `DGN_LOOP_READ_C1;
  localparam [STATE_W-1:0] MULTIPLY_T1 = `DGN_LOOP_MULTIPLY_T1;
  localparam [STATE_W-1:0] ADD_W1C = `DGN_LOOP_ADD_W1C;
  localparam [STATE_W-1:0] ADD_W1C_W2C = `DGN_LOOP_ADD_W1C_W2C;
  localparam [STATE_W-1:0] STORE_W1C = `DGN_LOOP_STORE_W1C;
  localparam [STATE_W-1:0] FLL_RATE = `DGN_LOOP_FLL_RATE;
  localparam [STATE_W-1:0] READ_C0 = `DGN_LOOP_READ_C0;
  localparam [STATE_W-1:0] MULTIPLY_T0 = `DGN_LOOP_MULTIPLY_T0;
  localparam [STATE_W-1:0] ADD_OUT_C = `DGN_LOOP_ADD_OUT_C;
  localparam [STATE_W-1:0] CLAMP_OUT_C = `DGN_LOOP_CLAMP_OUT_C;
  localparam [STATE_W-1:0] ADD_CARRIER_AIDING = `DGN_LOOP_ADD_CARRIER_AIDING;
  localparam [STATE_W-1:0] LOAD_CARRIER_AIDING = `DGN_LOOP_LOAD_CARRIER_AIDING;
  localparam [STATE_W-1:0] STORE_CARRIER_RATE = `DGN_LOOP_STORE_CARRIER_RATE;
  localparam [STATE_W-1:0] SPREAD = `DGN_LOOP_SPREAD;
  localparam [STATE_W-1:0] NORMALIZE = `DGN_LOOP_NORMALIZE;
  localparam [STATE_W-1:0] DENOMINATOR = `DGN_LOOP_DENOMINATOR;
  localparam [STATE_W-1:0] STORE_DENOMINATOR = `DGN_LOOP_STORE_DENOMINATOR;
  localparam [STATE_W-1:0] NUMERATOR = `DGN_LOOP_NUMERATOR;
  localparam [STATE_W-1:0] CODE_START = `DGN_LOOP_CODE_START;
  localparam [STATE_W-1:0] CODE_WAIT = `DGN_LOOP_CODE_WAIT;
  localparam [STATE_W-1:0] READ_K1 = `DGN_LOOP_READ_K1;
  localparam [STATE_W-1:0] MULTIPLY_U1 = `DGN_LOOP_MULTIPLY_U1;
  localparam [STATE_W-1:0] ADD_W1D = `DGN_LOOP_ADD_W1D;
  localparam [STATE_W-1:0] STORE_W1D = `DGN_LOOP_STORE_W1D;
  localparam [STATE_W-1:0] READ_K0 = `DGN_LOOP_READ_K0;
  localparam [STATE_W-1:0] MULTIPLY_U0 = `DGN_LOOP_MULTIPLY_U0;
  localparam [STATE_W-1:0] ADD_OUT_D = `DGN_LOOP_ADD_OUT_D;
  localparam [STATE_W-1:0] STORE_OUT_D = `DGN_LOOP_STORE_OUT_D;
  localparam [STATE_W-1:0] MULTIPLY_AID = `DGN_LOOP_MULTIPLY_AID;
  localparam [STATE_W-1:0] ADD_CODE_AIDING = `DGN_LOOP_ADD_CODE_AIDING;
  localparam [STATE_W-1:0] ADD_NOMINAL = `DGN_LOOP_ADD_NOMINAL;
  localparam [STATE_W-1:0] ADD_OUT_D_RATE = `DGN_LOOP_ADD_OUT_D_RATE;
  localparam [STATE_W-1:0] STORE_CODE_RATE = `DGN_LOOP_STORE_CODE_RATE;
  localparam [STATE_W-1:0] INIT_LOAD_CARRIER = `DGN_LOOP_INIT_LOAD_CARRIER;
  localparam [STATE_W-1:0] INIT_SUBTRACT_AIDING = `DGN_LOOP_INIT_SUBTRACT_AIDING;
  localparam [STATE_W-1:0] INIT_STORE_W1C = `DGN_LOOP_INIT_STORE_W1C;
  localparam [STATE_W-1:0] INIT_REVERSE_CODE = `DGN_LOOP_INIT_REVERSE_CODE;
  localparam [STATE_W-1:0] INIT_STORE_W1D = `DGN_LOOP_INIT_STORE_W1D;
  localparam [STATE_W-1:0] READ_W2C_NEW = `DGN_LOOP_READ_W2C_NEW;
  localparam [STATE_W-1:0] WRITE_W2C = `DGN_LOOP_WRITE_W2C;
  localparam [STATE_W-1:0] READ_W1C_NEW = `DGN_LOOP_READ_W1C_NEW;
  localparam [STATE_W-1:0] SEND_RATE = `DGN_LOOP_SEND_RATE;
  localparam [STATE_W-1:0] READ_LOCK_CONFIG = `DGN_LOOP_READ_LOCK_CONFIG;
  localparam [STATE_W-1:0] READ_CN0_CONFIG = `DGN_LOOP_READ_CN0_CONFIG;
  localparam [STATE_W-1:0] READ_S2 = `DGN_LOOP_READ_S2;
  localparam [STATE_W-1:0] READ_S4_LOW = `DGN_LOOP_READ_S4_LOW;
  localparam [STATE_W-1:0] READ_S4_HIGH = `DGN_LOOP_READ_S4_HIGH;
  localparam [STATE_W-1:0] PHASE_FACTORS = `DGN_LOOP_PHASE_FACTORS;
  localparam [STATE_W-1:0] PHASE_PRODUCTS = `DGN_LOOP_PHASE_PRODUCTS;
  localparam [STATE_W-1:0] MOMENT_SHIFT = `DGN_LOOP_MOMENT_SHIFT;
  localparam [STATE_W-1:0] MOMENT_POWER = `DGN_LOOP_MOMENT_POWER;
  localparam [STATE_W-1:0] LOCK_UPDATE = `DGN_LOOP_LOCK_UPDATE;
  localparam [STATE_W-1:0] CLEAR_STATE = `DGN_LOOP_CLEAR_STATE;
  localparam [STATE_W-1:0] WRITE_GP = `DGN_LOOP_WRITE_GP;
  localparam [STATE_W-1:0] WRITE_GN = `DGN_LOOP_WRITE_GN;
  localparam [STATE_W-1:0] WRITE_LOCK = `DGN_LOOP_WRITE_LOCK;
  localparam [STATE_W-1:0] WRITE_S2 = `DGN_LOOP_WRITE_S2;
  localparam [STATE_W-1:0] WRITE_S4_LOW = `DGN_LOOP_WRITE_S4_LOW;
  localparam [STATE_W-1:0] WRITE_S4_HIGH = `DGN_LOOP_WRITE_S4_HIGH;
  localparam [STATE_W-1:0] SEND_RESULT = `DGN_LOOP_SEND_RESULT;
  localparam [STATE_W-1:0] DONE = `DGN_LOOP_DONE;
  localparam [STATE_W-1:0] READ_W1D_NEW = `DGN_LOOP_READ_W1D_NEW;
  localparam [STATE_W-1:0] READ_GENERATION = `DGN_LOOP_READ_GENERATION;
  localparam [STATE_W-1:0] CHECK_GENERATION = `DGN_LOOP_CHECK_GENERATION;
  localparam [STATE_W-1:0] WRITE_GENERATION = `DGN_LOOP_WRITE_GENERATION;


  // job words
  wire                            receive_busy;
  wire                            job_valid;
  wire                            job_done;
  wire [     `DGN_JOB_TYPE_W-1:0] job_type;
  wire [      `DGN_CHANNEL_W-1:0] job_channel;
  wire [          `DGN_GEN_W-1:0] job_generation;
  wire [    `DGN_JOB_FLAGS_W-1:0] job_flags;
  wire [   `DGN_PERIOD_LOW_W-1:0] job_period;
  wire [`DGN_COHERENT_SUMS_W-1:0] job_sums;
  wire [    `DGN_HALF_SUMS_W-1:0] job_half_sums;
  wire [         `DGN_RATE_W-1:0] job_init_carrier;
  wire [         `DGN_RATE_W-1:0] job_init_code;

  dgn_loop_receive u_receive (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_job_valid     (s_job_valid),
      .s_job_ready     (s_job_ready),
      .s_job_data      (s_job_data),
      .s_job_last      (s_job_last),
      .busy            (receive_busy),
      .job_valid       (job_valid),
      .job_done        (job_done),
      .job_type        (job_type),
      .job_channel     (job_channel),
      .job_generation  (job_generation),
      .job_flags       (job_flags),
      .job_period      (job_period),
      .job_sums        (job_sums),
      .job_half_sums   (job_half_sums),
      .job_init_carrier(job_init_carrier),
      .job_init_code   (job_init_code)
  );

  // job activity, read only by the bound checker and the unit testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire job_idle;
  wire job_running;
  /* verilator lint_on UNUSEDSIGNAL */

  // rate writes go to the lane that holds the channel
  wire rate_valid;
  wire rate_ready = |(m_rate_ready & m_rate_valid);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rate
      assign m_rate_valid[lane] = rate_valid && (job_channel[`DGN_CHANNEL_W-1:`DGN_SLOT_W] == lane);
    end
  endgenerate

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
  reg signed [MUL_W-1:0] late_reg;
  reg signed [MUL_W-1:0] late_next;
  reg signed [MUL_W-1:0] hold_next;
  wire signed [ACC_W-1:0] acc;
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
  wire [`DGN_JOB_FLAGS_W-1:0] flags = job_flags;
  wire is_track = job_type == `DGN_JOB_TRACK;
  wire is_init = job_type == `DGN_JOB_INIT;
  wire is_stop = job_type == `DGN_JOB_STOP;
  wire is_fll = job_type == `DGN_JOB_FLL;
  wire is_costas = job_type == `DGN_JOB_COSTAS;
  wire is_resume = job_type == `DGN_JOB_RESUME;
  wire carrier_aided = flags[`DGN_JOB_CARRIER_AIDED];
  wire carrier_order3 = is_track && flags[`DGN_JOB_CARRIER_ORDER3];
  wire code_order2 = flags[`DGN_JOB_CODE_ORDER2];
  wire code_only = is_track && flags[`DGN_JOB_TRACK_MODE] == `DGN_TRACK_CODE_ONLY;
  wire dual_carrier = is_track && flags[`DGN_JOB_TRACK_MODE] == `DGN_TRACK_DUAL_CUSUM;

  wire [SUM_W-1:0] sum_ppi = job_sums[`DGN_SUM_PPI*SUM_W+:SUM_W];
  wire [SUM_W-1:0] sum_ppq = job_sums[`DGN_SUM_PPQ*SUM_W+:SUM_W];
  wire [SUM_W-1:0] sum_dpi = job_sums[`DGN_SUM_DPI*SUM_W+:SUM_W];
  wire [SUM_W-1:0] sum_dpq = job_sums[`DGN_SUM_DPQ*SUM_W+:SUM_W];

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
  reg [SELECT_W-1:0] select_reg;
  reg [SELECT_W-1:0] select_next;
  reg [1:0] difference_reg;
  reg [1:0] difference_next;
  reg stalled;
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
      .sums            (job_sums),
      .half_sums       (job_half_sums),
      .select          (select_reg),
      .difference_index(difference_reg),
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
  wire mul_ready;
  wire mul_pending;
  wire product_next_valid;
  wire [OP_W-1:0] product_next_tag;
  wire signed [PRODUCT_W-1:0] product;

  dgn_multiplier #(
      .OPERAND_W(MUL_W),
      .TAG_W    (OP_W)
  ) u_multiplier (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue             (mul_issue && mul_ready),
      .issue_tag         (mul_tag),
      .a                 (mul_a),
      .b                 (mul_b),
      .ready             (mul_ready),
      .pending           (mul_pending),
      .product_next_valid(product_next_valid),
      .product_next_tag  (product_next_tag),
      .product           (product)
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

  // early minus late of the numerator, formed from registers ahead of the multiplier so that the
  // subtraction stays off the path through the sums
  wire signed [MUL_W-1:0] early_minus_late = hold_reg - late_reg;

  // memory port
  wire ram_request;
  wire ram_write;
  wire [ROW_W-1:0] ram_row;
  wire [RATE_W-1:0] ram_wdata;
  wire [DEST_W-1:0] ram_dest;
  wire ram_grant;
  wire [`DGN_DATA_W-1:0] ram_rdata;
  // rows below the generation row are never filled, so they read as zero until the first INIT
  wire [`DGN_DATA_W-1:0] read_data = read_zero_reg ? {`DGN_DATA_W{1'b0}} : ram_rdata;
  wire current = read_data[GEN_W-1:0] == job_generation;

  // cusum on the data minus pilot phase
  wire cusum_step = (state_reg >= READ_DRIFT) && (state_reg <= CUSUM_ERROR);
  wire [STATE_W-1:0] cusum_state_next;
  wire carrier_rate_load;
  wire [RATE_W-1:0] carrier_rate_value;
  wire cusum_moment2_load;
  wire [MOMENT2_W-1:0] cusum_moment2_value;
  wire cusum_moment4_load;
  wire [MOMENT4_W-1:0] cusum_moment4_value;
  wire crossed_load;
  wire crossed_value;
  wire h_load;
  wire h_value;
  wire toggled_load;
  wire toggled_value;
  wire angle_load;
  wire [ANGLE_W-1:0] angle_value;

  dgn_loop_cusum #(
      .ACC_W    (ACC_W),
      .RATE_W   (RATE_W),
      .MOMENT2_W(MOMENT2_W),
      .MOMENT4_W(MOMENT4_W),
      .ANGLE_W  (ANGLE_W),
      .STEP_W   (STEP_W)
  ) u_cusum (
      .state_reg         (state_reg),
      .step_reg          (step_reg),
      .ram_grant         (ram_grant),
      .acc               (acc),
      .carrier_rate_reg  (carrier_rate_reg),
      .toggled_reg       (toggled_reg),
      .crossed_reg       (crossed_reg),
      .h_reg             (h_reg),
      .state_next        (cusum_state_next),
      .carrier_rate_load (carrier_rate_load),
      .carrier_rate_value(carrier_rate_value),
      .moment2_load      (cusum_moment2_load),
      .moment2_value     (cusum_moment2_value),
      .moment4_load      (cusum_moment4_load),
      .moment4_value     (cusum_moment4_value),
      .crossed_load      (crossed_load),
      .crossed_value     (crossed_value),
      .h_load            (h_load),
      .h_value           (h_value),
      .toggled_load      (toggled_load),
      .toggled_value     (toggled_value),
      .angle_load        (angle_load),
      .angle_value       (angle_value)
  );

  // lock test, moments and the C/N0 estimate
  wire status_step = (state_reg >= PHASE_FACTORS) && (state_reg <= LOCK_UPDATE);
  wire [STATE_W-1:0] status_state_next;
  wire status_mul_issue;
  wire status_mul_wait;
  wire [OP_W-1:0] status_mul_tag;
  wire signed [MUL_W-1:0] status_mul_a;
  wire signed [MUL_W-1:0] status_mul_b;
  wire [LOG_W-1:0] log_value;
  wire den_load;
  wire [DEN_W-1:0] den_value;
  wire coef_load;
  wire [RATE_W-1:0] coef_value;
  wire hold_load;
  wire signed [MUL_W-1:0] hold_value;
  wire moment2_load;
  wire [MOMENT2_W-1:0] moment2_value;
  wire moment4_load;
  wire [MOMENT4_W-1:0] moment4_value;
  wire count_load;
  wire [COUNT_W-1:0] count_value;
  wire cn0_load;
  wire [CN0_W-1:0] cn0_value;
  wire run_load;
  wire [RUN_W-1:0] run_value;
  wire locked_load;
  wire locked_value;
  wire change_load;
  wire change_value;
  wire phase_hit_load;
  wire phase_hit_value;
  wire shift_load;
  wire [SHIFT_W-1:0] shift_value;

  dgn_loop_status #(
      .ACC_W    (ACC_W),
      .RATE_W   (RATE_W),
      .DEN_W    (DEN_W),
      .MUL_W    (MUL_W),
      .MOMENT2_W(MOMENT2_W),
      .MOMENT4_W(MOMENT4_W),
      .COUNT_W  (COUNT_W),
      .RUN_W    (RUN_W),
      .SHIFT_W  (SHIFT_W),
      .STEP_W   (STEP_W),
      .LOG_W    (LOG_W)
  ) u_status (
      .state_reg      (state_reg),
      .step_reg       (step_reg),
      .drained        (drained),
      .acc            (acc),
      .den_reg        (den_reg),
      .coef_reg       (coef_reg),
      .moment2_reg    (moment2_reg),
      .moment4_reg    (moment4_reg),
      .count_reg      (count_reg),
      .cn0_reg        (cn0_reg),
      .run_reg        (run_reg),
      .locked_reg     (locked_reg),
      .phase_hit_reg  (phase_hit_reg),
      .lock_config    (carrier_aiding_reg),
      .cn0_config     (code_aiding_reg),
      .short_value    (short_value),
      .power_value    (power_value),
      .state_next     (status_state_next),
      .mul_issue      (status_mul_issue),
      .mul_wait       (status_mul_wait),
      .mul_tag        (status_mul_tag),
      .mul_a          (status_mul_a),
      .mul_b          (status_mul_b),
      .log_value      (log_value),
      .den_load       (den_load),
      .den_value      (den_value),
      .coef_load      (coef_load),
      .coef_value     (coef_value),
      .hold_load      (hold_load),
      .hold_value     (hold_value),
      .moment2_load   (moment2_load),
      .moment2_value  (moment2_value),
      .moment4_load   (moment4_load),
      .moment4_value  (moment4_value),
      .count_load     (count_load),
      .count_value    (count_value),
      .cn0_load       (cn0_load),
      .cn0_value      (cn0_value),
      .run_load       (run_load),
      .run_value      (run_value),
      .locked_load    (locked_load),
      .locked_value   (locked_value),
      .change_load    (change_load),
      .change_value   (change_value),
      .phase_hit_load (phase_hit_load),
      .phase_hit_value(phase_hit_value),
      .shift_load     (shift_load),
      .shift_value    (shift_value)
  );

  // accumulator, with its operation and operand planned a clock ahead to keep the step decode
  // off the paths through the adder
  wire [OP_W-1:0] planned_op;
  wire [SOURCE_W-1:0] planned_source;

  dgn_loop_operation #(
      .ACC_W (ACC_W),
      .RATE_W(RATE_W),
      .STEP_W(STEP_W)
  ) u_operation (
      .clk               (clk),
      .rst_n             (rst_n),
      .state_reg         (state_reg),
      .step_reg          (step_reg),
      .ram_grant         (ram_grant),
      .drained           (drained),
      .is_init           (is_init),
      .is_fll            (is_fll),
      .is_resume         (is_resume),
      .code_only         (code_only),
      .dual_carrier      (dual_carrier),
      .carrier_aided     (carrier_aided),
      .toggled_reg       (toggled_reg),
      .crossed_reg       (crossed_reg),
      .carrier_rate_reg  (carrier_rate_reg),
      .product_next_valid(product_next_valid),
      .product_next_tag  (product_next_tag),
      .acc               (acc),
      .op                (planned_op),
      .source            (planned_source)
  );

  // one operand bit at most is set, so the operand is an and-or of the sources
  wire [ACC_W-1:0] source_operand =
      ({ACC_W{|(planned_source & SOURCE_READ)}} & {{HEAD_W{read_data[RATE_W-1]}}, read_data}) |
      ({ACC_W{|(planned_source & SOURCE_CARRIER_AIDING)}} &
       {{HEAD_W{carrier_aiding_reg[RATE_W-1]}}, carrier_aiding_reg}) |
      ({ACC_W{|(planned_source & SOURCE_CODE_AIDING)}} &
       {{HEAD_W{code_aiding_reg[RATE_W-1]}}, code_aiding_reg}) |
      ({ACC_W{|(planned_source & SOURCE_NOMINAL)}} & {{HEAD_W{1'b0}}, code_nominal}) |
      ({ACC_W{|(planned_source & SOURCE_CODE_RATE)}} &
       {{HEAD_W{code_rate_reg[RATE_W-1]}}, code_rate_reg}) |
      ({ACC_W{|(planned_source & SOURCE_INIT_CARRIER)}} &
       {{HEAD_W{job_init_carrier[RATE_W-1]}}, job_init_carrier}) |
      ({ACC_W{|(planned_source & SOURCE_INIT_CODE)}} & {{HEAD_W{1'b0}}, job_init_code}) |
      ({ACC_W{|(planned_source & SOURCE_Z)}} &
       {{(ACC_W - ANGLE_W) {cordic_z[ANGLE_W-1]}}, cordic_z}) |
      ({ACC_W{|(planned_source & SOURCE_ANGLE)}} &
       {{(ACC_W - ANGLE_W) {angle_reg[ANGLE_W-1]}}, angle_reg}) |
      ({ACC_W{|(planned_source & SOURCE_HALF_CYCLE) && h_reg}} & HALF_CYCLE) |
      ({ACC_W{|(planned_source & SOURCE_COEF)}} & {{HEAD_W{1'b0}}, coef_reg}) |
      ({ACC_W{|(planned_source & SOURCE_CARRIER_RATE)}} &
       {{HEAD_W{carrier_rate_reg[RATE_W-1]}}, carrier_rate_reg}) |
      ({ACC_W{|(planned_source & SOURCE_MOMENT2)}} &
       {{(ACC_W - MOMENT2_W) {1'b0}}, moment2_reg}) |
      ({ACC_W{|(planned_source & SOURCE_MOMENT4)}} &
       {{(ACC_W - MOMENT2_W) {1'b0}}, moment4_reg[MOMENT2_W-1:0]}) |
      ({ACC_W{|(planned_source & SOURCE_HOLD)}} &
       {{(ACC_W - MUL_W) {hold_reg[MUL_W-1]}}, hold_reg}) |
      ({ACC_W{|(planned_source & SOURCE_LOG)}} & {{(ACC_W - LOG_W) {1'b0}}, log_value}) |
      ({ACC_W{|(planned_source & SOURCE_PRODUCT)}} &
       {{(ACC_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product});
  wire [RATE_W-1:0] acc_sat;
  wire [RATE_W-1:0] acc_clamp;

  dgn_loop_accumulator #(
      .ACC_W (ACC_W),
      .RATE_W(RATE_W)
  ) u_accumulator (
      .clk      (clk),
      .op       (planned_op),
      .operand  (source_operand),
      .acc      (acc),
      .saturated(acc_sat),
      .clamped  (acc_clamp)
  );

  // state memory and host registers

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
      .job_ram_channel (job_channel),
      .job_ram_row     (ram_row),
      .job_ram_wdata   (ram_wdata),
      .job_ram_grant   (ram_grant),
      .ram_rdata       (ram_rdata)
  );

  dgn_loop_rows #(
      .RATE_W            (RATE_W),
      .ROW_W             (ROW_W),
      .GEN_W             (GEN_W),
      .MOMENT2_W         (MOMENT2_W),
      .MOMENT4_W         (MOMENT4_W),
      .COUNT_W           (COUNT_W),
      .RUN_W             (RUN_W),
      .GENERATION_ROW    (GENERATION_ROW),
      .ACTIVE_CARRIER_ROW(ACTIVE_CARRIER_ROW),
      .ACTIVE_CODE_ROW   (ACTIVE_CODE_ROW)
  ) u_rows (
      .state_reg  (state_reg),
      .is_fll     (is_fll),
      .is_costas  (is_costas),
      .saturated  (acc_sat),
      .generation (job_generation),
      .h_reg      (h_reg),
      .moment2_reg(moment2_reg),
      .moment4_reg(moment4_reg),
      .locked_reg (locked_reg),
      .run_reg    (run_reg),
      .count_reg  (count_reg),
      .cn0_reg    (cn0_reg),
      .ram_request(ram_request),
      .ram_write  (ram_write),
      .ram_row    (ram_row),
      .ram_wdata  (ram_wdata),
      .ram_dest   (ram_dest)
  );

  // job sequence
  always @(*) begin
    state_next          = state_reg;
    read_pending_next   = ram_grant && !ram_write;
    read_zero_next      = (ram_row < GENERATION_ROW) && !started_reg[job_channel];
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
    late_next           = late_reg;
    angle_next          = angle_reg;
    h_next              = h_reg;
    moment2_next        = moment2_reg;
    moment4_next        = moment4_reg;
    locked_next         = locked_reg;
    run_next            = run_reg;
    count_next          = count_reg;
    cn0_next            = cn0_reg;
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
        if (job_valid) begin
          if (is_init) state_next = READ_CARRIER_AIDING;
          else if (is_resume) state_next = READ_LOCK;
          else if (is_stop) state_next = WRITE_GENERATION;
          else state_next = READ_GENERATION;
        end
      end
      READ_GENERATION: if (ram_grant) state_next = CHECK_GENERATION;
      CHECK_GENERATION:
      state_next = (current && (is_track || is_fll || is_costas)) ? READ_CARRIER_AIDING : DONE;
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
        if (step_reg == 6'd0) spread_next = spread;
        else if (step_reg != 6'd4) spread_next = spread_reg | spread;
        if (step_reg == 6'd8) state_next = FLL_NORMALIZE;
      end
      FLL_NORMALIZE: begin
        shift_next = pullin_shift;
        state_next = FLL_DOT;
      end
      FLL_DOT, FLL_CROSS: begin
        if (!step_reg[0]) begin
          hold_next = short_value;
        end else begin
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
        den_next   = acc[DEN_W-1:0];
        state_next = FLL_CROSS;
      end

      // carrier discriminators
      CARRIER_START: begin
        cordic_start = 1'b1;
        cordic_fold  = is_costas;
        if (is_fll) begin
          cordic_x = den_reg[CORDIC_X_W-1:0];
          cordic_y = acc[CORDIC_Y_W-1:0];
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
      FOLD_WAIT:           if (!cordic_busy) state_next = READ_DRIFT;
      // carrier filter
      READ_C2:             if (ram_grant) state_next = MULTIPLY_T2;
      MULTIPLY_T2:         if (step_reg > 6'd4 && drained) state_next = READ_W2C;
      READ_W2C:            if (ram_grant) state_next = ADD_W2C;
      ADD_W2C:             state_next = STORE_W2C;
      STORE_W2C:           if (ram_grant) state_next = READ_C1;
      READ_C1:             if (ram_grant) state_next = MULTIPLY_T1;
      MULTIPLY_T1:         if (step_reg > 6'd4 && drained) state_next = READ_W1C;
      READ_W1C:            if (ram_grant) state_next = ADD_W1C;
      ADD_W1C:             state_next = carrier_order3 ? READ_W2C_NEW : STORE_W1C;
      READ_W2C_NEW:        if (ram_grant) state_next = ADD_W1C_W2C;
      ADD_W1C_W2C:         state_next = STORE_W1C;
      STORE_W1C:           if (ram_grant) state_next = is_fll ? FLL_RATE : READ_C0;
      FLL_RATE:            state_next = ADD_CARRIER_AIDING;
      READ_C0:             if (ram_grant) state_next = MULTIPLY_T0;
      MULTIPLY_T0:         if (step_reg > 6'd4 && drained) state_next = READ_W1C_NEW;
      READ_W1C_NEW:        if (ram_grant) state_next = ADD_OUT_C;
      ADD_OUT_C:           state_next = CLAMP_OUT_C;
      CLAMP_OUT_C:         state_next = ADD_CARRIER_AIDING;
      ADD_CARRIER_AIDING:  state_next = STORE_CARRIER_RATE;
      LOAD_CARRIER_AIDING: state_next = STORE_CARRIER_RATE;
      STORE_CARRIER_RATE: begin
        carrier_rate_next = acc_sat;
        state_next        = SPREAD;
      end

      // code discriminator
      SPREAD: begin
        spread_next = (step_reg == 6'd0) ? spread : spread_reg | spread;
        if (step_reg == 6'd11) state_next = NORMALIZE;
      end
      NORMALIZE: begin
        shift_next = code_shift;
        state_next = DENOMINATOR;
      end
      DENOMINATOR: begin
        mul_issue = step_reg < 6'd4;
        mul_tag   = (step_reg == 6'd0) ? OP_LOAD : OP_ADD;
        if (step_reg > 6'd3 && drained) begin
          state_next = STORE_DENOMINATOR;
        end
      end
      STORE_DENOMINATOR: begin
        den_next   = acc[DEN_W-1:0];
        state_next = NUMERATOR;
      end
      NUMERATOR: begin
        case (step_reg)
          6'd0, 6'd3, 6'd6, 6'd9:  hold_next = short_value;
          6'd1, 6'd4, 6'd7, 6'd10: late_next = short_value;
          6'd2, 6'd5, 6'd8, 6'd11: begin
            mul_issue = 1'b1;
            mul_tag   = (step_reg == 6'd2) ? OP_LOAD : OP_ADD;
            mul_a     = early_minus_late;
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
        cordic_y      = acc[CORDIC_Y_W-1:0];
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
      ADD_W1D:      state_next = STORE_W1D;
      STORE_W1D:    if (ram_grant) state_next = READ_K0;
      READ_K0:      if (ram_grant) state_next = MULTIPLY_U0;
      MULTIPLY_U0:  if (step_reg > 6'd4 && drained) state_next = READ_W1D_NEW;
      READ_W1D_NEW: if (ram_grant) state_next = ADD_OUT_D;
      ADD_OUT_D:    state_next = STORE_OUT_D;
      STORE_OUT_D: begin
        code_rate_next = acc_sat;
        state_next     = carrier_aided ? MULTIPLY_AID : ADD_CODE_AIDING;
      end

      // code rate, shared with the start values
      MULTIPLY_AID: if (step_reg > 6'd4 && drained) state_next = ADD_CODE_AIDING;
      ADD_CODE_AIDING: state_next = ADD_NOMINAL;
      ADD_NOMINAL: state_next = is_init ? INIT_REVERSE_CODE : ADD_OUT_D_RATE;
      ADD_OUT_D_RATE: state_next = STORE_CODE_RATE;
      STORE_CODE_RATE: begin
        code_rate_next = acc_clamp;
        state_next     = SEND_RATE;
      end

      // start values
      INIT_LOAD_CARRIER: state_next = INIT_SUBTRACT_AIDING;
      INIT_SUBTRACT_AIDING: begin
        carrier_rate_next = acc[RATE_W-1:0];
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
      INIT_REVERSE_CODE: state_next = INIT_STORE_W1D;
      INIT_STORE_W1D:    if (ram_grant) state_next = WRITE_W2C;
      WRITE_W2C:         if (ram_grant) state_next = WRITE_GP;

      // rate write
      SEND_RATE: if (rate_ready) state_next = is_track ? READ_LOCK_CONFIG : SEND_RESULT;

      // phase lock test
      READ_LOCK_CONFIG: if (ram_grant) state_next = READ_CN0_CONFIG;
      READ_CN0_CONFIG:  if (ram_grant) state_next = READ_S2;
      READ_S2:          if (ram_grant) state_next = READ_S4_LOW;
      READ_S4_LOW:      if (ram_grant) state_next = READ_S4_HIGH;
      READ_S4_HIGH:     if (ram_grant) state_next = PHASE_FACTORS;
      CLEAR_STATE: begin
        h_next       = 1'b0;
        moment2_next = {MOMENT2_W{1'b0}};
        moment4_next = {MOMENT4_W{1'b0}};
        locked_next  = 1'b0;
        run_next     = {RUN_W{1'b0}};
        count_next   = {COUNT_W{1'b0}};
        state_next   = WRITE_GP;
      end
      WRITE_GP:         if (ram_grant) state_next = WRITE_GN;
      WRITE_GN: begin
        if (ram_grant) begin
          if (!is_track) state_next = WRITE_LOCK;
          else state_next = carrier_order3 ? READ_C2 : READ_C1;
        end
      end
      WRITE_LOCK:       if (ram_grant) state_next = WRITE_S2;
      WRITE_S2:         if (ram_grant) state_next = WRITE_S4_LOW;
      WRITE_S4_LOW:     if (ram_grant) state_next = WRITE_S4_HIGH;
      WRITE_S4_HIGH:    if (ram_grant) state_next = is_track ? SEND_RESULT : WRITE_GENERATION;
      SEND_RESULT:      if (m_result_ready) state_next = DONE;
      default:          state_next = IDLE;
    endcase

    // cusum steps
    if (cusum_step) begin
      state_next = cusum_state_next;
    end
    if (carrier_rate_load) carrier_rate_next = carrier_rate_value;
    if (cusum_moment2_load) moment2_next = cusum_moment2_value;
    if (cusum_moment4_load) moment4_next = cusum_moment4_value;
    if (crossed_load) crossed_next = crossed_value;
    if (h_load) h_next = h_value;
    if (toggled_load) toggled_next = toggled_value;
    if (angle_load) angle_next = angle_value;

    // lock and C/N0 steps
    if (status_step) begin
      state_next = status_state_next;
      mul_issue  = status_mul_issue;
      mul_wait   = status_mul_wait;
      mul_tag    = status_mul_tag;
      mul_a      = status_mul_a;
      mul_b      = status_mul_b;
    end
    if (den_load) den_next = den_value;
    if (coef_load) coef_next = coef_value;
    if (hold_load) hold_next = hold_value;
    if (moment2_load) moment2_next = moment2_value;
    if (moment4_load) moment4_next = moment4_value;
    if (count_load) count_next = count_value;
    if (cn0_load) cn0_next = cn0_value;
    if (run_load) run_next = run_value;
    if (locked_load) locked_next = locked_value;
    if (change_load) change_next = change_value;
    if (phase_hit_load) phase_hit_next = phase_hit_value;
    if (shift_load) shift_next = shift_value;

    // a step holds while the multiplier cannot take its product or while it waits for a product
    stalled = (mul_issue && !mul_ready) || (mul_wait && !drained);
    if (stalled) begin
      state_next = state_reg;
      step_next  = step_reg;
    end else begin
      step_next = (state_next == state_reg) ? step_reg + 1'b1 : {STEP_W{1'b0}};
    end
  end

  // sum select and second-half index of a step
  function [SELECT_W+1:0] sum_select;
    input [STATE_W-1:0] state;
    input [STEP_W-1:0] step;
    reg [SELECT_W-1:0] select_value;
    reg [1:0] difference_value;
    begin
      select_value     = `DGN_SUM_PPI;
      difference_value = step[1:0];
      case (state)
        FLL_SPREAD: begin
          if (step < 6'd4) select_value = SELECT_FIRST_HALF + {3'd0, step[1:0]};
          else select_value = SELECT_SECOND_HALF;
        end
        FLL_DOT, FLL_CROSS: begin
          difference_value = (state == FLL_CROSS) ? step[2:1] ^ 2'd1 : step[2:1];
          if (!step[0]) select_value = SELECT_FIRST_HALF + {3'd0, step[2:1]};
          else select_value = SELECT_SECOND_HALF;
        end
        SPREAD: select_value = step[SELECT_W-1:0];
        DENOMINATOR: begin
          case (step)
            6'd0: select_value = `DGN_SUM_PPI;
            6'd1: select_value = `DGN_SUM_PPQ;
            6'd2: select_value = `DGN_SUM_DPI;
            default: select_value = `DGN_SUM_DPQ;
          endcase
        end
        NUMERATOR: begin
          case (step)
            6'd0: select_value = `DGN_SUM_PEI;
            6'd1: select_value = `DGN_SUM_PLI;
            6'd2: select_value = `DGN_SUM_PPI;
            6'd3: select_value = `DGN_SUM_PEQ;
            6'd4: select_value = `DGN_SUM_PLQ;
            6'd5: select_value = `DGN_SUM_PPQ;
            6'd6: select_value = `DGN_SUM_DEI;
            6'd7: select_value = `DGN_SUM_DLI;
            6'd8: select_value = `DGN_SUM_DPI;
            6'd9: select_value = `DGN_SUM_DEQ;
            6'd10: select_value = `DGN_SUM_DLQ;
            default: select_value = `DGN_SUM_DPQ;
          endcase
        end
        PHASE_FACTORS: select_value = step[1] ? `DGN_SUM_PPQ : `DGN_SUM_PPI;
        PHASE_PRODUCTS, MOMENT_POWER: select_value = step[0] ? `DGN_SUM_PPQ : `DGN_SUM_PPI;
        default: ;
      endcase
      sum_select = {difference_value, select_value};
    end
  endfunction

  // steps that use the select, entered from the step before them
  reg               select_entry;
  reg [STATE_W-1:0] select_entry_state;

  always @(*) begin
    select_entry       = 1'b0;
    select_entry_state = IDLE;
    case (state_reg)
      READ_LOCK: begin
        select_entry       = ram_grant && is_fll;
        select_entry_state = FLL_SPREAD;
      end
      FLL_NORMALIZE: begin
        select_entry       = 1'b1;
        select_entry_state = FLL_DOT;
      end
      STORE_DOT: begin
        select_entry       = 1'b1;
        select_entry_state = FLL_CROSS;
      end
      STORE_CARRIER_RATE: begin
        select_entry       = 1'b1;
        select_entry_state = SPREAD;
      end
      NORMALIZE: begin
        select_entry       = 1'b1;
        select_entry_state = DENOMINATOR;
      end
      STORE_DENOMINATOR: begin
        select_entry       = 1'b1;
        select_entry_state = NUMERATOR;
      end
      READ_S4_HIGH: begin
        select_entry       = ram_grant;
        select_entry_state = PHASE_FACTORS;
      end
      PHASE_FACTORS: begin
        select_entry       = step_reg == 6'd4;
        select_entry_state = PHASE_PRODUCTS;
      end
      MOMENT_SHIFT: begin
        select_entry       = 1'b1;
        select_entry_state = MOMENT_POWER;
      end
      default: ;
    endcase
  end

  // The select is registered a clock ahead so that the step decode stays off the paths through
  // the sums. It is taken from the step that the current one enters, or else from the next step
  // of the current state, and never from state_next, which settles late. The value after the
  // last step of a state is then a guess, but only the steps above read the select. A stall
  // holds the step, so the select it advanced to is already the one that step moves on to.
  wire [SELECT_W+1:0] select_advance = sum_select(state_reg, step_reg + 1'b1);
  wire [SELECT_W+1:0] select_enter = sum_select(select_entry_state, {STEP_W{1'b0}});

  always @(*) begin
    if (select_entry) {difference_next, select_next} = select_enter;
    else {difference_next, select_next} = select_advance;
  end

  always @(posedge clk) begin
    carrier_aiding_reg <= carrier_aiding_next;
    code_aiding_reg    <= code_aiding_next;
    coef_reg           <= coef_next;
    carrier_rate_reg   <= carrier_rate_next;
    code_rate_reg      <= code_rate_next;
    den_reg            <= den_next;
    hold_reg           <= hold_next;
    late_reg           <= late_next;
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
      select_reg       <= `DGN_SUM_PPI;
      difference_reg   <= 2'd0;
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
      select_reg       <= select_next;
      difference_reg   <= difference_next;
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
  wire job_start = state_reg == IDLE && job_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {CHANNELS{1'b0}};
    end else if (job_start && is_init) begin
      started_reg[job_channel] <= 1'b1;
    end
  end

  assign job_done              = state_reg == DONE;
  assign job_idle              = !receive_busy && (state_reg == IDLE);
  assign job_running           = state_reg != IDLE;

  assign rate_valid            = state_reg == SEND_RATE;
  assign m_rate_slot           = job_channel[`DGN_SLOT_W-1:0];
  assign m_rate_generation     = job_generation;
  assign m_rate_carrier        = carrier_rate_reg;
  assign m_rate_code           = code_rate_reg;
  assign m_rate_period         = job_period;

  assign m_result_valid        = state_reg == SEND_RESULT;
  assign m_result_channel      = job_channel;
  assign m_result_generation   = job_generation;
  assign m_result_carrier_rate = carrier_rate_reg;
  assign m_result_code_rate    = code_rate_reg;
  assign m_result_period       = job_period;
  assign m_result_lock         = is_track && locked_reg;
  assign m_result_lock_change  = is_track && change_reg;
  assign m_result_cn0          = cn0_reg;

endmodule
