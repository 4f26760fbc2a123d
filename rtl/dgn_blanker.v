`include "dgn_defs.vh"

module dgn_blanker (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [`DGN_SAMPLE_W-1:0] threshold,
    input  wire [             15:0] hold,
    input  wire                     s_valid,
    input  wire [`DGN_SAMPLE_W-1:0] s_i,
    input  wire [`DGN_SAMPLE_W-1:0] s_q,
    input  wire                     s_tic,
    output wire                     m_valid,
    output wire [`DGN_SAMPLE_W-1:0] m_i,
    output wire [`DGN_SAMPLE_W-1:0] m_q,
    output wire                     m_tic,
    output wire                     m_blanked
);

  localparam AHEAD = 4;
  localparam MAGNITUDE_W = `DGN_SAMPLE_W;

  reg [AHEAD-1:0] line_valid_reg;
  reg [AHEAD-1:0] line_tic_reg;
  reg [`DGN_SAMPLE_W-1:0] line_i_reg[0:AHEAD-1];
  reg [`DGN_SAMPLE_W-1:0] line_q_reg[0:AHEAD-1];
  reg [MAGNITUDE_W-1:0] line_magnitude_reg[0:AHEAD-1];
  reg [15:0] hold_count_reg;

  // magnitude of the incoming sample, -8 gives 8
  wire [MAGNITUDE_W-1:0] magnitude_i = s_i[`DGN_SAMPLE_W-1] ? -s_i : s_i;
  wire [MAGNITUDE_W-1:0] magnitude_q = s_q[`DGN_SAMPLE_W-1] ? -s_q : s_q;
  wire [MAGNITUDE_W-1:0] magnitude = magnitude_i > magnitude_q ? magnitude_i : magnitude_q;
  wire enabled = threshold != {`DGN_SAMPLE_W{1'b0}};

  // every sample in the line is compared with the threshold of the moment,
  // so a new threshold applies to the next framed sample
  wire trigger_incoming = enabled && (magnitude >= threshold);
  wire [AHEAD-1:0] trigger_line;

  genvar entry;
  generate
    for (entry = 0; entry < AHEAD; entry = entry + 1) begin : g_trigger
      assign trigger_line[entry] = enabled && line_valid_reg[entry] &&
          (line_magnitude_reg[entry] >= threshold);
    end
  endgenerate

  // the oldest sample leaves when a new one arrives
  wire leaving = s_valid && line_valid_reg[AHEAD-1];
  wire blank = enabled && (trigger_incoming || (|trigger_line) || hold_count_reg != 16'd0);

  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= {AHEAD{1'b0}};
      line_tic_reg   <= {AHEAD{1'b0}};
      hold_count_reg <= 16'd0;
    end else if (s_valid) begin
      line_valid_reg <= {line_valid_reg[AHEAD-2:0], 1'b1};
      line_tic_reg   <= {line_tic_reg[AHEAD-2:0], s_tic};
      if (leaving) begin
        if (trigger_line[AHEAD-1]) hold_count_reg <= hold;
        else if (hold_count_reg != 16'd0) hold_count_reg <= hold_count_reg - 16'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      line_i_reg[0] <= s_i;
      line_q_reg[0] <= s_q;
      line_magnitude_reg[0] <= magnitude;
      for (stage = 1; stage < AHEAD; stage = stage + 1) begin
        line_i_reg[stage] <= line_i_reg[stage-1];
        line_q_reg[stage] <= line_q_reg[stage-1];
        line_magnitude_reg[stage] <= line_magnitude_reg[stage-1];
      end
    end
  end

  assign m_valid   = leaving;
  assign m_i       = blank ? {`DGN_SAMPLE_W{1'b0}} : line_i_reg[AHEAD-1];
  assign m_q       = blank ? {`DGN_SAMPLE_W{1'b0}} : line_q_reg[AHEAD-1];
  assign m_tic     = line_tic_reg[AHEAD-1];
  assign m_blanked = leaving && blank;

endmodule
