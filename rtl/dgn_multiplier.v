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
  localparam LOW_W = OPERAND_W / 2;
  localparam HIGH_W = OPERAND_W - LOW_W;
  localparam LOW_PRODUCT_W = OPERAND_W + LOW_W + 1;
  localparam HIGH_PRODUCT_W = OPERAND_W + HIGH_W;

  reg signed  [     OPERAND_W-1:0] a_reg;
  reg signed  [     OPERAND_W-1:0] b_reg;
  reg                              operand_valid_reg;
  reg         [         TAG_W-1:0] operand_tag_reg;
  reg signed  [     PRODUCT_W-1:0] product_reg;
  reg signed  [ LOW_PRODUCT_W-1:0] low_reg;
  reg signed  [HIGH_PRODUCT_W-1:0] high_reg;
  reg                              partial_valid_reg;
  reg         [         TAG_W-1:0] partial_tag_reg;

  // The stages load every clock without an enable, because a product is taken exactly three
  // clocks after its issue and nothing reads the registers at other times. The middle stage
  // holds the products of the low and high digits of b, which keeps a whole 17 by 17 multiply
  // out of one clock.
  wire signed [           LOW_W:0] b_low = {1'b0, b_reg[LOW_W-1:0]};
  wire signed [        HIGH_W-1:0] b_high = b_reg[OPERAND_W-1:LOW_W];

  always @(posedge clk) begin
    a_reg <= a;
    b_reg <= b;
    low_reg <= a_reg * b_low;
    high_reg <= a_reg * b_high;
    product_reg <= {high_reg, {LOW_W{1'b0}}} +
        {{(PRODUCT_W - LOW_PRODUCT_W) {low_reg[LOW_PRODUCT_W-1]}}, low_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      operand_valid_reg <= 1'b0;
      operand_tag_reg   <= {TAG_W{1'b0}};
      partial_valid_reg <= 1'b0;
      partial_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      operand_valid_reg <= issue;
      operand_tag_reg   <= issue_tag;
      partial_valid_reg <= operand_valid_reg;
      partial_tag_reg   <= operand_tag_reg;
    end
  end

  assign pending            = operand_valid_reg || partial_valid_reg;
  assign product_next_valid = partial_valid_reg;
  assign product_next_tag   = partial_tag_reg;
  assign product            = product_reg;

endmodule
