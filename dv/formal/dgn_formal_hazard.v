module dgn_formal_hazard_dff #(
    parameter WIDTH = 1,
    parameter CLK_POLARITY = 1'b1
) (
    input  wire             CLK,
    input  wire             HAZARD,
    input  wire [WIDTH-1:0] D,
    output reg  [WIDTH-1:0] Q
);

  // under a hazard each bit keeps its old value or takes the new one
  wire [WIDTH-1:0] take = $anyseq;

  always @(posedge CLK) begin
    if (HAZARD) Q <= (take & D) | (~take & Q);
    else Q <= D;
  end

endmodule
