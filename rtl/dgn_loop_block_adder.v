module dgn_loop_block_adder #(
    parameter WIDTH   = 64,
    parameter BLOCK_W = 16
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             carry_in,
    output wire [WIDTH-1:0] sum
);

  localparam BLOCKS = WIDTH / BLOCK_W;

  // Every block above the first forms its sum for both incoming carries, and the carries select
  // them in a chain of multiplexers, so no ripple runs longer than one block. The carried sum is
  // written as a subtraction of the inverted operand so that synthesis builds a second adder
  // instead of an increment behind the first.
  wire [BLOCK_W:0] first = {1'b0, a[BLOCK_W-1:0]} + {1'b0, b[BLOCK_W-1:0]} +
      {{BLOCK_W{1'b0}}, carry_in};
  wire [BLOCKS-1:1] carry;
  assign sum[BLOCK_W-1:0] = first[BLOCK_W-1:0];
  assign carry[1] = first[BLOCK_W];

  genvar k;
  generate
    for (k = 1; k < BLOCKS; k = k + 1) begin : g_block
      // the top block's carry out is not used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BLOCK_W:0] plain = {1'b0, a[k*BLOCK_W+:BLOCK_W]} + {1'b0, b[k*BLOCK_W+:BLOCK_W]};
      wire [BLOCK_W:0] carried = {1'b0, a[k*BLOCK_W+:BLOCK_W]} - {1'b0, ~b[k*BLOCK_W+:BLOCK_W]};
      /* verilator lint_on UNUSEDSIGNAL */
      assign sum[k*BLOCK_W+:BLOCK_W] = carry[k] ? carried[BLOCK_W-1:0] : plain[BLOCK_W-1:0];
      if (k + 1 < BLOCKS) begin : g_carry
        assign carry[k+1] = carry[k] ? !carried[BLOCK_W] : plain[BLOCK_W];
      end
    end
  endgenerate

endmodule
