`include "dgn_defs.vh"

module dgn_loop_select #(
    parameter SELECT_W = 5,
    parameter SHIFT_W  = 5,
    parameter SPREAD_W = 17,
    parameter MUL_W    = 17
) (
    input  wire                                   clk,
    input  wire        [`DGN_COHERENT_SUMS_W-1:0] sums,
    input  wire        [    `DGN_HALF_SUMS_W-1:0] half_sums,
    input  wire        [            SELECT_W-1:0] select,
    input  wire        [                     1:0] difference_index,
    input  wire        [             SHIFT_W-1:0] shift,
    output wire signed [               MUL_W-1:0] short_value,
    output wire signed [               MUL_W-1:0] power_value,
    output wire        [            SPREAD_W-1:0] spread
);

  localparam SUM_W = `DGN_COHERENT_W;
  localparam SHORT_W = 16;
  localparam POWER_W = 12;
  localparam SPREAD_LOW = SUM_W - 1 - SPREAD_W;
  localparam [SELECT_W-1:0] SECOND_HALF = 5'd16;
  localparam signed [MUL_W-1:0] POWER_MAX = (1 << (POWER_W - 1)) - 1;
  localparam signed [MUL_W-1:0] POWER_MIN = -(1 << (POWER_W - 1));

  reg [SUM_W-1:0] second_reg;
  reg [SUM_W-1:0] full;
  reg [SUM_W-1:0] half;
  reg [SUM_W-1:0] selected;

  // second half of a pull-in period, registered to keep the subtraction off the operand path
  always @(*) begin
    half = half_sums[difference_index*SUM_W+:SUM_W];
    case (difference_index)
      `DGN_HALF_PI: full = sums[`DGN_SUM_PPI*SUM_W+:SUM_W];
      `DGN_HALF_PQ: full = sums[`DGN_SUM_PPQ*SUM_W+:SUM_W];
      `DGN_HALF_DI: full = sums[`DGN_SUM_DPI*SUM_W+:SUM_W];
      default:      full = sums[`DGN_SUM_DPQ*SUM_W+:SUM_W];
    endcase
  end

  always @(posedge clk) begin
    second_reg <= full - half;
  end

  // one value per clock
  always @(*) begin
    case (select)
      `DGN_SUM_PEI: selected = sums[`DGN_SUM_PEI*SUM_W+:SUM_W];
      `DGN_SUM_PEQ: selected = sums[`DGN_SUM_PEQ*SUM_W+:SUM_W];
      `DGN_SUM_PPI: selected = sums[`DGN_SUM_PPI*SUM_W+:SUM_W];
      `DGN_SUM_PPQ: selected = sums[`DGN_SUM_PPQ*SUM_W+:SUM_W];
      `DGN_SUM_PLI: selected = sums[`DGN_SUM_PLI*SUM_W+:SUM_W];
      `DGN_SUM_PLQ: selected = sums[`DGN_SUM_PLQ*SUM_W+:SUM_W];
      `DGN_SUM_DEI: selected = sums[`DGN_SUM_DEI*SUM_W+:SUM_W];
      `DGN_SUM_DEQ: selected = sums[`DGN_SUM_DEQ*SUM_W+:SUM_W];
      `DGN_SUM_DPI: selected = sums[`DGN_SUM_DPI*SUM_W+:SUM_W];
      `DGN_SUM_DPQ: selected = sums[`DGN_SUM_DPQ*SUM_W+:SUM_W];
      `DGN_SUM_DLI: selected = sums[`DGN_SUM_DLI*SUM_W+:SUM_W];
      `DGN_SUM_DLQ: selected = sums[`DGN_SUM_DLQ*SUM_W+:SUM_W];
      default: begin
        if (select < SECOND_HALF) selected = half_sums[select[1:0]*SUM_W+:SUM_W];
        else selected = second_reg;
      end
    endcase
  end

  wire signed [SUM_W-1:0] shifted = $signed(selected) >>> shift;
  wire power_fits = &shifted[SUM_W-1:POWER_W-1] || ~|shifted[SUM_W-1:POWER_W-1];

  assign short_value = {shifted[SHORT_W-1], shifted[SHORT_W-1:0]};
  assign power_value = power_fits ? {{(MUL_W - POWER_W) {shifted[POWER_W-1]}}, shifted[POWER_W-1:0]} :
      shifted[SUM_W-1] ? POWER_MIN : POWER_MAX;
  assign spread = selected[SUM_W-2:SPREAD_LOW] ^ {SPREAD_W{selected[SUM_W-1]}};

endmodule
