`include "dgn_defs.vh"

module dgn_seq_reacq #(
    parameter CHANNELS = `DGN_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input wire                           s_dump_valid,
    input wire [     `DGN_CHANNEL_W-1:0] s_dump_channel,
    input wire [        `DGN_DATA_W-1:0] s_dump_epoch,
    input wire [   `DGN_SEC_INDEX_W-1:0] s_dump_pilot_index,
    input wire [CHANNELS*`DGN_GEN_W-1:0] generation,

    input wire                      s_clear_valid,
    input wire [`DGN_CHANNEL_W-1:0] s_clear_channel,

    output wire                        m_ram_request,
    output wire [`DGN_CHANNEL_W+5-1:0] m_ram_row,
    input  wire                        m_ram_grant,
    input  wire [     `DGN_DATA_W-1:0] ram_rdata,

    output wire                         m_reacq_valid,
    input  wire                         m_reacq_ready,
    output wire [   `DGN_CHANNEL_W-1:0] m_reacq_channel,
    output wire [       `DGN_GEN_W-1:0] m_reacq_generation,
    output wire [      `DGN_RATE_W-1:0] m_reacq_carrier_rate,
    output wire [  `DGN_POSITION_W-1:0] m_reacq_position,
    output wire [`DGN_PERIOD_LOW_W-1:0] m_reacq_period,
    output wire [ `DGN_SEC_INDEX_W-1:0] m_reacq_pilot_index,
    output wire [    2*`DGN_LFSR_W-1:0] m_reacq_data_states,
    output wire [    2*`DGN_LFSR_W-1:0] m_reacq_pilot_states
);

  localparam NOTE_W = `DGN_GEN_W + `DGN_DATA_W + `DGN_SEC_INDEX_W;

  // staging rows read for a request
  localparam [4:0] WORD_PENDING_CARRIER = 5'd19;
  localparam [6:0] WORD_INIT_DATA_OFFSET = `DGN_CH_INIT_DATA;
  localparam [4:0] WORD_INIT_DATA = {1'b0, WORD_INIT_DATA_OFFSET[5:2]};
  localparam [6:0] WORD_INIT_PILOT_OFFSET = `DGN_CH_INIT_PILOT;
  localparam [4:0] WORD_INIT_PILOT = {1'b0, WORD_INIT_PILOT_OFFSET[5:2]};
  localparam [1:0] LAST_STEP = 2'd2;
  localparam LAST_CHANNEL = CHANNELS - 1;

  // lowest set bit of a channel mask
  function [`DGN_CHANNEL_W-1:0] first_channel;
    input [CHANNELS-1:0] mask;
    integer index;
    begin
      first_channel = {`DGN_CHANNEL_W{1'b0}};
      for (index = CHANNELS - 1; index >= 0; index = index - 1) begin
        if (mask[index]) first_channel = index[`DGN_CHANNEL_W-1:0];
      end
    end
  endfunction

  // per channel: first dump of Reacquire seen, and its request not yet formed
  reg [CHANNELS-1:0] seen_reg;
  reg [CHANNELS-1:0] queued_reg;

  // note memory write, one clock behind the dump
  reg note_write_reg;
  reg [`DGN_CHANNEL_W-1:0] note_channel_reg;
  reg [NOTE_W-1:0] note_data_reg;
  wire note_take = s_dump_valid && !seen_reg[s_dump_channel];
  wire [`DGN_GEN_W-1:0] dump_generation = generation[s_dump_channel*`DGN_GEN_W+:`DGN_GEN_W];

  // request former
  reg busy_reg;
  reg valid_reg;
  reg note_read_reg;
  reg [1:0] step_reg;
  reg reads_done_reg;
  reg capture_reg;
  reg [1:0] capture_step_reg;
  reg [`DGN_CHANNEL_W-1:0] channel_reg;
  reg [`DGN_RATE_W-1:0] carrier_reg;
  reg [2*`DGN_LFSR_W-1:0] data_reg;
  reg [2*`DGN_LFSR_W-1:0] pilot_reg;

  // rotation from the channel after the one served last
  reg [`DGN_CHANNEL_W-1:0] served_reg;
  wire [CHANNELS-1:0] above_served = ({CHANNELS{1'b1}} << served_reg) << 1;
  wire [CHANNELS-1:0] queued_after = queued_reg & above_served;
  wire [`DGN_CHANNEL_W-1:0] pick_channel = (queued_after != {CHANNELS{1'b0}}) ? first_channel(
      queued_after
  ) : first_channel(
      queued_reg
  );

  // a note is read one clock after its write has landed
  wire pick = !busy_reg && !valid_reg && !note_write_reg && (queued_reg != {CHANNELS{1'b0}});
  wire grant = m_ram_request && m_ram_grant;
  wire formed = capture_reg && (capture_step_reg == LAST_STEP);

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= {CHANNELS{1'b0}};
      queued_reg <= {CHANNELS{1'b0}};
      served_reg <= LAST_CHANNEL[`DGN_CHANNEL_W-1:0];
      note_write_reg <= 1'b0;
      busy_reg <= 1'b0;
      valid_reg <= 1'b0;
      note_read_reg <= 1'b0;
      step_reg <= 2'd0;
      reads_done_reg <= 1'b0;
      capture_reg <= 1'b0;
      capture_step_reg <= 2'd0;
    end else begin
      // a new note wins over a clear in its clock, because it carries the new generation
      if (s_clear_valid) begin
        seen_reg[s_clear_channel]   <= 1'b0;
        queued_reg[s_clear_channel] <= 1'b0;
      end
      if (pick) begin
        queued_reg[pick_channel] <= 1'b0;
        served_reg <= pick_channel;
      end
      if (note_take) begin
        seen_reg[s_dump_channel]   <= 1'b1;
        queued_reg[s_dump_channel] <= 1'b1;
      end
      note_write_reg <= note_take;

      // staging reads: latest carrier rate, then the two INIT LFSR rows
      note_read_reg <= pick;
      capture_reg <= grant;
      capture_step_reg <= step_reg;
      if (pick) begin
        busy_reg <= 1'b1;
        step_reg <= 2'd0;
        reads_done_reg <= 1'b0;
      end else if (grant) begin
        step_reg <= step_reg + 1'b1;
        if (step_reg == LAST_STEP) reads_done_reg <= 1'b1;
      end
      if (formed) begin
        busy_reg  <= 1'b0;
        valid_reg <= 1'b1;
      end else if (m_reacq_ready) begin
        valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    note_channel_reg <= s_dump_channel;
    note_data_reg <= {dump_generation, s_dump_pilot_index, s_dump_epoch};
    if (pick) channel_reg <= pick_channel;
    if (capture_reg) begin
      case (capture_step_reg)
        2'd0: carrier_reg <= ram_rdata;
        2'd1: data_reg <= {ram_rdata[16+:`DGN_LFSR_W], ram_rdata[0+:`DGN_LFSR_W]};
        default: pilot_reg <= {ram_rdata[16+:`DGN_LFSR_W], ram_rdata[0+:`DGN_LFSR_W]};
      endcase
    end
  end

  reg [4:0] read_word;

  always @(*) begin
    case (step_reg)
      2'd0: read_word = WORD_PENDING_CARRIER;
      2'd1: read_word = WORD_INIT_DATA;
      default: read_word = WORD_INIT_PILOT;
    endcase
  end

  assign m_ram_request = busy_reg && !reads_done_reg;
  assign m_ram_row = {channel_reg, read_word};

  // the note is read once per request, so the payload is taken from the memory output
  wire [NOTE_W-1:0] note;

  dgn_ram_1r1w #(
      .DEPTH (CHANNELS),
      .WIDTH (NOTE_W),
      .ADDR_W(`DGN_CHANNEL_W),
      .MACROS(1)
  ) u_notes (
      .clk    (clk),
      .rd_en  (note_read_reg),
      .rd_addr(channel_reg),
      .rd_data(note),
      .wr_en  (note_write_reg),
      .wr_addr(note_channel_reg),
      .wr_data(note_data_reg),
      .wr_mask({NOTE_W{1'b1}})
  );

  assign m_reacq_valid = valid_reg;
  assign m_reacq_channel = channel_reg;
  assign m_reacq_generation = note[`DGN_DATA_W+`DGN_SEC_INDEX_W+:`DGN_GEN_W];
  assign m_reacq_carrier_rate = carrier_reg;
  assign m_reacq_position = note[0+:`DGN_POSITION_W];
  assign m_reacq_period = note[`DGN_POSITION_W+:`DGN_PERIOD_LOW_W];
  assign m_reacq_pilot_index = note[`DGN_DATA_W+:`DGN_SEC_INDEX_W];
  assign m_reacq_data_states = data_reg;
  assign m_reacq_pilot_states = pilot_reg;

endmodule
