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
    output wire                          product_valid,
    output wire        [      TAG_W-1:0] product_tag,
    output wire signed [2*OPERAND_W-1:0] product
);

  localparam PRODUCT_W = 2 * OPERAND_W;
  localparam LOW_W = OPERAND_W + 3;
  localparam HIGH_W = OPERAND_W + 3;
  localparam CLOCKS = LOW_W / 4;
  localparam COUNT_W = 3;
  localparam integer LAST_CLOCK_VALUE = CLOCKS - 1;
  localparam [COUNT_W-1:0] LAST_CLOCK = LAST_CLOCK_VALUE[COUNT_W-1:0];

  reg signed [OPERAND_W-1:0] a_reg;
  reg signed [   HIGH_W-1:0] high_reg;
  reg signed [   HIGH_W-1:0] high_next;
  reg        [    LOW_W-1:0] low_reg;
  reg        [    LOW_W-1:0] low_next;
  reg                        previous_reg;
  reg                        previous_next;
  reg        [  COUNT_W-1:0] count_reg;
  reg        [  COUNT_W-1:0] count_next;
  reg                        busy_reg;
  reg                        busy_next;
  reg                        product_valid_reg;
  reg                        product_valid_next;
  reg        [    TAG_W-1:0] tag_reg;
  reg        [    TAG_W-1:0] tag_next;

  // radix-4 booth partial product, negated by inversion and a carry
  function signed [HIGH_W:0] partial;
    input [2:0] digit;
    input signed [OPERAND_W-1:0] value;
    reg signed [HIGH_W-1:0] single;
    reg signed [HIGH_W-1:0] magnitude;
    reg negative;
    begin
      single = {{(HIGH_W - OPERAND_W) {value[OPERAND_W-1]}}, value};
      negative = digit[2] && !(&digit[1:0]);
      magnitude = ((&digit) || (~|digit)) ? {HIGH_W{1'b0}} :
          ((digit == 3'b011) || (digit == 3'b100)) ? single <<< 1 : single;
      partial = {magnitude ^ {HIGH_W{negative}}, negative};
    end
  endfunction

  // two digits per clock
  wire signed [HIGH_W:0] first = partial({low_reg[1:0], previous_reg}, a_reg);
  wire signed [HIGH_W:0] second = partial(low_reg[3:1], a_reg);
  wire signed [HIGH_W-1:0] first_sum = high_reg + first[HIGH_W:1] +
      {{(HIGH_W - 1) {1'b0}}, first[0]};
  wire signed [HIGH_W-1:0] first_high = first_sum >>> 2;
  wire signed [HIGH_W-1:0] second_sum = first_high + second[HIGH_W:1] +
      {{(HIGH_W - 1) {1'b0}}, second[0]};

  // idle clocks load the operands, so nothing is held but a and the tag
  always @(*) begin
    high_next          = {HIGH_W{1'b0}};
    low_next           = {{(LOW_W - OPERAND_W) {b[OPERAND_W-1]}}, b};
    previous_next      = 1'b0;
    count_next         = {COUNT_W{1'b0}};
    busy_next          = issue;
    product_valid_next = 1'b0;
    tag_next           = issue_tag;

    if (busy_reg) begin
      high_next          = second_sum >>> 2;
      low_next           = {second_sum[1:0], first_sum[1:0], low_reg[LOW_W-1:4]};
      previous_next      = low_reg[3];
      count_next         = count_reg + 1'b1;
      busy_next          = count_reg != LAST_CLOCK;
      tag_next           = tag_reg;
      product_valid_next = count_reg == LAST_CLOCK;
    end
  end

  always @(posedge clk) begin
    if (!busy_reg) a_reg <= a;
    high_reg     <= high_next;
    low_reg      <= low_next;
    previous_reg <= previous_next;
    count_reg    <= count_next;
    tag_reg      <= tag_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg          <= 1'b0;
      product_valid_reg <= 1'b0;
    end else begin
      busy_reg          <= busy_next;
      product_valid_reg <= product_valid_next;
    end
  end

  // the product fits in its low bits, the top of high_reg repeats its sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_W+LOW_W-1:0] whole = {high_reg, low_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  assign pending       = busy_reg;
  assign product_valid = product_valid_reg;
  assign product_tag   = tag_reg;
  assign product       = whole[PRODUCT_W-1:0];

endmodule
