`include "dgn_loop_defs.vh"

module dgn_loop_accumulator #(
    parameter ACC_W  = 64,
    parameter RATE_W = 32
) (
    input  wire                             clk,
    input  wire                             enable,
    input  wire        [`DGN_LOOP_OP_W-1:0] op,
    input  wire signed [         ACC_W-1:0] operand,
    output wire signed [         ACC_W-1:0] acc,
    output wire        [        RATE_W-1:0] saturated,
    output wire        [        RATE_W-1:0] clamped
);

  localparam OP_W = `DGN_LOOP_OP_W;
  localparam HEAD_W = ACC_W - RATE_W;
  localparam HALF_W = 16;
  localparam WRAP_W = 24;
  localparam [RATE_W-1:0] SAT_MAX = {1'b0, {(RATE_W - 1) {1'b1}}};
  localparam [RATE_W-1:0] SAT_MIN = {1'b1, {(RATE_W - 1) {1'b0}}};
  localparam [OP_W-1:0] OP_LOAD = `DGN_LOOP_OP_LOAD;
  localparam [OP_W-1:0] OP_ADD = `DGN_LOOP_OP_ADD;
  localparam [OP_W-1:0] OP_SUBTRACT = `DGN_LOOP_OP_SUBTRACT;
  localparam [OP_W-1:0] OP_REVERSE = `DGN_LOOP_OP_REVERSE;
  localparam [OP_W-1:0] OP_SHIFT_ADD = `DGN_LOOP_OP_SHIFT_ADD;
  localparam [OP_W-1:0] OP_LEFT_ADD = `DGN_LOOP_OP_LEFT_ADD;
  localparam [OP_W-1:0] OP_SATURATE = `DGN_LOOP_OP_SATURATE;
  localparam [OP_W-1:0] OP_WRAP = `DGN_LOOP_OP_WRAP;
  localparam [OP_W-1:0] OP_LIMIT = `DGN_LOOP_OP_LIMIT;
  localparam [OP_W-1:0] OP_HALVE = `DGN_LOOP_OP_HALVE;
  localparam [OP_W-1:0] OP_DOUBLE = `DGN_LOOP_OP_DOUBLE;

  reg signed [ACC_W-1:0] acc_reg;
  reg signed [ACC_W-1:0] acc_next;

  // 32-bit results of the accumulator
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

  // operation bits
  wire load = |(op & OP_LOAD);
  wire plain = |(op & (OP_ADD | OP_SUBTRACT));
  wire subtract = |(op & OP_SUBTRACT);
  wire reverse = |(op & OP_REVERSE);
  wire shift_add = |(op & OP_SHIFT_ADD);
  wire left_add = |(op & OP_LEFT_ADD);
  wire hold = ~|op;

  // adder inputs as and-or terms of the operation bits, to keep a priority chain off the adder
  wire [ACC_W-1:0] adder_a = ({ACC_W{shift_add}} & acc_shifted) |
      ({ACC_W{left_add}} & (acc_reg << HALF_W)) | ({ACC_W{reverse}} & ~acc_reg) |
      ({ACC_W{plain}} & acc_reg);
  wire [ACC_W-1:0] adder_b = operand ^ {ACC_W{subtract}};
  wire carry_in = subtract || reverse;
  wire [ACC_W-1:0] adder_sum;

  // blocks with a carry select, because the operand select in front of a whole ripple add does
  // not fit the clock
  dgn_loop_block_adder #(
      .WIDTH  (ACC_W),
      .BLOCK_W(ACC_W / 4)
  ) u_add (
      .a       (adder_a),
      .b       (adder_b),
      .carry_in(carry_in),
      .sum     (adder_sum)
  );
  wire adder_used = load || plain || reverse || shift_add || left_add;

  always @(*) begin
    acc_next = ({ACC_W{adder_used}} & adder_sum) |
        ({ACC_W{|(op & OP_SATURATE)}} & acc_sat_wide) |
        ({ACC_W{|(op & OP_WRAP)}} & acc_wrapped) |
        ({ACC_W{|(op & OP_LIMIT)}} & acc_limit_wide) |
        ({ACC_W{|(op & OP_HALVE)}} & acc_halved) |
        ({ACC_W{|(op & OP_DOUBLE)}} & (acc_reg <<< 1));
  end

  // the enable is late, so it only picks between the result and the held value
  always @(posedge clk) begin
    if (enable && !hold) acc_reg <= acc_next;
  end

  assign acc       = acc_reg;
  assign saturated = acc_sat;
  assign clamped   = acc_clamp;

endmodule
