`include "dgn_defs.vh"

module dgn_cordic #(
    parameter X_W = 34,
    parameter Y_W = 36,
    parameter Z_W = 26
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  load_x,
    input  wire                  start,
    input  wire                  linear,
    input  wire                  fold,
    input  wire signed [X_W-1:0] x_in,
    input  wire signed [Y_W-1:0] y_in,
    output wire                  busy,
    output wire signed [Z_W-1:0] z
);

  localparam STEP_W = 4;
  localparam integer LAST_STEP_VALUE = `DGN_CORDIC_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_VALUE[STEP_W-1:0];
  localparam LINEAR_ONE_SHIFT = 16;
  localparam signed [Z_W-1:0] HALF_TURN = 1 << 23;
  localparam signed [Z_W-1:0] LINEAR_ONE = 1 << LINEAR_ONE_SHIFT;

  reg signed [   X_W-1:0] x_reg;
  reg signed [   X_W-1:0] x_next;
  reg signed [   Y_W-1:0] y_reg;
  reg signed [   Y_W-1:0] y_next;
  reg signed [   Z_W-1:0] z_reg;
  reg signed [   Z_W-1:0] z_next;
  reg        [STEP_W-1:0] step_reg;
  reg        [STEP_W-1:0] step_next;
  reg                     busy_reg;
  reg                     busy_next;
  reg                     linear_reg;
  reg                     linear_next;

  // atan(2^-i) in 2^-24 cycles
  reg signed [   Z_W-1:0] circular_angle;
  always @(*) begin
    case (step_reg)
      4'd0:    circular_angle = 26'sd2097152;
      4'd1:    circular_angle = 26'sd1238021;
      4'd2:    circular_angle = 26'sd654136;
      4'd3:    circular_angle = 26'sd332050;
      4'd4:    circular_angle = 26'sd166669;
      4'd5:    circular_angle = 26'sd83416;
      4'd6:    circular_angle = 26'sd41718;
      4'd7:    circular_angle = 26'sd20860;
      4'd8:    circular_angle = 26'sd10430;
      4'd9:    circular_angle = 26'sd5215;
      4'd10:   circular_angle = 26'sd2608;
      4'd11:   circular_angle = 26'sd1304;
      4'd12:   circular_angle = 26'sd652;
      4'd13:   circular_angle = 26'sd326;
      4'd14:   circular_angle = 26'sd163;
      default: circular_angle = 26'sd81;
    endcase
  end

  // one micro-rotation
  wire rotate_up = !y_reg[Y_W-1];
  wire signed [Y_W-1:0] x_wide = {{(Y_W - X_W) {x_reg[X_W-1]}}, x_reg};
  wire signed [Y_W-1:0] x_shifted = x_wide >>> step_reg;
  wire signed [Y_W-1:0] y_shifted = y_reg >>> step_reg;
  // The adds are split in halves with a carry select, because a whole ripple add behind the
  // shift select did not fit the clock. A subtraction is the inverted term plus a carry.
  // Circular vectoring keeps x within X_W bits, so the top of its sum is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Y_W-1:0] x_rotated;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Y_W-1:0] y_rotated;

  dgn_loop_carry_select #(
      .WIDTH(Y_W),
      .LOW_W(Y_W / 2)
  ) u_x_add (
      .a       (x_wide),
      .b       (y_shifted ^ {Y_W{!rotate_up}}),
      .carry_in(!rotate_up),
      .sum     (x_rotated)
  );

  dgn_loop_carry_select #(
      .WIDTH(Y_W),
      .LOW_W(Y_W / 2)
  ) u_y_add (
      .a       (y_reg),
      .b       (x_shifted ^ {Y_W{rotate_up}}),
      .carry_in(rotate_up),
      .sum     (y_rotated)
  );
  wire signed [Z_W-1:0] angle = linear_reg ? (LINEAR_ONE >>> step_reg) : circular_angle;
  wire [Z_W-1:0] z_rotated;

  dgn_loop_carry_select #(
      .WIDTH(Z_W),
      .LOW_W(Z_W / 2)
  ) u_z_add (
      .a       (z_reg),
      .b       (angle ^ {Z_W{!rotate_up}}),
      .carry_in(!rotate_up),
      .sum     (z_rotated)
  );

  // start from the x loaded before, with the half-turn pre-rotation for x < 0 or a plain fold
  wire flip = !linear && x_reg[X_W-1];
  wire x_zero = ~|x_reg;
  wire [X_W-1:0] x_start;
  wire [Y_W-1:0] y_start;

  dgn_loop_carry_select #(
      .WIDTH(X_W),
      .LOW_W(X_W / 2)
  ) u_x_negate (
      .a       (x_reg ^ {X_W{flip}}),
      .b       ({X_W{1'b0}}),
      .carry_in(flip),
      .sum     (x_start)
  );

  dgn_loop_carry_select #(
      .WIDTH(Y_W),
      .LOW_W(Y_W / 2)
  ) u_y_negate (
      .a       (y_in ^ {Y_W{flip}}),
      .b       ({Y_W{1'b0}}),
      .carry_in(flip),
      .sum     (y_start)
  );
  wire signed [Z_W-1:0] z_start = (!flip || fold) ? {Z_W{1'b0}} :
      y_in[Y_W-1] ? -HALF_TURN : HALF_TURN;

  always @(*) begin
    x_next      = x_reg;
    y_next      = y_reg;
    z_next      = z_reg;
    step_next   = step_reg;
    busy_next   = busy_reg;
    linear_next = linear_reg;

    if (load_x) begin
      x_next = x_in;
    end else if (start && linear && x_zero) begin
      // a zero denominator gives a zero ratio
      z_next    = {Z_W{1'b0}};
      busy_next = 1'b0;
    end else if (start) begin
      x_next      = x_start;
      y_next      = y_start;
      z_next      = z_start;
      step_next   = {STEP_W{1'b0}};
      busy_next   = 1'b1;
      linear_next = linear;
    end else if (busy_reg) begin
      if (!linear_reg) begin
        x_next = x_rotated[X_W-1:0];
      end
      y_next    = y_rotated;
      z_next    = z_rotated;
      step_next = step_reg + 1'b1;
      busy_next = step_reg != LAST_STEP;
    end
  end

  always @(posedge clk) begin
    x_reg <= x_next;
    y_reg <= y_next;
    z_reg <= z_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg   <= {STEP_W{1'b0}};
      busy_reg   <= 1'b0;
      linear_reg <= 1'b0;
    end else begin
      step_reg   <= step_next;
      busy_reg   <= busy_next;
      linear_reg <= linear_next;
    end
  end

  assign busy = busy_reg;
  assign z    = z_reg;

endmodule
