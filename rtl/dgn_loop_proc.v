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
    output wire [`DGN_PERIOD_LOW_W-1:0] m_result_period
);

  localparam RATE_W = `DGN_RATE_W;
  localparam SUM_W = `DGN_COHERENT_W;
  localparam GEN_W = `DGN_GEN_W;
  localparam ACC_W = 36;
  localparam HEAD_W = ACC_W - RATE_W;
  localparam MUL_W = 17;
  localparam PRODUCT_W = 2 * MUL_W;
  localparam HALF_W = 16;
  localparam DIGIT_SHIFT = 16;
  localparam SHORT_W = 16;
  localparam SHIFT_W = 5;
  localparam SPREAD_W = SUM_W - SHORT_W;
  localparam SELECT_W = 4;
  localparam STEP_W = 4;
  localparam CORDIC_X_W = 34;
  localparam CORDIC_Y_W = ACC_W;
  localparam CORDIC_Z_W = 26;
  localparam DEN_W = CORDIC_X_W;
  localparam [RATE_W-1:0] CODE_PER_CARRIER = `DGN_CODE_PER_CARRIER;
  localparam [RATE_W-1:0] SAT_MAX = {1'b0, {(RATE_W - 1) {1'b1}}};
  localparam [RATE_W-1:0] SAT_MIN = {1'b1, {(RATE_W - 1) {1'b0}}};

  // rows of a channel's memory block
  localparam ROW_W = 4;
  localparam OFFSET_W = 7;
  localparam [OFFSET_W-1:0] CARRIER_COEF0_OFFSET = `DGN_CH_CARRIER_COEF0;
  localparam [OFFSET_W-1:0] CARRIER_COEF1_OFFSET = `DGN_CH_CARRIER_COEF1;
  localparam [OFFSET_W-1:0] CARRIER_COEF2_OFFSET = `DGN_CH_CARRIER_COEF2;
  localparam [OFFSET_W-1:0] CODE_COEF0_OFFSET = `DGN_CH_CODE_COEF0;
  localparam [OFFSET_W-1:0] CODE_COEF1_OFFSET = `DGN_CH_CODE_COEF1;
  localparam [OFFSET_W-1:0] AIDING_COMMIT_OFFSET = `DGN_CH_AIDING_COMMIT;
  localparam [ROW_W-1:0] CARRIER_COEF0_ROW = CARRIER_COEF0_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CARRIER_COEF1_ROW = CARRIER_COEF1_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CARRIER_COEF2_ROW = CARRIER_COEF2_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CODE_COEF0_ROW = CODE_COEF0_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CODE_COEF1_ROW = CODE_COEF1_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] ACTIVE_CARRIER_ROW = 4'd12;
  localparam [ROW_W-1:0] ACTIVE_CODE_ROW = 4'd13;
  localparam [ROW_W-1:0] W1C_ROW = 4'd14;
  localparam [ROW_W-1:0] W1D_ROW = 4'd15;
  // the commit offset stores nothing, so its row holds w2c
  localparam [ROW_W-1:0] W2C_ROW = AIDING_COMMIT_OFFSET[ROW_W+1:2];

  // read destinations
  localparam DEST_W = 3;
  localparam [DEST_W-1:0] DEST_CARRIER_AIDING = 3'd0;
  localparam [DEST_W-1:0] DEST_CODE_AIDING = 3'd1;
  localparam [DEST_W-1:0] DEST_W1C = 3'd2;
  localparam [DEST_W-1:0] DEST_W2C = 3'd3;
  localparam [DEST_W-1:0] DEST_W1D = 3'd4;
  localparam [DEST_W-1:0] DEST_COEF = 3'd5;

  // accumulator operations
  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_HOLD = 3'd0;
  localparam [OP_W-1:0] OP_LOAD = 3'd1;
  localparam [OP_W-1:0] OP_ADD = 3'd2;
  localparam [OP_W-1:0] OP_SUBTRACT = 3'd3;
  localparam [OP_W-1:0] OP_REVERSE = 3'd4;
  localparam [OP_W-1:0] OP_SHIFT_ADD = 3'd5;
  localparam [OP_W-1:0] OP_SATURATE = 3'd6;

  localparam TAG_W = 2;
  localparam [TAG_W-1:0] TAG_LOAD = 2'd0;
  localparam [TAG_W-1:0] TAG_ADD = 2'd1;
  localparam [TAG_W-1:0] TAG_SHIFT_ADD = 2'd2;

  localparam SOURCE_W = 4;
  localparam [SOURCE_W-1:0] SOURCE_W1C = 4'd0;
  localparam [SOURCE_W-1:0] SOURCE_W2C = 4'd1;
  localparam [SOURCE_W-1:0] SOURCE_W1D = 4'd2;
  localparam [SOURCE_W-1:0] SOURCE_CARRIER_AIDING = 4'd3;
  localparam [SOURCE_W-1:0] SOURCE_CODE_AIDING = 4'd4;
  localparam [SOURCE_W-1:0] SOURCE_NOMINAL = 4'd5;
  localparam [SOURCE_W-1:0] SOURCE_CODE_RATE = 4'd6;
  localparam [SOURCE_W-1:0] SOURCE_INIT_CARRIER = 4'd7;
  localparam [SOURCE_W-1:0] SOURCE_INIT_CODE = 4'd8;

  // job states
  localparam STATE_W = 6;
  localparam [STATE_W-1:0] IDLE = 6'd0;
  localparam [STATE_W-1:0] READ_CARRIER_AIDING = 6'd1;
  localparam [STATE_W-1:0] READ_CODE_AIDING = 6'd2;
  localparam [STATE_W-1:0] READ_W1C = 6'd3;
  localparam [STATE_W-1:0] READ_W2C = 6'd4;
  localparam [STATE_W-1:0] READ_W1D = 6'd5;
  localparam [STATE_W-1:0] CARRIER_START = 6'd6;
  localparam [STATE_W-1:0] CARRIER_WAIT = 6'd7;
  localparam [STATE_W-1:0] READ_C2 = 6'd8;
  localparam [STATE_W-1:0] MULTIPLY_T2 = 6'd9;
  localparam [STATE_W-1:0] ADD_W2C = 6'd10;
  localparam [STATE_W-1:0] STORE_W2C = 6'd11;
  localparam [STATE_W-1:0] READ_C1 = 6'd12;
  localparam [STATE_W-1:0] MULTIPLY_T1 = 6'd13;
  localparam [STATE_W-1:0] ADD_W1C = 6'd14;
  localparam [STATE_W-1:0] ADD_W1C_W2C = 6'd15;
  localparam [STATE_W-1:0] STORE_W1C = 6'd16;
  localparam [STATE_W-1:0] READ_C0 = 6'd17;
  localparam [STATE_W-1:0] MULTIPLY_T0 = 6'd18;
  localparam [STATE_W-1:0] ADD_OUT_C = 6'd19;
  localparam [STATE_W-1:0] CLAMP_OUT_C = 6'd20;
  localparam [STATE_W-1:0] ADD_CARRIER_AIDING = 6'd21;
  localparam [STATE_W-1:0] LOAD_CARRIER_AIDING = 6'd22;
  localparam [STATE_W-1:0] STORE_CARRIER_RATE = 6'd23;
  localparam [STATE_W-1:0] NORMALIZE = 6'd24;
  localparam [STATE_W-1:0] DENOMINATOR = 6'd25;
  localparam [STATE_W-1:0] STORE_DENOMINATOR = 6'd26;
  localparam [STATE_W-1:0] NUMERATOR = 6'd27;
  localparam [STATE_W-1:0] CODE_START = 6'd28;
  localparam [STATE_W-1:0] CODE_WAIT = 6'd29;
  localparam [STATE_W-1:0] READ_K1 = 6'd30;
  localparam [STATE_W-1:0] MULTIPLY_U1 = 6'd31;
  localparam [STATE_W-1:0] ADD_W1D = 6'd32;
  localparam [STATE_W-1:0] STORE_W1D = 6'd33;
  localparam [STATE_W-1:0] READ_K0 = 6'd34;
  localparam [STATE_W-1:0] MULTIPLY_U0 = 6'd35;
  localparam [STATE_W-1:0] ADD_OUT_D = 6'd36;
  localparam [STATE_W-1:0] STORE_OUT_D = 6'd37;
  localparam [STATE_W-1:0] MULTIPLY_AID = 6'd38;
  localparam [STATE_W-1:0] ADD_CODE_AIDING = 6'd39;
  localparam [STATE_W-1:0] ADD_NOMINAL = 6'd40;
  localparam [STATE_W-1:0] ADD_OUT_D_RATE = 6'd41;
  localparam [STATE_W-1:0] STORE_CODE_RATE = 6'd42;
  localparam [STATE_W-1:0] INIT_LOAD_CARRIER = 6'd43;
  localparam [STATE_W-1:0] INIT_SUBTRACT_AIDING = 6'd44;
  localparam [STATE_W-1:0] INIT_STORE_W1C = 6'd45;
  localparam [STATE_W-1:0] INIT_REVERSE_CODE = 6'd46;
  localparam [STATE_W-1:0] INIT_STORE_W1D = 6'd47;
  localparam [STATE_W-1:0] WRITE_W1C = 6'd48;
  localparam [STATE_W-1:0] WRITE_W2C = 6'd49;
  localparam [STATE_W-1:0] WRITE_W1D = 6'd50;
  localparam [STATE_W-1:0] SEND_RATE = 6'd51;
  localparam [STATE_W-1:0] SEND_RESULT = 6'd52;
  localparam [STATE_W-1:0] DONE = 6'd53;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [STEP_W-1:0] step_reg;
  reg [STEP_W-1:0] step_next;
  reg [GEN_W-1:0] generation_reg[0:CHANNELS-1];
  reg read_pending_reg;
  reg read_pending_next;
  reg [DEST_W-1:0] read_dest_reg;
  reg [DEST_W-1:0] read_dest_next;
  reg [SHIFT_W-1:0] shift_reg;
  reg [SHIFT_W-1:0] shift_next;

  reg [RATE_W-1:0] carrier_aiding_reg;
  reg [RATE_W-1:0] carrier_aiding_next;
  reg [RATE_W-1:0] code_aiding_reg;
  reg [RATE_W-1:0] code_aiding_next;
  reg [RATE_W-1:0] w1c_reg;
  reg [RATE_W-1:0] w1c_next;
  reg [RATE_W-1:0] w2c_reg;
  reg [RATE_W-1:0] w2c_next;
  reg [RATE_W-1:0] w1d_reg;
  reg [RATE_W-1:0] w1d_next;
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

  // job fields
  wire [`DGN_JOB_FLAGS_W-1:0] flags = s_job_flags;
  wire is_init = s_job_type == `DGN_JOB_INIT;
  wire carrier_aided = flags[`DGN_JOB_CARRIER_AIDED];
  wire carrier_order3 = flags[`DGN_JOB_CARRIER_ORDER3];
  wire code_order2 = flags[`DGN_JOB_CODE_ORDER2];
  wire code_only = flags[`DGN_JOB_TRACK_MODE] == `DGN_TRACK_CODE_ONLY;
  wire current = generation_reg[s_job_channel] == s_job_generation;


  wire [SUM_W-1:0] sum_ppi = s_job_sums[`DGN_SUM_PPI*SUM_W+:SUM_W];
  wire [SUM_W-1:0] sum_ppq = s_job_sums[`DGN_SUM_PPQ*SUM_W+:SUM_W];

  // normalization shift over all twelve sums
  reg [SPREAD_W-1:0] spread;
  integer sum_index;
  integer bit_index;
  always @(*) begin
    spread = {SPREAD_W{1'b0}};
    for (sum_index = 0; sum_index < `DGN_SUMS; sum_index = sum_index + 1) begin
      spread = spread | (s_job_sums[sum_index*SUM_W+SHORT_W-1+:SPREAD_W] ^
          {SPREAD_W{s_job_sums[sum_index*SUM_W+SUM_W-1]}});
    end
    shift_next = {SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < SPREAD_W; bit_index = bit_index + 1) begin
      if (spread[bit_index]) begin
        shift_next = bit_index[SHIFT_W-1:0] + 1'b1;
      end
    end
  end

  // one shifted sum per clock
  reg [SELECT_W-1:0] select;
  reg [SUM_W-1:0] selected;
  always @(*) begin
    case (select)
      `DGN_SUM_PEI: selected = s_job_sums[`DGN_SUM_PEI*SUM_W+:SUM_W];
      `DGN_SUM_PEQ: selected = s_job_sums[`DGN_SUM_PEQ*SUM_W+:SUM_W];
      `DGN_SUM_PPI: selected = s_job_sums[`DGN_SUM_PPI*SUM_W+:SUM_W];
      `DGN_SUM_PPQ: selected = s_job_sums[`DGN_SUM_PPQ*SUM_W+:SUM_W];
      `DGN_SUM_PLI: selected = s_job_sums[`DGN_SUM_PLI*SUM_W+:SUM_W];
      `DGN_SUM_PLQ: selected = s_job_sums[`DGN_SUM_PLQ*SUM_W+:SUM_W];
      `DGN_SUM_DEI: selected = s_job_sums[`DGN_SUM_DEI*SUM_W+:SUM_W];
      `DGN_SUM_DEQ: selected = s_job_sums[`DGN_SUM_DEQ*SUM_W+:SUM_W];
      `DGN_SUM_DPI: selected = s_job_sums[`DGN_SUM_DPI*SUM_W+:SUM_W];
      `DGN_SUM_DPQ: selected = s_job_sums[`DGN_SUM_DPQ*SUM_W+:SUM_W];
      `DGN_SUM_DLI: selected = s_job_sums[`DGN_SUM_DLI*SUM_W+:SUM_W];
      default: selected = s_job_sums[`DGN_SUM_DLQ*SUM_W+:SUM_W];
    endcase
  end
  wire signed [SUM_W-1:0] selected_shifted = $signed(selected) >>> shift_reg;
  wire signed [MUL_W-1:0] short_value = {
    selected_shifted[SHORT_W-1], selected_shifted[SHORT_W-1:0]
  };

  // multiplier
  reg mul_issue;
  reg [TAG_W-1:0] mul_tag;
  reg signed [MUL_W-1:0] mul_a;
  reg signed [MUL_W-1:0] mul_b;
  wire mul_pending;
  wire product_valid;
  wire [TAG_W-1:0] product_tag;
  wire signed [PRODUCT_W-1:0] product;

  dgn_multiplier #(
      .OPERAND_W(MUL_W),
      .TAG_W    (TAG_W)
  ) u_multiplier (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (mul_issue),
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
  reg                          cordic_clear;
  reg signed  [CORDIC_X_W-1:0] cordic_x;
  wire                         cordic_busy;
  wire signed [CORDIC_Z_W-1:0] cordic_z;

  dgn_cordic #(
      .X_W(CORDIC_X_W),
      .Y_W(CORDIC_Y_W),
      .Z_W(CORDIC_Z_W)
  ) u_cordic (
      .clk   (clk),
      .rst_n (rst_n),
      .start (cordic_start),
      .linear(cordic_linear),
      .clear (cordic_clear),
      .x_in  (cordic_x),
      .y_in  (cordic_linear ? acc_reg : {{(ACC_W - SUM_W) {sum_ppq[SUM_W-1]}}, sum_ppq}),
      .busy  (cordic_busy),
      .z     (cordic_z)
  );

  // 32x32 products as four 17x17 digit products, low digits first
  wire long_multiply = (state_reg == MULTIPLY_T2) || (state_reg == MULTIPLY_T1) ||
      (state_reg == MULTIPLY_T0) || (state_reg == MULTIPLY_U1) ||
      (state_reg == MULTIPLY_U0) || (state_reg == MULTIPLY_AID);
  wire [RATE_W-1:0] multiplicand = (state_reg == MULTIPLY_AID) ? carrier_rate_reg : coef_reg;
  wire [RATE_W-1:0] multiplier = (state_reg == MULTIPLY_AID) ? CODE_PER_CARRIER :
      {{(RATE_W - CORDIC_Z_W) {cordic_z[CORDIC_Z_W-1]}}, cordic_z};
  wire signed [MUL_W-1:0] multiplicand_low = {1'b0, multiplicand[HALF_W-1:0]};
  wire signed [MUL_W-1:0] multiplicand_high = {
    multiplicand[RATE_W-1], multiplicand[RATE_W-1:HALF_W]
  };
  wire signed [MUL_W-1:0] multiplier_low = {1'b0, multiplier[HALF_W-1:0]};
  wire signed [MUL_W-1:0] multiplier_high = {multiplier[RATE_W-1], multiplier[RATE_W-1:HALF_W]};
  wire drained = !mul_pending && !mul_issue;

  // accumulator
  reg [OP_W-1:0] acc_op;
  reg [SOURCE_W-1:0] acc_source;
  reg signed [ACC_W-1:0] acc_operand;

  always @(*) begin
    case (acc_source)
      SOURCE_W1C: acc_operand = {{HEAD_W{w1c_reg[RATE_W-1]}}, w1c_reg};
      SOURCE_W2C: acc_operand = {{HEAD_W{w2c_reg[RATE_W-1]}}, w2c_reg};
      SOURCE_W1D: acc_operand = {{HEAD_W{w1d_reg[RATE_W-1]}}, w1d_reg};
      SOURCE_CARRIER_AIDING:
      acc_operand = {{HEAD_W{carrier_aiding_reg[RATE_W-1]}}, carrier_aiding_reg};
      SOURCE_CODE_AIDING: acc_operand = {{HEAD_W{code_aiding_reg[RATE_W-1]}}, code_aiding_reg};
      SOURCE_NOMINAL: acc_operand = {{HEAD_W{1'b0}}, code_nominal};
      SOURCE_CODE_RATE: acc_operand = {{HEAD_W{code_rate_reg[RATE_W-1]}}, code_rate_reg};
      SOURCE_INIT_CARRIER:
      acc_operand = {{HEAD_W{s_job_init_carrier[RATE_W-1]}}, s_job_init_carrier};
      default: acc_operand = {{HEAD_W{1'b0}}, s_job_init_code};
    endcase
    if (product_valid) begin
      acc_operand = {{(ACC_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product};
    end
  end

  wire [OP_W-1:0] op = !product_valid ? acc_op :
      (product_tag == TAG_LOAD) ? OP_LOAD :
      (product_tag == TAG_ADD) ? OP_ADD : OP_SHIFT_ADD;
  wire acc_over = !acc_reg[ACC_W-1] && (|acc_reg[ACC_W-2:RATE_W-1]);
  wire acc_under = acc_reg[ACC_W-1] && !(&acc_reg[ACC_W-2:RATE_W-1]);
  wire [RATE_W-1:0] acc_sat = acc_over ? SAT_MAX : acc_under ? SAT_MIN : acc_reg[RATE_W-1:0];
  wire [      RATE_W-1:0] acc_clamp = acc_reg[ACC_W-1] ? {RATE_W{1'b0}} :
      (|acc_reg[ACC_W-2:RATE_W]) ? {RATE_W{1'b1}} : acc_reg[RATE_W-1:0];
  wire signed [ACC_W-1:0] acc_sat_wide = {{HEAD_W{acc_sat[RATE_W-1]}}, acc_sat};
  // shift in a signed wire of its own, since an unsigned arm in the mux below would make it logical
  wire signed [ACC_W-1:0] acc_shifted = acc_reg >>> DIGIT_SHIFT;
  wire [ACC_W-1:0] adder_a = (op == OP_SHIFT_ADD) ? acc_shifted :
      (op == OP_REVERSE) ? ~acc_reg : (op == OP_LOAD) ? {ACC_W{1'b0}} : acc_reg;
  wire [ACC_W-1:0] adder_b = (op == OP_SUBTRACT) ? ~acc_operand : acc_operand;
  wire carry_in = (op == OP_SUBTRACT) || (op == OP_REVERSE);
  wire [ACC_W-1:0] adder_sum = adder_a + adder_b + {{(ACC_W - 1) {1'b0}}, carry_in};

  always @(*) begin
    case (op)
      OP_HOLD:     acc_next = acc_reg;
      OP_SATURATE: acc_next = acc_sat_wide;
      default:     acc_next = adder_sum;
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

  dgn_loop_regs #(
      .CHANNELS          (CHANNELS),
      .ROW_W             (ROW_W),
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
    ram_wdata   = w1c_reg;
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
      READ_W1C:  ram_dest = DEST_W1C;
      READ_W2C: begin
        ram_row  = W2C_ROW;
        ram_dest = DEST_W2C;
      end
      READ_W1D: begin
        ram_row  = W1D_ROW;
        ram_dest = DEST_W1D;
      end
      READ_C2:   ram_row = CARRIER_COEF2_ROW;
      READ_C1:   ram_row = CARRIER_COEF1_ROW;
      READ_C0:   ram_row = CARRIER_COEF0_ROW;
      READ_K1:   ram_row = CODE_COEF1_ROW;
      READ_K0:   ram_row = CODE_COEF0_ROW;
      WRITE_W1C: ram_write = 1'b1;
      WRITE_W2C: begin
        ram_write = 1'b1;
        ram_row   = W2C_ROW;
        ram_wdata = w2c_reg;
      end
      WRITE_W1D: begin
        ram_write = 1'b1;
        ram_row   = W1D_ROW;
        ram_wdata = w1d_reg;
      end
      default:   ram_request = 1'b0;
    endcase
  end

  // job sequence
  always @(*) begin
    state_next          = state_reg;
    read_pending_next   = ram_grant && !ram_write;
    read_dest_next      = ram_dest;
    carrier_aiding_next = carrier_aiding_reg;
    code_aiding_next    = code_aiding_reg;
    w1c_next            = w1c_reg;
    w2c_next            = w2c_reg;
    w1d_next            = w1d_reg;
    coef_next           = coef_reg;
    carrier_rate_next   = carrier_rate_reg;
    code_rate_next      = code_rate_reg;
    den_next            = den_reg;
    hold_next           = hold_reg;
    acc_op              = OP_HOLD;
    acc_source          = SOURCE_INIT_CODE;
    select              = `DGN_SUM_PPI;
    mul_issue           = 1'b0;
    mul_tag             = TAG_ADD;
    mul_a               = short_value;
    mul_b               = short_value;
    cordic_start        = 1'b0;
    cordic_linear       = 1'b0;
    cordic_clear        = 1'b0;
    cordic_x            = {{(CORDIC_X_W - SUM_W) {sum_ppi[SUM_W-1]}}, sum_ppi};

    // capture of the previous clock's read
    if (read_pending_reg) begin
      case (read_dest_reg)
        DEST_CARRIER_AIDING: carrier_aiding_next = ram_rdata;
        DEST_CODE_AIDING:    code_aiding_next = ram_rdata;
        DEST_W1C:            w1c_next = ram_rdata;
        DEST_W2C:            w2c_next = ram_rdata;
        DEST_W1D:            w1d_next = ram_rdata;
        default:             coef_next = ram_rdata;
      endcase
    end

    // long multiply steps
    if (long_multiply) begin
      case (step_reg)
        4'd1: begin
          mul_issue = 1'b1;
          mul_tag   = TAG_LOAD;
          mul_a     = multiplicand_low;
          mul_b     = multiplier_low;
        end
        4'd2: begin
          mul_issue = 1'b1;
          mul_tag   = TAG_SHIFT_ADD;
          mul_a     = multiplicand_low;
          mul_b     = multiplier_high;
        end
        4'd3: begin
          mul_issue = 1'b1;
          mul_tag   = TAG_ADD;
          mul_a     = multiplicand_high;
          mul_b     = multiplier_low;
        end
        4'd4: begin
          mul_issue = 1'b1;
          mul_tag   = TAG_SHIFT_ADD;
          mul_a     = multiplicand_high;
          mul_b     = multiplier_high;
        end
        default: ;
      endcase
    end

    case (state_reg)
      IDLE: begin
        if (s_job_valid) begin
          if (s_job_type == `DGN_JOB_TRACK && current) begin
            state_next = READ_CARRIER_AIDING;
          end else if (is_init) begin
            state_next = READ_CARRIER_AIDING;
          end else begin
            state_next = DONE;
          end
        end
      end

      // loads
      READ_CARRIER_AIDING: if (ram_grant) state_next = READ_CODE_AIDING;
      READ_CODE_AIDING: if (ram_grant) state_next = is_init ? INIT_LOAD_CARRIER : READ_W1C;
      READ_W1C: if (ram_grant) state_next = READ_W2C;
      READ_W2C: if (ram_grant) state_next = READ_W1D;
      READ_W1D: if (ram_grant) state_next = code_only ? LOAD_CARRIER_AIDING : CARRIER_START;

      // carrier discriminator
      CARRIER_START: begin
        cordic_start = 1'b1;
        state_next   = CARRIER_WAIT;
      end
      CARRIER_WAIT: if (!cordic_busy) state_next = carrier_order3 ? READ_C2 : READ_C1;

      // carrier filter
      READ_C2:     if (ram_grant) state_next = MULTIPLY_T2;
      MULTIPLY_T2: if (step_reg > 4'd4 && drained) state_next = ADD_W2C;
      ADD_W2C: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_W2C;
        state_next = STORE_W2C;
      end
      STORE_W2C: begin
        w2c_next   = acc_sat;
        state_next = READ_C1;
      end
      READ_C1:     if (ram_grant) state_next = MULTIPLY_T1;
      MULTIPLY_T1: if (step_reg > 4'd4 && drained) state_next = ADD_W1C;
      ADD_W1C: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_W1C;
        state_next = carrier_order3 ? ADD_W1C_W2C : STORE_W1C;
      end
      ADD_W1C_W2C: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_W2C;
        state_next = STORE_W1C;
      end
      STORE_W1C: begin
        w1c_next   = acc_sat;
        state_next = READ_C0;
      end
      READ_C0:     if (ram_grant) state_next = MULTIPLY_T0;
      MULTIPLY_T0: if (step_reg > 4'd4 && drained) state_next = ADD_OUT_C;
      ADD_OUT_C: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_W1C;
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
        state_next        = NORMALIZE;
      end

      // code discriminator
      NORMALIZE: state_next = DENOMINATOR;
      DENOMINATOR: begin
        case (step_reg)
          4'd0: select = `DGN_SUM_PPI;
          4'd1: select = `DGN_SUM_PPQ;
          4'd2: select = `DGN_SUM_DPI;
          default: select = `DGN_SUM_DPQ;
        endcase
        mul_issue = step_reg < 4'd4;
        mul_tag   = (step_reg == 4'd0) ? TAG_LOAD : TAG_ADD;
        if (step_reg > 4'd3 && drained) begin
          state_next = STORE_DENOMINATOR;
        end
      end
      STORE_DENOMINATOR: begin
        den_next   = acc_reg[DEN_W-1:0];
        state_next = NUMERATOR;
      end
      NUMERATOR: begin
        case (step_reg)
          4'd0: select = `DGN_SUM_PEI;
          4'd1: select = `DGN_SUM_PLI;
          4'd2: select = `DGN_SUM_PPI;
          4'd3: select = `DGN_SUM_PEQ;
          4'd4: select = `DGN_SUM_PLQ;
          4'd5: select = `DGN_SUM_PPQ;
          4'd6: select = `DGN_SUM_DEI;
          4'd7: select = `DGN_SUM_DLI;
          4'd8: select = `DGN_SUM_DPI;
          4'd9: select = `DGN_SUM_DEQ;
          4'd10: select = `DGN_SUM_DLQ;
          default: select = `DGN_SUM_DPQ;
        endcase
        case (step_reg)
          4'd0, 4'd3, 4'd6, 4'd9:  hold_next = short_value;
          4'd1, 4'd4, 4'd7, 4'd10: hold_next = hold_reg - short_value;
          4'd2, 4'd5, 4'd8, 4'd11: begin
            mul_issue = 1'b1;
            mul_tag   = (step_reg == 4'd2) ? TAG_LOAD : TAG_ADD;
            mul_a     = hold_reg;
          end
          default:                 ;
        endcase
        if (step_reg > 4'd11 && drained) begin
          state_next = CODE_START;
        end
      end
      CODE_START: begin
        cordic_linear = 1'b1;
        cordic_x      = den_reg;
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
      READ_K1:     if (ram_grant) state_next = MULTIPLY_U1;
      MULTIPLY_U1: if (step_reg > 4'd4 && drained) state_next = ADD_W1D;
      ADD_W1D: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_W1D;
        state_next = STORE_W1D;
      end
      STORE_W1D: begin
        w1d_next   = acc_sat;
        state_next = READ_K0;
      end
      READ_K0:     if (ram_grant) state_next = MULTIPLY_U0;
      MULTIPLY_U0: if (step_reg > 4'd4 && drained) state_next = ADD_OUT_D;
      ADD_OUT_D: begin
        acc_op     = OP_ADD;
        acc_source = SOURCE_W1D;
        state_next = STORE_OUT_D;
      end
      STORE_OUT_D: begin
        code_rate_next = acc_sat;
        state_next     = carrier_aided ? MULTIPLY_AID : ADD_CODE_AIDING;
      end

      // code rate, shared with the start values
      MULTIPLY_AID: if (step_reg > 4'd4 && drained) state_next = ADD_CODE_AIDING;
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
        state_next     = WRITE_W1C;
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
        w1c_next   = acc_sat;
        w2c_next   = {RATE_W{1'b0}};
        state_next = carrier_aided ? MULTIPLY_AID : ADD_CODE_AIDING;
      end
      INIT_REVERSE_CODE: begin
        acc_op     = OP_REVERSE;
        acc_source = SOURCE_INIT_CODE;
        state_next = INIT_STORE_W1D;
      end
      INIT_STORE_W1D: begin
        w1d_next   = acc_sat;
        state_next = WRITE_W1C;
      end

      // state write-back and outputs
      WRITE_W1C: if (ram_grant) state_next = WRITE_W2C;
      WRITE_W2C: if (ram_grant) state_next = WRITE_W1D;
      WRITE_W1D: if (ram_grant) state_next = is_init ? DONE : SEND_RATE;
      SEND_RATE: if (m_rate_ready) state_next = SEND_RESULT;
      SEND_RESULT: if (m_result_ready) state_next = DONE;
      default: state_next = IDLE;
    endcase

    step_next = (state_next == state_reg) ? step_reg + 1'b1 : {STEP_W{1'b0}};
  end

  always @(posedge clk) begin
    carrier_aiding_reg <= carrier_aiding_next;
    code_aiding_reg    <= code_aiding_next;
    w1c_reg            <= w1c_next;
    w2c_reg            <= w2c_next;
    w1d_reg            <= w1d_next;
    coef_reg           <= coef_next;
    carrier_rate_reg   <= carrier_rate_next;
    code_rate_reg      <= code_rate_next;
    den_reg            <= den_next;
    hold_reg           <= hold_next;
    acc_reg            <= acc_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= IDLE;
      step_reg         <= {STEP_W{1'b0}};
      read_pending_reg <= 1'b0;
      read_dest_reg    <= DEST_CARRIER_AIDING;
      shift_reg        <= {SHIFT_W{1'b0}};
    end else begin
      state_reg        <= state_next;
      step_reg         <= step_next;
      read_pending_reg <= read_pending_next;
      read_dest_reg    <= read_dest_next;
      if (state_reg == NORMALIZE) begin
        shift_reg <= shift_next;
      end
    end
  end

  // generations
  integer channel;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        generation_reg[channel] <= {GEN_W{1'b0}};
      end
    end else if (state_reg == IDLE && s_job_valid && (is_init || s_job_type == `DGN_JOB_STOP)) begin
      generation_reg[s_job_channel] <= s_job_generation;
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

endmodule
