`include "dgn_defs.vh"

module dgn_acq_job_check (
    input  wire [`DGN_CHIP_W-1:0] code_length,
    input  wire                   pilot_only,
    input  wire [            4:0] pairs,
    input  wire [            7:0] terms,
    input  wire [            6:0] coherent,
    input  wire [            7:0] bin_count,
    input  wire [            9:0] block_count,
    input  wire [            1:0] mode,
    output wire                   fits,
    output wire                   legal
);

  localparam [4:0] MAX_PAIRS = 5'd19;
  localparam [6:0] MAX_COHERENT = 7'd100;
  localparam [4:0] MAX_COHERENT_PAIRS = 5'd9;

  // R (max(2L, D) + 127) <= 40 L holds exactly when L reaches a least length
  // for R, so a table of 19 lengths replaces the product; the drain takes
  // the same D in both modes, so the table serves both
  reg [`DGN_CHIP_W-1:0] length_least;
  wire unused_pilot_only = pilot_only;

  always @(*) begin
    case (pairs)
      5'd1: length_least = 14'd10;
      5'd2: length_least = 14'd20;
      5'd3: length_least = 14'd30;
      5'd4: length_least = 14'd40;
      5'd5: length_least = 14'd49;
      5'd6: length_least = 14'd59;
      5'd7: length_least = 14'd69;
      5'd8: length_least = 14'd79;
      5'd9: length_least = 14'd88;
      5'd10: length_least = 14'd98;
      5'd11: length_least = 14'd108;
      5'd12: length_least = 14'd118;
      5'd13: length_least = 14'd128;
      5'd14: length_least = 14'd149;
      5'd15: length_least = 14'd191;
      5'd16: length_least = 14'd254;
      5'd17: length_least = 14'd360;
      5'd18: length_least = 14'd572;
      5'd19: length_least = 14'd1207;
      default: length_least = {`DGN_CHIP_W{1'b1}};
    endcase
  end

  assign fits = (code_length >= length_least);

  wire coherent_many = (coherent > 7'd1);

  assign legal = (pairs != 5'd0) && (pairs <= MAX_PAIRS) && fits && (terms != 8'd0) &&
      (bin_count != 8'd0) && (block_count != 10'd0) && !mode[1] && (coherent != 7'd0) &&
      !(coherent_many && !mode[0]) && (coherent <= MAX_COHERENT) &&
      !(coherent_many && pairs > MAX_COHERENT_PAIRS);

endmodule
