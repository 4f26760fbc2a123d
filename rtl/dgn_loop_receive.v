`include "dgn_defs.vh"

module dgn_loop_receive (
    input wire clk,
    input wire rst_n,

    input  wire                   s_job_valid,
    output wire                   s_job_ready,
    input  wire [`DGN_WORD_W-1:0] s_job_data,
    input  wire                   s_job_last,

    output wire                            busy,
    output wire                            job_valid,
    input  wire                            job_done,
    output wire [     `DGN_JOB_TYPE_W-1:0] job_type,
    output wire [      `DGN_CHANNEL_W-1:0] job_channel,
    output wire [          `DGN_GEN_W-1:0] job_generation,
    output wire [    `DGN_JOB_FLAGS_W-1:0] job_flags,
    output wire [   `DGN_PERIOD_LOW_W-1:0] job_period,
    output wire [`DGN_COHERENT_SUMS_W-1:0] job_sums,
    output wire [    `DGN_HALF_SUMS_W-1:0] job_half_sums,
    output wire [         `DGN_RATE_W-1:0] job_init_carrier,
    output wire [         `DGN_RATE_W-1:0] job_init_code
);

  localparam WORD_W = `DGN_WORD_W;
  localparam WORDS = `DGN_JOB_FLL_WORDS - 1;
  localparam INDEX_W = 4;

  reg [WORD_W-1:0] header_reg;
  reg [WORD_W-1:0] word_reg[0:WORDS-1];
  reg [INDEX_W-1:0] index_reg;
  reg receiving_reg;
  reg full_reg;
  reg ready_reg;

  wire take = s_job_valid && ready_reg;
  wire take_header = take && !receiving_reg;
  wire take_last = take && s_job_last;
  wire full_next = (full_reg && !job_done) || take_last;

  always @(posedge clk) begin
    if (take_header) header_reg <= s_job_data;
    if (take && receiving_reg) word_reg[index_reg] <= s_job_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg     <= {INDEX_W{1'b0}};
      receiving_reg <= 1'b0;
      full_reg      <= 1'b0;
      ready_reg     <= 1'b0;
    end else begin
      if (take_last) begin
        index_reg     <= {INDEX_W{1'b0}};
        receiving_reg <= 1'b0;
      end else if (take) begin
        index_reg     <= receiving_reg ? index_reg + 1'b1 : {INDEX_W{1'b0}};
        receiving_reg <= 1'b1;
      end
      full_reg  <= full_next;
      ready_reg <= !full_next;
    end
  end

  genvar k;
  generate
    for (k = 0; k < `DGN_SUMS; k = k + 1) begin : g_sums
      assign job_sums[k*`DGN_COHERENT_W+:`DGN_COHERENT_W] = word_reg[k];
    end
    for (k = 0; k < 4; k = k + 1) begin : g_half
      assign job_half_sums[k*`DGN_COHERENT_W+:`DGN_COHERENT_W] = word_reg[`DGN_SUMS+k];
    end
  endgenerate

  assign s_job_ready      = ready_reg;
  assign busy             = receiving_reg || full_reg;
  assign job_valid        = full_reg;
  assign job_type         = header_reg[`DGN_JOB_HDR_TYPE];
  assign job_channel      = header_reg[`DGN_JOB_HDR_CHANNEL];
  assign job_generation   = header_reg[`DGN_JOB_HDR_GENERATION];
  assign job_flags        = header_reg[`DGN_JOB_HDR_FLAGS];
  assign job_period       = header_reg[`DGN_JOB_HDR_PERIOD];
  assign job_init_carrier = word_reg[0];
  assign job_init_code    = word_reg[1];

endmodule
