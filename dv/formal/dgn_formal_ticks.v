(* techmap_celltype = "$dff" *)
module dgn_formal_tick_dff (
    CLK,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;

  input wire CLK;
  input wire [WIDTH-1:0] D;
  output wire [WIDTH-1:0] Q;

  wire _TECHMAP_FAIL_ = !CLK_POLARITY;

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(CLK ? D : Q),
      .Q(Q)
  );
endmodule

(* techmap_celltype = "$aldff" *)
module dgn_formal_tick_aldff (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;

  input wire CLK;
  input wire ALOAD;
  input wire [WIDTH-1:0] AD;
  input wire [WIDTH-1:0] D;
  output wire [WIDTH-1:0] Q;

  wire _TECHMAP_FAIL_ = !CLK_POLARITY;
  wire load = ALOAD == ALOAD_POLARITY;
  wire [WIDTH-1:0] held;

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(load ? AD : CLK ? D : Q),
      .Q(held)
  );

  assign Q = load ? AD : held;
endmodule
