`ifndef DGN_LOOP_DEFS_VH
`define DGN_LOOP_DEFS_VH

// accumulator operations, one bit each so that the accumulator needs no decode of its own, with
// hold as 0, also carried by the multiplier as product tags
`define DGN_LOOP_OP_W         12
`define DGN_LOOP_OP_HOLD      12'h000
`define DGN_LOOP_OP_LOAD      12'h001
`define DGN_LOOP_OP_ADD       12'h002
`define DGN_LOOP_OP_SUBTRACT  12'h004
`define DGN_LOOP_OP_REVERSE   12'h008
`define DGN_LOOP_OP_SHIFT_ADD 12'h010
`define DGN_LOOP_OP_LEFT_ADD  12'h020
`define DGN_LOOP_OP_SATURATE  12'h040
`define DGN_LOOP_OP_WRAP      12'h080
`define DGN_LOOP_OP_LIMIT     12'h100
`define DGN_LOOP_OP_HALVE     12'h200
`define DGN_LOOP_OP_DOUBLE    12'h400
`define DGN_LOOP_OP_QUADRUPLE 12'h800

`endif
