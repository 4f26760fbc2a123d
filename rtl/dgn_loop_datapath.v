`include "dgn_defs.vh"
`include "dgn_loop_defs.vh"
`include "dgn_loop_steps.vh"

module dgn_loop_datapath (
    input wire clk,
    input wire rst_n,

    // each unit reads only its own fields of the step
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DGN_LOOP_STEP_W-1:0] step,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        proceed,
    input wire                        fold_pilot,
    input wire [     `DGN_RATE_W-1:0] code_nominal,

    input wire [`DGN_DATA_W-1:0] ram_rdata,
    input wire                   read_valid,
    input wire                   read_zero,

    input wire                   h_flag,
    input wire [`DGN_DATA_W-1:0] lock_word,
    input wire [ `DGN_GEN_W-1:0] generation,
    input wire [            4:0] loop_count,

    output wire [`DGN_DATA_W-1:0] data,
    output wire                   acc_negative,
    output wire [           31:0] acc_low,
    output wire [`DGN_RATE_W-1:0] acc_clamped,
    output reg  [`DGN_DATA_W-1:0] write_data,
    output wire [            7:0] h_count,
    output wire [`DGN_DATA_W-1:0] e_value,
    output wire                   cordic_busy,
    output wire                   drained
);

  localparam DATA_W = `DGN_DATA_W;
  localparam ACC_W = 64;
  localparam HEAD_W = ACC_W - DATA_W;
  localparam MUL_W = 17;
  localparam PRODUCT_W = 2 * MUL_W;
  localparam HALF_W = 16;
  localparam SHIFT_W = 5;
  localparam SPREAD_W = 17;
  localparam POWER_W = 12;
  localparam CORDIC_X_W = 34;
  localparam CORDIC_Y_W = 36;
  localparam ANGLE_W = 26;
  localparam ROOT_W = 36;
  localparam LOG_W = 13;
  localparam OP_W = `DGN_LOOP_OP_W;

  localparam [ACC_W-1:0] HALF_CYCLE = 64'd8388608;
  localparam [DATA_W-1:0] CODE_PER_CARRIER = `DGN_CODE_PER_CARRIER;
  localparam [12:0] LOCK_UNITY = 13'd4096;
  localparam signed [MUL_W-1:0] LOG_SCALE = 17'sd49321;
  localparam signed [MUL_W-1:0] POWER_MAX = (1 << (POWER_W - 1)) - 1;
  localparam signed [MUL_W-1:0] POWER_MIN = -(1 << (POWER_W - 1));

  wire signed [ACC_W-1:0] acc;
  wire [DATA_W-1:0] acc_saturated;

  // step fields
  wire [OP_W-1:0] aop = step[`DGN_LOOP_AOP];
  wire [1:0] adyn = step[`DGN_LOOP_ADYN];
  wire [9:0] asrc = step[`DGN_LOOP_ASRC];
  wire [2:0] ma = step[`DGN_LOOP_MA];
  wire [3:0] mb = step[`DGN_LOOP_MB];
  wire [2:0] mtag = step[`DGN_LOOP_MTAG];
  wire [2:0] cordic_op = step[`DGN_LOOP_CORDIC];
  wire [2:0] eload = step[`DGN_LOOP_ELOAD];
  wire [1:0] hload = step[`DGN_LOOP_HLOAD];
  wire [2:0] sop = step[`DGN_LOOP_SOP];
  wire [4:0] misc = step[`DGN_LOOP_MISC];
  wire [2:0] wsrc = step[`DGN_LOOP_WSRC];

  // latest read of the job side, kept while the host uses the port
  reg [DATA_W-1:0] data_reg;
  wire [DATA_W-1:0] data_now = read_valid ? (read_zero ? {DATA_W{1'b0}} : ram_rdata) : data_reg;

  always @(posedge clk) begin
    data_reg <= data_now;
  end

  // nominal code rate, registered because it comes from another unit
  reg [DATA_W-1:0] nominal_reg;

  always @(posedge clk) begin
    nominal_reg <= code_nominal;
  end

  // normalized sums
  reg [SHIFT_W-1:0] shift_reg;
  reg [SPREAD_W-1:0] spread_reg;
  wire signed [DATA_W-1:0] shifted = $signed(data_now) >>> shift_reg;
  wire signed [MUL_W-1:0] short_value = {shifted[HALF_W-1], shifted[HALF_W-1:0]};
  wire power_fits = &shifted[DATA_W-1:POWER_W-1] || ~|shifted[DATA_W-1:POWER_W-1];
  wire signed [MUL_W-1:0] power_value = power_fits ?
      {{(MUL_W - POWER_W) {shifted[POWER_W-1]}}, shifted[POWER_W-1:0]} :
      shifted[DATA_W-1] ? POWER_MIN : POWER_MAX;
  wire [SPREAD_W-1:0] spread_now = data_now[DATA_W-2:DATA_W-1-SPREAD_W] ^
      {SPREAD_W{data_now[DATA_W-1]}};
  wire [SPREAD_W-1:0] spread_all = spread_reg | spread_now;

  reg [SHIFT_W-1:0] top_bit;
  integer bit_index;
  always @(*) begin
    top_bit = {SHIFT_W{1'b0}};
    for (bit_index = 1; bit_index < SPREAD_W; bit_index = bit_index + 1) begin
      if (spread_reg[bit_index]) top_bit = bit_index[SHIFT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_reg  <= {SHIFT_W{1'b0}};
      spread_reg <= {SPREAD_W{1'b0}};
    end else if (proceed) begin
      case (sop)
        `DGN_LOOP_SOP_SPREAD_FIRST: spread_reg <= spread_now;
        `DGN_LOOP_SOP_SPREAD: spread_reg <= spread_all;
        `DGN_LOOP_SOP_SHIFT_CODE: shift_reg <= top_bit;
        `DGN_LOOP_SOP_SHIFT_PULLIN: shift_reg <= (|spread_reg) ? top_bit + 1'b1 : {SHIFT_W{1'b0}};
        `DGN_LOOP_SOP_SHIFT_CN0: shift_reg <= {1'b0, data_now[11:8]};
        default: ;
      endcase
    end
  end

  // working registers E and H, the remainder of the square root, the CORDIC's turn flags
  reg flip_reg;
  reg y_negative_reg;
  reg [DATA_W-1:0] e_reg;
  reg signed [MUL_W-1:0] h_reg;
  wire [ROOT_W-3:0] root_held;
  wire [ROOT_W-1:0] root_remainder = {root_held, acc[ACC_W-1:ACC_W-2]};
  wire [ROOT_W:0] root_difference = {1'b0, root_remainder} -
      {{(ROOT_W - DATA_W - 1) {1'b0}}, e_reg, 2'b01};
  wire root_fits = !root_difference[ROOT_W];
  wire [ROOT_W-3:0] root_next = root_fits ? root_difference[ROOT_W-3:0] :
      root_remainder[ROOT_W-3:0];

  always @(posedge clk) begin
    if (proceed) begin
      case (eload)
        `DGN_LOOP_ELOAD_ACC: e_reg <= acc[DATA_W-1:0];
        `DGN_LOOP_ELOAD_SHORT_LOW: e_reg[HALF_W-1:0] <= short_value[HALF_W-1:0];
        `DGN_LOOP_ELOAD_SHORT_HIGH: e_reg[DATA_W-1:HALF_W] <= short_value[HALF_W-1:0];
        `DGN_LOOP_ELOAD_ZERO: e_reg <= {DATA_W{1'b0}};
        `DGN_LOOP_ELOAD_ROOT: e_reg <= {e_reg[DATA_W-2:0], root_fits};
        `DGN_LOOP_ELOAD_READ: e_reg <= data_now;
        default: ;
      endcase
      case (hload)
        `DGN_LOOP_HLOAD_SHORT: h_reg <= short_value;
        `DGN_LOOP_HLOAD_ACC: h_reg <= acc[MUL_W-1:0];
        `DGN_LOOP_HLOAD_COUNT: h_reg <= {{(MUL_W - 8) {1'b0}}, data_now[7:0]};
        default: ;
      endcase
    end
  end

  // multiplier operands
  wire [DATA_W-1:0] ratio = CODE_PER_CARRIER;
  reg signed [MUL_W-1:0] mul_a;
  reg signed [MUL_W-1:0] mul_b;

  always @(*) begin
    case (ma)
      `DGN_LOOP_MA_READ_LOW: mul_a = {1'b0, data_now[HALF_W-1:0]};
      `DGN_LOOP_MA_READ_HIGH: mul_a = {data_now[DATA_W-1], data_now[DATA_W-1:HALF_W]};
      `DGN_LOOP_MA_READ_HIGH_UNSIGNED: mul_a = {1'b0, data_now[DATA_W-1:HALF_W]};
      `DGN_LOOP_MA_SHORT: mul_a = short_value;
      `DGN_LOOP_MA_POWER: mul_a = power_value;
      `DGN_LOOP_MA_IN_PHASE: mul_a = {4'd0, LOCK_UNITY - {1'b0, data_now[11:0]}};
      `DGN_LOOP_MA_QUADRATURE: mul_a = {4'd0, LOCK_UNITY + {1'b0, data_now[11:0]}};
      default: mul_a = LOG_SCALE;
    endcase
    case (mb)
      `DGN_LOOP_MB_E_LOW: mul_b = {1'b0, e_reg[HALF_W-1:0]};
      `DGN_LOOP_MB_E_HIGH: mul_b = {e_reg[DATA_W-1], e_reg[DATA_W-1:HALF_W]};
      `DGN_LOOP_MB_E_LOW_SIGNED: mul_b = {e_reg[HALF_W-1], e_reg[HALF_W-1:0]};
      `DGN_LOOP_MB_H: mul_b = h_reg;
      `DGN_LOOP_MB_SHORT: mul_b = short_value;
      `DGN_LOOP_MB_POWER: mul_b = power_value;
      `DGN_LOOP_MB_UNITY: mul_b = 17'sd1;
      `DGN_LOOP_MB_RATIO_LOW: mul_b = {1'b0, ratio[HALF_W-1:0]};
      default: mul_b = {ratio[DATA_W-1], ratio[DATA_W-1:HALF_W]};
    endcase
  end

  // product tags are accumulator operations
  reg [OP_W-1:0] issue_tag;
  always @(*) begin
    case (mtag)
      `DGN_LOOP_MTAG_ADD: issue_tag = `DGN_LOOP_OP_ADD;
      `DGN_LOOP_MTAG_SUBTRACT: issue_tag = `DGN_LOOP_OP_SUBTRACT;
      `DGN_LOOP_MTAG_SHIFT_ADD: issue_tag = `DGN_LOOP_OP_SHIFT_ADD;
      `DGN_LOOP_MTAG_LEFT_ADD: issue_tag = `DGN_LOOP_OP_LEFT_ADD;
      default: issue_tag = `DGN_LOOP_OP_LOAD;
    endcase
  end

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
      .issue             (step[`DGN_LOOP_MUL] && proceed),
      .issue_tag         (issue_tag),
      .a                 (mul_a),
      .b                 (mul_b),
      .pending           (mul_pending),
      .product_next_valid(product_next_valid),
      .product_next_tag  (product_next_tag),
      .product           (product)
  );

  // a product lands in the accumulator the clock after it is formed
  reg land_reg;
  reg [OP_W-1:0] land_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      land_reg     <= 1'b0;
      land_tag_reg <= `DGN_LOOP_OP_HOLD;
    end else begin
      land_reg     <= product_next_valid;
      land_tag_reg <= product_next_tag;
    end
  end

  // accumulator operation and operand of the step
  // The step word holds the operation and the operand select one bit each, so only a sign
  // test sits between the step register and the adder.
  wire negate = ((adyn == `DGN_LOOP_ADYN_ABSOLUTE) && acc[ACC_W-1]) ||
      ((adyn == `DGN_LOOP_ADYN_NEGATE_FLIPPED) && flip_reg);
  wire [OP_W-1:0] step_op = aop | ({OP_W{negate}} & `DGN_LOOP_OP_REVERSE);

  // log of the normalized accumulator: position from the shift count, fraction from the table
  wire [7:0] log_fraction;

  dgn_loop_log_table u_log_table (
      .mantissa(acc[30:25]),
      .fraction(log_fraction)
  );

  wire [LOG_W-1:0] log_value = {loop_count, log_fraction};

  wire [ACC_W-1:0] z_start;
  wire [ACC_W-1:0] step_operand =
      ({ACC_W{asrc[`DGN_LOOP_ASRC_READ]}} & {{HEAD_W{data_now[DATA_W-1]}}, data_now}) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_READ_UNSIGNED]}} & {{HEAD_W{1'b0}}, data_now}) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_READ_LOW31]}} & {{(HEAD_W + 1) {1'b0}}, data_now[DATA_W-2:0]}) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_READ_HIGH]}} &
       {{(ACC_W - HALF_W) {data_now[DATA_W-1]}}, data_now[DATA_W-1:HALF_W]}) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_Z_START]}} & z_start) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_E]}} & {{HEAD_W{e_reg[DATA_W-1]}}, e_reg}) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_HALF_CYCLE] && h_flag}} & HALF_CYCLE) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_NOMINAL]}} & {{HEAD_W{1'b0}}, nominal_reg}) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_LOG]}} & {{(ACC_W - LOG_W) {1'b0}}, log_value}) |
      ({ACC_W{asrc[`DGN_LOOP_ASRC_H]}} & {{(ACC_W - MUL_W) {h_reg[MUL_W-1]}}, h_reg});

  // The step table never places an accumulator step where a product lands or while the CORDIC
  // runs. The CORDIC's angle is summed in the accumulator, one micro-rotation a clock.
  wire cordic_up;
  wire [ANGLE_W-1:0] cordic_angle;
  // the choice of product, angle or step is made a clock ahead into flops of its own
  wire cordic_busy_next;
  reg use_angle_reg;
  reg use_step_reg;
  wire use_product = land_reg;
  wire use_angle = use_angle_reg;
  wire use_step = use_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      use_angle_reg <= 1'b0;
      use_step_reg  <= 1'b1;
    end else begin
      use_angle_reg <= cordic_busy_next && !product_next_valid;
      use_step_reg  <= !cordic_busy_next && !product_next_valid;
    end
  end
  wire [OP_W-1:0] angle_op = cordic_up ? `DGN_LOOP_OP_ADD : `DGN_LOOP_OP_SUBTRACT;
  wire [OP_W-1:0] acc_op = ({OP_W{use_product}} & land_tag_reg) |
      ({OP_W{use_angle}} & angle_op) | ({OP_W{use_step}} & step_op);
  wire [ACC_W-1:0] acc_operand =
      ({ACC_W{use_product}} & {{(ACC_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product}) |
      ({ACC_W{use_angle}} & {{(ACC_W - ANGLE_W) {1'b0}}, cordic_angle}) |
      ({ACC_W{use_step}} & step_operand);

  dgn_loop_accumulator #(
      .ACC_W (ACC_W),
      .RATE_W(DATA_W)
  ) u_accumulator (
      .clk      (clk),
      .enable   (land_reg || cordic_busy || proceed),
      .op       (acc_op),
      .operand  (acc_operand),
      .acc      (acc),
      .saturated(acc_saturated),
      .clamped  (acc_clamped)
  );

  // CORDIC, with x and y taken from the accumulator already turned into the right half plane
  wire cordic_linear = cordic_op == `DGN_LOOP_CORDIC_LINEAR;
  wire cordic_fold = (cordic_op == `DGN_LOOP_CORDIC_FOLD) ||
      ((cordic_op == `DGN_LOOP_CORDIC_PILOT) && fold_pilot);
  wire cordic_start = proceed && (cordic_op >= `DGN_LOOP_CORDIC_ATAN);
  wire half_turn = flip_reg && !cordic_fold && !cordic_linear;
  assign z_start = !half_turn ? {ACC_W{1'b0}} : y_negative_reg ? -HALF_CYCLE : HALF_CYCLE;

  always @(posedge clk) begin
    if (proceed && cordic_op == `DGN_LOOP_CORDIC_FLIP) flip_reg <= acc[ACC_W-1];
    if (proceed && cordic_op == `DGN_LOOP_CORDIC_Y_SIGN) y_negative_reg <= acc[ACC_W-1];
  end

  dgn_cordic #(
      .X_W(CORDIC_X_W),
      .Y_W(CORDIC_Y_W),
      .Z_W(ANGLE_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .load_x   (proceed && (cordic_op == `DGN_LOOP_CORDIC_LOAD_X)),
      .load_root(proceed && (misc == `DGN_LOOP_MISC_ROOT_STEP)),
      .start    (cordic_start),
      .linear   (cordic_linear),
      .x_in     (acc[CORDIC_X_W-1:0]),
      .y_in     (acc[CORDIC_Y_W-1:0]),
      .root_in  (root_next),
      .busy     (cordic_busy),
      .busy_next(cordic_busy_next),
      .rotate_up(cordic_up),
      .angle    (cordic_angle),
      .x        (root_held)
  );

  // memory write data
  always @(*) begin
    case (wsrc)
      `DGN_LOOP_WSRC_ACC: write_data = acc[DATA_W-1:0];
      `DGN_LOOP_WSRC_ACC_SAT: write_data = acc_saturated;
      `DGN_LOOP_WSRC_ACC_HIGH: write_data = acc[ACC_W-1:DATA_W];
      `DGN_LOOP_WSRC_GP: write_data = {h_flag, acc[DATA_W-2:0]};
      `DGN_LOOP_WSRC_LOCK: write_data = lock_word;
      `DGN_LOOP_WSRC_GENERATION: write_data = {{(DATA_W - `DGN_GEN_W) {1'b0}}, generation};
      `DGN_LOOP_WSRC_ACC_CLAMP: write_data = acc_clamped;
      default: write_data = {DATA_W{1'b0}};
    endcase
  end

  assign data         = data_now;
  assign acc_negative = acc[ACC_W-1];
  assign acc_low      = acc[DATA_W-1:0];
  assign h_count      = h_reg[7:0];
  assign e_value      = e_reg;
  assign drained      = !mul_pending && !land_reg;

endmodule
