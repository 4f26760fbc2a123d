`include "dgn_defs.vh"

module dgn_seq_job_words (
    input wire clk,
    input wire rst_n,

    input  wire                            s_job_valid,
    output wire                            s_job_ready,
    input  wire [     `DGN_JOB_TYPE_W-1:0] s_job_type,
    input  wire [      `DGN_CHANNEL_W-1:0] s_job_channel,
    input  wire [          `DGN_GEN_W-1:0] s_job_generation,
    input  wire [    `DGN_JOB_FLAGS_W-1:0] s_job_flags,
    input  wire [   `DGN_PERIOD_LOW_W-1:0] s_job_period,
    input  wire [`DGN_COHERENT_SUMS_W-1:0] s_job_sums,
    input  wire [    `DGN_HALF_SUMS_W-1:0] s_job_half_sums,
    input  wire [         `DGN_RATE_W-1:0] s_job_init_carrier,
    input  wire [         `DGN_RATE_W-1:0] s_job_init_code,

    input wire                      result_fire,
    input wire [`DGN_CHANNEL_W-1:0] result_channel,

    output wire                   m_job_valid,
    input  wire                   m_job_ready,
    output reg  [`DGN_WORD_W-1:0] m_job_data,
    output wire                   m_job_last
);

  localparam WORD_W = `DGN_WORD_W;
  localparam SUM_W = `DGN_COHERENT_W;
  localparam INDEX_W = 5;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] IDLE = 2'd0;
  localparam [STATE_W-1:0] SEND = 2'd1;
  localparam [STATE_W-1:0] RUN = 2'd2;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [INDEX_W-1:0] index_reg;
  reg [INDEX_W-1:0] index_next;

  // words of the held job
  wire is_sums = (s_job_type == `DGN_JOB_TRACK) || (s_job_type == `DGN_JOB_COSTAS);
  wire is_fll = s_job_type == `DGN_JOB_FLL;
  wire is_init = s_job_type == `DGN_JOB_INIT;
  wire gives_result = is_sums || is_fll;
  wire [INDEX_W-1:0] words = is_fll ? `DGN_JOB_FLL_WORDS :
      is_sums ? `DGN_JOB_SUM_WORDS : is_init ? `DGN_JOB_INIT_WORDS : 5'd1;
  wire last = index_reg == words - 1'b1;

  wire [WORD_W-1:0] header;
  assign header[`DGN_JOB_HDR_TYPE]       = s_job_type;
  assign header[`DGN_JOB_HDR_CHANNEL]    = s_job_channel;
  assign header[`DGN_JOB_HDR_GENERATION] = s_job_generation;
  assign header[`DGN_JOB_HDR_FLAGS]      = s_job_flags;
  assign header[`DGN_JOB_HDR_PERIOD]     = s_job_period;

  integer k;
  wire [31:0] index_wide = {{(32 - INDEX_W) {1'b0}}, index_reg};

  always @(*) begin
    m_job_data = header;
    for (k = 0; k < `DGN_SUMS; k = k + 1) begin
      if (index_wide == k + 1) m_job_data = s_job_sums[k*SUM_W+:SUM_W];
    end
    for (k = 0; k < 4; k = k + 1) begin
      if (index_wide == k + 1 + `DGN_SUMS) m_job_data = s_job_half_sums[k*SUM_W+:SUM_W];
    end
    if (is_init && index_reg == 5'd1) m_job_data = s_job_init_carrier;
    if (is_init && index_reg == 5'd2) m_job_data = s_job_init_code;
  end

  // The held job is released once the loop processor has finished with it, because the
  // sequencer reads the interval's transition from the held job when the result comes back.
  wire header_go = (state_reg == IDLE) && s_job_valid && m_job_ready;
  wire word_go = (state_reg == SEND) && m_job_ready;
  wire sent = (header_go || word_go) && last;
  wire result_match = result_fire && (result_channel == s_job_channel);
  reg  release_now;

  always @(*) begin
    state_next  = state_reg;
    index_next  = index_reg;
    release_now = 1'b0;
    if (header_go || word_go) index_next = index_reg + 1'b1;
    case (state_reg)
      IDLE: if (header_go) state_next = SEND;
      SEND: ;
      RUN: begin
        if (result_match) begin
          release_now = 1'b1;
          state_next  = IDLE;
        end
      end
      default: state_next = IDLE;
    endcase
    if (sent) begin
      index_next = {INDEX_W{1'b0}};
      if (gives_result) begin
        state_next = RUN;
      end else begin
        release_now = 1'b1;
        state_next  = IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= IDLE;
      index_reg <= {INDEX_W{1'b0}};
    end else begin
      state_reg <= state_next;
      index_reg <= index_next;
    end
  end

  assign m_job_valid = header_go || (state_reg == SEND);
  assign m_job_last  = last;
  assign s_job_ready = release_now;

endmodule
