module dgn_loop_carry_select #(
    parameter WIDTH = 36,
    parameter LOW_W = 18
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             carry_in,
    output wire [WIDTH-1:0] sum
);

  localparam HIGH_W = WIDTH - LOW_W;

  // low half
  wire [LOW_W:0] low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + {{LOW_W{1'b0}}, carry_in};

  // High half for both carries, picked by the low half's carry. The carried sum is written as
  // a subtraction of the inverted operand so that synthesis builds a second adder instead of
  // an increment behind the first.
  wire [HIGH_W-1:0] high_plain = a[WIDTH-1:LOW_W] + b[WIDTH-1:LOW_W];
  wire [HIGH_W-1:0] high_carried = a[WIDTH-1:LOW_W] - ~b[WIDTH-1:LOW_W];

  assign sum = {low[LOW_W] ? high_carried : high_plain, low[LOW_W-1:0]};

endmodule
