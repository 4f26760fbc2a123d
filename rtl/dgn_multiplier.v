module dgn_multiplier #(
    parameter OPERAND_W = 17,
    parameter TAG_W     = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          issue,
    input  wire        [      TAG_W-1:0] issue_tag,
    input  wire signed [  OPERAND_W-1:0] a,
    input  wire signed [  OPERAND_W-1:0] b,
    output wire                          pending,
    output wire                          product_next_valid,
    output wire        [      TAG_W-1:0] product_next_tag,
    output wire signed [2*OPERAND_W-1:0] product
);

  localparam PRODUCT_W = 2 * OPERAND_W;

  reg signed [OPERAND_W-1:0] a_reg;
  reg signed [OPERAND_W-1:0] b_reg;
  reg                        operand_valid_reg;
  reg        [    TAG_W-1:0] operand_tag_reg;
  reg signed [PRODUCT_W-1:0] product_reg;

  // operand stage
  always @(posedge clk) begin
    if (issue) begin
      a_reg <= a;
      b_reg <= b;
    end
  end

  // product stage
  always @(posedge clk) begin
    if (operand_valid_reg) begin
      product_reg <= a_reg * b_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      operand_valid_reg <= 1'b0;
      operand_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      operand_valid_reg <= issue;
      operand_tag_reg   <= issue_tag;
    end
  end

  // the product register is loaded at the next edge
  assign pending            = operand_valid_reg;
  assign product_next_valid = operand_valid_reg;
  assign product_next_tag   = operand_tag_reg;
  assign product            = product_reg;

endmodule
