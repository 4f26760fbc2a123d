module dgn_ram_1p_checker #(
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  a_access_known :
  assert property (@(posedge clk) en === 1'b1 |-> !$isunknown(we) && !$isunknown(addr))
  else $error("dgn_ram_1p: unknown write enable or address");

  a_access_range :
  assert property (@(posedge clk) en === 1'b1 |-> addr < DEPTH)
  else $error("dgn_ram_1p: access of row %0d past depth %0d", addr, DEPTH);

endmodule

bind dgn_ram_1p dgn_ram_1p_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_1p_checker (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
