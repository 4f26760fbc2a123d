`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_phase_checker #(
    parameter int CHANNELS = `DGN_LANE_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    input logic [`DGN_CHIP_W-1:0] last_chip,
    input logic                   read_busy,
    input logic [`DGN_SLOT_W-1:0] read_channel,
    input logic [   CHANNELS-1:0] enable,
    input logic [   CHANNELS-1:0] started,

    input logic                   pipe_wr_en,
    input logic [`DGN_SLOT_W-1:0] pipe_wr_channel,
    // whole rows come in, only the phase and rate fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ `DGN_ROW_W-1:0] pipe_wr_data,
    input logic [ `DGN_ROW_W-1:0] pipe_wr_mask,
    input logic                   command_wr_en,
    input logic [`DGN_SLOT_W-1:0] command_wr_channel,
    input logic [ `DGN_ROW_W-1:0] command_wr_data,
    input logic [ `DGN_ROW_W-1:0] command_wr_mask
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int PHASE_W = `DGN_PHASE_W;
  localparam int RATE_W = `DGN_RATE_W;
  localparam int CHIP_W = `DGN_CHIP_W;
  localparam int ROW_W = `DGN_ROW_W;
  localparam logic [ROW_W-1:0] ONES = '1;
  localparam logic [ROW_W-1:0] MASK_RATES =
      (ONES >> (ROW_W - (`DGN_ROW_RATES_END - `DGN_ROW_RUNNING_END))) << `DGN_ROW_RUNNING_END;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // shadow of every channel's phases and rates, taken from the writes into its row
  logic [PHASE_W-1:0] phase_q[CHANNELS];
  logic [PHASE_W-1:0] fraction_q[CHANNELS];
  logic [CHIP_W-1:0] chip_q[CHANNELS];
  logic [RATE_W-1:0] carrier_q[CHANNELS];
  logic [RATE_W-1:0] code_q[CHANNELS];
  logic [RATE_W-1:0] pending_carrier_q[CHANNELS];
  logic [RATE_W-1:0] pending_code_q[CHANNELS];
  logic [CHANNELS-1:0] phase_known_q;
  logic [CHANNELS-1:0] rate_known_q;
  logic [CHANNELS-1:0] pending_known_q;

  // pending rates as the sample in flight read them
  logic read1_q;
  logic read2_q;
  logic [RATE_W-1:0] read1_carrier_q;
  logic [RATE_W-1:0] read1_code_q;
  logic [RATE_W-1:0] read2_carrier_q;
  logic [RATE_W-1:0] read2_code_q;

  wire running = read_busy && (read_channel < CHANNELS) && enable[read_channel] &&
      started[read_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_known_q   <= '0;
      rate_known_q    <= '0;
      pending_known_q <= '0;
      read1_q         <= 1'b0;
      read2_q         <= 1'b0;
    end else begin
      read1_q <= running && pending_known_q[read_channel];
      read2_q <= read1_q;

      if (command_wr_en && (command_wr_channel < CHANNELS)) begin
        if (command_wr_mask[`DGN_ROW_PHASE]) begin
          phase_q[command_wr_channel]       <= command_wr_data[`DGN_ROW_PHASE+:PHASE_W];
          fraction_q[command_wr_channel]    <= command_wr_data[`DGN_ROW_FRACTION+:PHASE_W];
          chip_q[command_wr_channel]        <= command_wr_data[`DGN_ROW_CHIP+:CHIP_W];
          phase_known_q[command_wr_channel] <= 1'b1;
        end
        if (command_wr_mask[`DGN_ROW_CARRIER_RATE]) begin
          carrier_q[command_wr_channel]    <= command_wr_data[`DGN_ROW_CARRIER_RATE+:RATE_W];
          code_q[command_wr_channel]       <= command_wr_data[`DGN_ROW_CODE_RATE+:RATE_W];
          rate_known_q[command_wr_channel] <= 1'b1;
        end
        if (command_wr_mask[`DGN_ROW_PENDING_CARRIER]) begin
          pending_carrier_q[command_wr_channel] <=
              command_wr_data[`DGN_ROW_PENDING_CARRIER+:RATE_W];
          pending_code_q[command_wr_channel] <= command_wr_data[`DGN_ROW_PENDING_CODE+:RATE_W];
          pending_known_q[command_wr_channel] <= 1'b1;
        end
      end

      if (pipe_wr_en && (pipe_wr_channel < CHANNELS)) begin
        phase_q[pipe_wr_channel]    <= pipe_wr_data[`DGN_ROW_PHASE+:PHASE_W];
        fraction_q[pipe_wr_channel] <= pipe_wr_data[`DGN_ROW_FRACTION+:PHASE_W];
        chip_q[pipe_wr_channel]     <= pipe_wr_data[`DGN_ROW_CHIP+:CHIP_W];
        if ((pipe_wr_mask & MASK_RATES) != '0) begin
          carrier_q[pipe_wr_channel] <= pipe_wr_data[`DGN_ROW_CARRIER_RATE+:RATE_W];
          code_q[pipe_wr_channel]    <= pipe_wr_data[`DGN_ROW_CODE_RATE+:RATE_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    read1_carrier_q <= pending_carrier_q[read_channel];
    read1_code_q    <= pending_code_q[read_channel];
    read2_carrier_q <= read1_carrier_q;
    read2_code_q    <= read1_code_q;
  end

  // the sample written back, as the shadow predicts it
  wire [PHASE_W-1:0] phase_before = phase_q[pipe_wr_channel];
  wire [PHASE_W-1:0] fraction_before = fraction_q[pipe_wr_channel];
  wire [CHIP_W-1:0] chip_before = chip_q[pipe_wr_channel];
  wire [PHASE_W:0] fraction_sum = {1'b0, fraction_before} + {1'b0, code_q[pipe_wr_channel]};
  wire epoch = fraction_sum[PHASE_W] && (chip_before == last_chip);
  wire [ CHIP_W-1:0] chip_expected = !fraction_sum[PHASE_W] ? chip_before :
      (epoch ? '0 : chip_before + 1'b1);
  wire               known = pipe_wr_en && (pipe_wr_channel < CHANNELS) &&
      phase_known_q[pipe_wr_channel] && rate_known_q[pipe_wr_channel];
  wire rates_written = (pipe_wr_mask & MASK_RATES) != '0;

  // every sample adds exactly the active rates, so neither a rate write nor a
  // commit steps the phases
  a_carrier_continuous :
  assert property (known |->
      pipe_wr_data[`DGN_ROW_PHASE+:PHASE_W] == phase_before + carrier_q[pipe_wr_channel])
  else $error("dgn_lane_phase: carrier phase not the previous phase plus the rate");

  a_code_continuous :
  assert property (known |->
      (pipe_wr_data[`DGN_ROW_FRACTION+:PHASE_W] == fraction_sum[PHASE_W-1:0]) &&
      (pipe_wr_data[`DGN_ROW_CHIP+:CHIP_W] == chip_expected))
  else $error("dgn_lane_phase: code phase not the previous phase plus the rate");

  // pending rates become active exactly at the epoch, as read with the sample
  a_commit_at_epoch :
  assert property (known |-> rates_written == epoch)
  else $error("dgn_lane_phase: rates committed away from the epoch");

  a_commit_pending :
  assert property (known && epoch && read2_q |->
      (pipe_wr_data[`DGN_ROW_CARRIER_RATE+:RATE_W] == read2_carrier_q) &&
      (pipe_wr_data[`DGN_ROW_CODE_RATE+:RATE_W] == read2_code_q))
  else $error("dgn_lane_phase: committed rates differ from the pending rates");

  c_commit :
  cover property (known && epoch && read2_q);

endmodule

bind dgn_lane dgn_lane_phase_checker #(
    .CHANNELS(CHANNELS)
) u_lane_phase_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .last_chip         (last_chip_reg),
    .read_busy         (read_busy),
    .read_channel      (read_channel),
    .enable            (enable_reg),
    .started           (started_reg),
    .pipe_wr_en        (pipe_wr_en),
    .pipe_wr_channel   (s2_channel),
    .pipe_wr_data      (pipe_wr_data),
    .pipe_wr_mask      (pipe_wr_mask),
    .command_wr_en     (command_wr_en),
    .command_wr_channel(command_wr_channel),
    .command_wr_data   (command_wr_data),
    .command_wr_mask   (command_wr_mask)
);
