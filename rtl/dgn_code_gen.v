`include "dgn_defs.vh"

module dgn_code_gen (
    input  wire [     `DGN_LFSR_W-1:0] taps_a,
    input  wire [     `DGN_LFSR_W-1:0] taps_b,
    input  wire [     `DGN_LFSR_W-1:0] init_a,
    input  wire [     `DGN_LFSR_W-1:0] init_b,
    input  wire [     `DGN_LFSR_W-1:0] state_a,
    input  wire [     `DGN_LFSR_W-1:0] state_b,
    input  wire                        restart,
    input  wire                        short_restart,
    input  wire [      `DGN_SEC_W-1:0] sec_code,
    input  wire [`DGN_SEC_INDEX_W-1:0] sec_index,
    output wire [     `DGN_LFSR_W-1:0] next_a,
    output wire [     `DGN_LFSR_W-1:0] next_b,
    output wire                        chip,
    output wire                        next_chip,
    output wire                        sec_chip
);

  localparam OUT = `DGN_LFSR_W - 1;

  // one fibonacci step
  wire                   feedback_a = ^(state_a & taps_a);
  wire                   feedback_b = ^(state_b & taps_b);
  wire [`DGN_LFSR_W-1:0] step_a = {state_a[OUT-1:0], feedback_a};
  wire [`DGN_LFSR_W-1:0] step_b = {state_b[OUT-1:0], feedback_b};

  // restarts at the truncation length and the short cycle
  assign next_a = (restart || short_restart) ? init_a : step_a;
  assign next_b = restart ? init_b : step_b;

  assign chip = state_a[OUT] ^ state_b[OUT];
  assign next_chip = next_a[OUT] ^ next_b[OUT];

  // an index past the register reads as chip 0
  localparam SEC_SPAN = 1 << `DGN_SEC_INDEX_W;

  wire [SEC_SPAN-1:0] sec_padded = {{(SEC_SPAN - `DGN_SEC_W) {1'b0}}, sec_code};

  assign sec_chip = sec_padded[sec_index];

endmodule
