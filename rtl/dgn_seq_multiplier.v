module dgn_seq_multiplier (
    input wire clk,
    input wire rst_n,

    input  wire        start,
    input  wire [31:0] multiplicand,
    input  wire [15:0] multiplier,
    output wire        busy,
    output wire [47:0] product
);

  reg  [32:0] high_reg;
  reg  [15:0] low_reg;
  reg  [ 4:0] count_reg;

  // the multiplicand is not copied, so the caller must hold it while busy is high
  wire [32:0] partial = high_reg + (low_reg[0] ? {1'b0, multiplicand} : 33'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 5'd0;
    end else if (start) begin
      count_reg <= 5'd16;
    end else if (count_reg != 5'd0) begin
      count_reg <= count_reg - 5'd1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      high_reg <= 33'd0;
      low_reg  <= multiplier;
    end else if (count_reg != 5'd0) begin
      high_reg <= {1'b0, partial[32:1]};
      low_reg  <= {partial[0], low_reg[15:1]};
    end
  end

  assign busy = count_reg != 5'd0;
  assign product = {high_reg[31:0], low_reg};

endmodule
