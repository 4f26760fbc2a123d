module dgn_ram_1r1w_checker #(
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  // one row on both ports
  a_row_collision :
  assert property (@(posedge clk) (rd_en === 1'b1 && wr_en === 1'b1) |-> rd_addr != wr_addr)
  else $error("dgn_ram_1r1w: read and write of row %0d in one clock", rd_addr);

  // rows in range
  a_read_range :
  assert property (@(posedge clk) rd_en === 1'b1 |-> rd_addr < DEPTH)
  else $error("dgn_ram_1r1w: read of row %0d past depth %0d", rd_addr, DEPTH);

  a_write_range :
  assert property (@(posedge clk) wr_en === 1'b1 |-> wr_addr < DEPTH)
  else $error("dgn_ram_1r1w: write of row %0d past depth %0d", wr_addr, DEPTH);

endmodule

bind dgn_ram_1r1w dgn_ram_1r1w_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_1r1w_checker (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
