`include "dgn_defs.vh"

module dgn_cordic #(
    parameter X_W = 34,
    parameter Y_W = 36,
    parameter Z_W = 26
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  load_x,
    input  wire                  load_root,
    input  wire                  start,
    input  wire                  linear,
    input  wire signed [X_W-1:0] x_in,
    input  wire signed [Y_W-1:0] y_in,
    input  wire        [X_W-1:0] root_in,
    output wire                  busy,
    output wire                  busy_next,
    output wire                  rotate_up,
    output wire        [Z_W-1:0] angle,
    output wire        [X_W-1:0] x
);

  localparam STEP_W = 4;
  localparam integer LAST_STEP_VALUE = `DGN_CORDIC_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_VALUE[STEP_W-1:0];
  localparam LINEAR_ONE_SHIFT = 16;
  localparam [Z_W-1:0] LINEAR_ONE = 1 << LINEAR_ONE_SHIFT;

  reg signed [   X_W-1:0] x_reg;
  reg signed [   Y_W-1:0] y_reg;
  reg        [STEP_W-1:0] step_reg;
  reg                     busy_reg;
  reg                     linear_reg;

  // atan(2^-i) in 2^-24 cycles, registered for the step about to run so the table stays off
  // the accumulator's path
  reg        [STEP_W-1:0] step_next;
  reg                     linear_next;
  reg        [   Z_W-1:0] circular_angle;
  reg        [   Z_W-1:0] angle_reg;
  always @(*) begin
    case (step_next)
      4'd0:    circular_angle = 26'd2097152;
      4'd1:    circular_angle = 26'd1238021;
      4'd2:    circular_angle = 26'd654136;
      4'd3:    circular_angle = 26'd332050;
      4'd4:    circular_angle = 26'd166669;
      4'd5:    circular_angle = 26'd83416;
      4'd6:    circular_angle = 26'd41718;
      4'd7:    circular_angle = 26'd20860;
      4'd8:    circular_angle = 26'd10430;
      4'd9:    circular_angle = 26'd5215;
      4'd10:   circular_angle = 26'd2608;
      4'd11:   circular_angle = 26'd1304;
      4'd12:   circular_angle = 26'd652;
      4'd13:   circular_angle = 26'd326;
      4'd14:   circular_angle = 26'd163;
      default: circular_angle = 26'd81;
    endcase
  end

  // one micro-rotation; circular vectoring keeps x within X_W bits
  wire up = !y_reg[Y_W-1];
  wire signed [Y_W-1:0] x_wide = {{(Y_W - X_W) {x_reg[X_W-1]}}, x_reg};
  wire signed [Y_W-1:0] x_shifted = x_wide >>> step_reg;
  wire signed [Y_W-1:0] y_shifted = y_reg >>> step_reg;
  // The adds are split in halves with a carry select, because a ripple add behind the shift
  // select does not fit the clock. A subtraction is the inverted term plus a carry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Y_W-1:0] x_rotated;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Y_W-1:0] y_rotated;

  dgn_loop_carry_select #(
      .WIDTH(Y_W),
      .LOW_W(Y_W / 2)
  ) u_x_add (
      .a       (x_wide),
      .b       (y_shifted ^ {Y_W{!up}}),
      .carry_in(!up),
      .sum     (x_rotated)
  );

  dgn_loop_carry_select #(
      .WIDTH(Y_W),
      .LOW_W(Y_W / 2)
  ) u_y_add (
      .a       (y_reg),
      .b       (x_shifted ^ {Y_W{up}}),
      .carry_in(up),
      .sum     (y_rotated)
  );

  // x is loaded first, and a linear start with x = 0 does not run, leaving a zero ratio. The
  // square root keeps its remainder in x while the CORDIC is idle. y is read only while the
  // CORDIC runs, so it loads every clock and needs no hold.
  always @(posedge clk) begin
    if (load_x) begin
      x_reg <= x_in;
    end else if (load_root) begin
      x_reg <= root_in;
    end else if (busy_reg && !linear_reg) begin
      x_reg <= x_rotated[X_W-1:0];
    end
    y_reg <= start ? y_in : y_rotated;
  end

  always @(*) begin
    step_next   = step_reg;
    linear_next = linear_reg;
    if (start) begin
      step_next   = {STEP_W{1'b0}};
      linear_next = linear;
    end else if (busy_reg) begin
      step_next = step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    angle_reg <= linear_next ? LINEAR_ONE >> step_next : circular_angle;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg   <= {STEP_W{1'b0}};
      busy_reg   <= 1'b0;
      linear_reg <= 1'b0;
    end else if (start) begin
      step_reg   <= {STEP_W{1'b0}};
      busy_reg   <= !(linear && ~|x_reg);
      linear_reg <= linear;
    end else if (busy_reg) begin
      step_reg <= step_reg + 1'b1;
      busy_reg <= step_reg != LAST_STEP;
    end
  end

  assign busy      = busy_reg;
  assign busy_next = start ? !(linear && ~|x_reg) : busy_reg && (step_reg != LAST_STEP);
  assign rotate_up = up;
  assign angle     = angle_reg;
  assign x         = x_reg;

endmodule
