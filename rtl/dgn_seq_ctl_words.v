`include "dgn_defs.vh"

module dgn_seq_ctl_words #(
    parameter LANES = `DGN_LANES
) (
    input wire clk,
    input wire rst_n,

    input  wire [             LANES-1:0] s_op_valid,
    output wire [             LANES-1:0] s_op_ready,
    input  wire [    `DGN_LANE_OP_W-1:0] s_op_op,
    input  wire [       `DGN_SLOT_W-1:0] s_op_channel,
    input  wire [        `DGN_GEN_W-1:0] s_op_generation,
    input  wire [       `DGN_RATE_W-1:0] s_op_carrier_rate,
    input  wire [       `DGN_RATE_W-1:0] s_op_code_rate,
    input  wire [      `DGN_PHASE_W-1:0] s_op_code_phase,
    input  wire [     2*`DGN_LFSR_W-1:0] s_op_data_states,
    input  wire [     2*`DGN_LFSR_W-1:0] s_op_pilot_states,
    input  wire [2*`DGN_SEC_INDEX_W-1:0] s_op_secondary,
    input  wire [                  31:0] s_op_arm_time,
    input  wire [    `DGN_SPACING_W-1:0] s_op_spacing,
    input  wire                          s_op_half_dump,
    input  wire [                   1:0] s_op_secondary_mask,
    input  wire [ `DGN_PERIOD_LOW_W-1:0] s_op_period,

    output wire [      LANES-1:0] m_ctl_valid,
    input  wire [      LANES-1:0] m_ctl_ready,
    output reg  [`DGN_WORD_W-1:0] m_ctl_data,
    output wire                   m_ctl_last
);

  localparam WORD_W = `DGN_WORD_W;
  localparam INDEX_W = 3;
  localparam integer ARM_WORDS = `DGN_CTL_ARM_WORDS - 1;
  localparam integer RATE_WORDS = `DGN_CTL_RATE_WORDS - 1;
  localparam integer SECONDARY_WORDS = `DGN_CTL_SECONDARY_WORDS - 1;
  localparam [INDEX_W-1:0] ARM_LAST = ARM_WORDS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] RATE_LAST = RATE_WORDS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] SECONDARY_LAST = SECONDARY_WORDS[INDEX_W-1:0];

  localparam STATE_IDLE = 2'd0;
  localparam STATE_SEND = 2'd1;
  localparam STATE_WAIT = 2'd2;

  reg [        1:0] state_reg;
  reg [INDEX_W-1:0] word_reg;

  // operation length in words
  reg [INDEX_W-1:0] last_word;

  always @* begin
    case (s_op_op)
      `DGN_LANE_OP_ARM:       last_word = ARM_LAST;
      `DGN_LANE_OP_RATE:      last_word = RATE_LAST;
      `DGN_LANE_OP_SECONDARY: last_word = SECONDARY_LAST;
      default:                last_word = {INDEX_W{1'b0}};
    endcase
  end

  // words of the held operation
  reg [WORD_W-1:0] header;

  // spacing and period share header bits, no operation carries both
  always @* begin
    header = {WORD_W{1'b0}};
    if ((s_op_op == `DGN_LANE_OP_RATE) || (s_op_op == `DGN_LANE_OP_SECONDARY)) begin
      header[`DGN_CTL_PERIOD] = s_op_period;
    end else begin
      header[`DGN_CTL_SPACING] = s_op_spacing;
    end
    header[`DGN_CTL_OP] = s_op_op;
    header[`DGN_CTL_SLOT] = s_op_channel;
    header[`DGN_CTL_GENERATION] = s_op_generation;
    header[`DGN_CTL_HALF_DUMP] = s_op_half_dump;
    header[`DGN_CTL_SECONDARY_MASK] = s_op_secondary_mask;
  end

  wire [WORD_W-1:0] secondary_word = {{(WORD_W - 2 * `DGN_SEC_INDEX_W) {1'b0}}, s_op_secondary};

  always @* begin
    case (word_reg)
      3'd0: m_ctl_data = header;
      3'd1: m_ctl_data = (s_op_op == `DGN_LANE_OP_SECONDARY) ? secondary_word : s_op_carrier_rate;
      3'd2: m_ctl_data = s_op_code_rate;
      3'd3: m_ctl_data = s_op_code_phase;
      3'd4: m_ctl_data = {{(WORD_W - 2 * `DGN_LFSR_W) {1'b0}}, s_op_data_states};
      3'd5: m_ctl_data = {{(WORD_W - 2 * `DGN_LFSR_W) {1'b0}}, s_op_pilot_states};
      3'd6: m_ctl_data = secondary_word;
      default: m_ctl_data = s_op_arm_time;
    endcase
  end

  // the header goes out only while the lane is ready, the rest one word a clock
  wire lane_ready = |(s_op_valid & m_ctl_ready);

  assign m_ctl_valid = (state_reg == STATE_SEND) ? s_op_valid :
      ((state_reg == STATE_IDLE) ? (s_op_valid & m_ctl_ready) : {LANES{1'b0}});
  assign m_ctl_last = (word_reg == last_word);

  wire word_taken = |(m_ctl_valid & m_ctl_ready);

  // the lane raises ready again in the clock it finishes the operation, which is when the
  // sequencer takes the operation as answered
  assign s_op_ready = (state_reg == STATE_WAIT) ? (s_op_valid & m_ctl_ready) : {LANES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      word_reg  <= {INDEX_W{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE, STATE_SEND: begin
          if (word_taken) begin
            if (m_ctl_last) begin
              state_reg <= STATE_WAIT;
              word_reg  <= {INDEX_W{1'b0}};
            end else begin
              state_reg <= STATE_SEND;
              word_reg  <= word_reg + 1'b1;
            end
          end
        end
        STATE_WAIT: if (lane_ready) state_reg <= STATE_IDLE;
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

endmodule
