`ifndef DGN_LOOP_DEFS_VH
`define DGN_LOOP_DEFS_VH

// accumulator operations, one bit each so that the accumulator needs no decode of its own, with
// hold as 0, also carried by the multiplier as product tags
`define DGN_LOOP_OP_W         11
`define DGN_LOOP_OP_HOLD      11'h000
`define DGN_LOOP_OP_LOAD      11'h001
`define DGN_LOOP_OP_ADD       11'h002
`define DGN_LOOP_OP_SUBTRACT  11'h004
`define DGN_LOOP_OP_REVERSE   11'h008
`define DGN_LOOP_OP_SHIFT_ADD 11'h010
`define DGN_LOOP_OP_LEFT_ADD  11'h020
`define DGN_LOOP_OP_SATURATE  11'h040
`define DGN_LOOP_OP_WRAP      11'h080
`define DGN_LOOP_OP_LIMIT     11'h100
`define DGN_LOOP_OP_HALVE     11'h200
`define DGN_LOOP_OP_DOUBLE    11'h400

`endif
