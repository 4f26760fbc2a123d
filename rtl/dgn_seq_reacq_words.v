`include "dgn_defs.vh"

module dgn_seq_reacq_words (
    input wire clk,
    input wire rst_n,

    input  wire                         s_request_valid,
    output wire                         s_request_ready,
    input  wire [   `DGN_CHANNEL_W-1:0] s_request_channel,
    input  wire [       `DGN_GEN_W-1:0] s_request_generation,
    input  wire [      `DGN_RATE_W-1:0] s_request_carrier_rate,
    input  wire [  `DGN_POSITION_W-1:0] s_request_position,
    input  wire [`DGN_PERIOD_LOW_W-1:0] s_request_period,
    input  wire [ `DGN_SEC_INDEX_W-1:0] s_request_pilot_index,
    input  wire [    2*`DGN_LFSR_W-1:0] s_request_data_states,
    input  wire [    2*`DGN_LFSR_W-1:0] s_request_pilot_states,

    output wire                   m_reacq_valid,
    input  wire                   m_reacq_ready,
    output reg  [`DGN_WORD_W-1:0] m_reacq_data,
    output wire                   m_reacq_last
);

  localparam [2:0] WORD_HEADER = 3'd0;
  localparam [2:0] WORD_RATE = 3'd1;
  localparam [2:0] WORD_POSITION = 3'd2;
  localparam [2:0] WORD_DATA = 3'd3;
  localparam [2:0] WORD_LAST = `DGN_REACQ_WORDS - 1;

  reg  [2:0] word_reg;

  wire       transfer = m_reacq_valid && m_reacq_ready;

  always @(posedge clk) begin
    if (!rst_n) word_reg <= WORD_HEADER;
    else if (transfer) word_reg <= m_reacq_last ? WORD_HEADER : word_reg + 1'b1;
  end

  // header
  wire [`DGN_WORD_W-1:0] header;

  assign header[`DGN_REACQ_HDR_CHANNEL]     = s_request_channel;
  assign header[`DGN_REACQ_HDR_GENERATION]  = s_request_generation;
  assign header[`DGN_REACQ_HDR_PILOT_INDEX] = s_request_pilot_index;
  assign header[15:13]                      = 3'd0;
  assign header[`DGN_REACQ_HDR_PERIOD]      = s_request_period;

  always @(*) begin
    case (word_reg)
      WORD_HEADER: m_reacq_data = header;
      WORD_RATE: m_reacq_data = s_request_carrier_rate;
      WORD_POSITION: m_reacq_data = {{(`DGN_WORD_W - `DGN_POSITION_W) {1'b0}}, s_request_position};
      WORD_DATA: m_reacq_data = {{(`DGN_WORD_W - 2 * `DGN_LFSR_W) {1'b0}}, s_request_data_states};
      default: m_reacq_data = {{(`DGN_WORD_W - 2 * `DGN_LFSR_W) {1'b0}}, s_request_pilot_states};
    endcase
  end

  // the header goes out only in a clock where ready is high, and the wide
  // request is released with the last word
  assign m_reacq_valid   = s_request_valid && ((word_reg != WORD_HEADER) || m_reacq_ready);
  assign m_reacq_last    = (word_reg == WORD_LAST);
  assign s_request_ready = transfer && m_reacq_last;

endmodule
