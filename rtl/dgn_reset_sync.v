module dgn_reset_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg stage1_reg;
  reg stage2_reg;

  // the only asynchronous reset in the design
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage1_reg <= 1'b0;
      stage2_reg <= 1'b0;
    end else begin
      stage1_reg <= 1'b1;
      stage2_reg <= stage1_reg;
    end
  end

  assign rst_out_n = stage2_reg;

endmodule
