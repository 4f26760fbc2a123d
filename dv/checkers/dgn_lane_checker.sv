`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_checker #(
    parameter int CHANNELS = `DGN_LANE_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_frame_valid,
    input logic                   frame_tic,
    input logic [            3:0] age,
    input logic                   read_busy,
    input logic [`DGN_SLOT_W-1:0] read_channel,
    input logic [   CHANNELS-1:0] enable,
    input logic [   CHANNELS-1:0] started,
    input logic [   CHANNELS-1:0] epoch_ahead,
    input logic [   CHANNELS-1:0] tic_active,
    input logic [   CHANNELS-1:0] take_data,
    input logic [   CHANNELS-1:0] take_pilot,

    input logic [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input logic [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,

    input logic                   ram_rd_en,
    input logic [`DGN_SLOT_W-1:0] ram_rd_addr,
    // whole rows come in, only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ `DGN_ROW_W-1:0] rd_data,
    input logic                   ram_wr_en,
    input logic [`DGN_SLOT_W-1:0] ram_wr_addr,
    input logic [ `DGN_ROW_W-1:0] ram_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ `DGN_ROW_W-1:0] ram_wr_mask,

    input logic                         pipe_wr_en,
    input logic                         s2_epoch,
    input logic                         s1_take_data,
    input logic                         s1_take_pilot,
    input logic                         s1_valid,
    input logic [      `DGN_SLOT_W-1:0] s1_channel,
    input logic [         CHANNELS-1:0] dump_pending,
    input logic                         dump_clear,
    input logic [      `DGN_SLOT_W-1:0] dump_clear_channel,
    input logic                         s2_dump,
    input logic                         s2_overrun,
    input logic [      `DGN_SLOT_W-1:0] s2_channel,
    input logic                         bank_rd_en,
    input logic                         bank_wr_en,
    input logic                         command_wr_en,
    input logic [      `DGN_SLOT_W-1:0] command_wr_channel,
    input logic [       `DGN_ROW_W-1:0] command_wr_mask,
    input logic                         secondary_valid,
    input logic [      `DGN_SLOT_W-1:0] secondary_channel,
    input logic [                  1:0] secondary_mask,
    input logic                         generation_valid,
    input logic                         finish_valid,
    input logic [      `DGN_SLOT_W-1:0] finish_channel,
    input logic                         read_epoch,
    input logic                         s1_enable,
    input logic [`DGN_PERIOD_LOW_W-1:0] frame_period,
    input logic [`DGN_PERIOD_LOW_W-1:0] command_epoch,
    input logic                         command_event_valid,
    input logic [`DGN_LANE_EVENT_W-1:0] command_event_type,
    input logic                         late_event,

    input logic                         s_ctl_valid,
    input logic                         s_ctl_ready,
    input logic [      `DGN_WORD_W-1:0] s_ctl_data,
    input logic                         s_ctl_last,
    input logic                         ctl_held,
    input logic                         ctl_done,
    input logic                         ctl_disable,
    input logic                         land_rate,
    input logic [   `DGN_LANE_OP_W-1:0] ctl_op,
    input logic [`DGN_PERIOD_LOW_W-1:0] ctl_period,
    input logic                         s_rate_valid,
    input logic                         s_rate_ready,
    input logic [      `DGN_SLOT_W-1:0] s_rate_channel,
    input logic [       `DGN_GEN_W-1:0] s_rate_generation,
    input logic [    2*`DGN_RATE_W-1:0] s_rate_rates,
    input logic [`DGN_PERIOD_LOW_W-1:0] s_rate_period,

    input logic                         m_dump_valid,
    input logic                         m_dump_ready,
    input logic [ `DGN_DUMP_SUMS_W-1:0] m_dump_sums,
    input logic [      `DGN_SLOT_W-1:0] m_dump_channel,
    input logic [       `DGN_GEN_W-1:0] m_dump_generation,
    input logic [  `DGN_POSITION_W-1:0] m_dump_position,
    input logic                         m_tic_valid,
    input logic                         m_tic_ready,
    input logic [      `DGN_SLOT_W-1:0] m_tic_channel,
    input logic                         m_tic_active,
    input logic [     `DGN_PHASE_W-1:0] m_tic_fraction,
    input logic                         m_event_valid,
    input logic                         m_event_ready,
    input logic [`DGN_LANE_EVENT_W-1:0] m_event_type,
    input logic [      `DGN_SLOT_W-1:0] m_event_channel,
    input logic [       `DGN_GEN_W-1:0] m_event_generation
);

  localparam int ROW_W = `DGN_ROW_W;
  localparam int RATE_W = `DGN_RATE_W;
  localparam int INDEX_W = `DGN_SEC_INDEX_W;
  localparam logic [ROW_W-1:0] ONES = '1;
  localparam logic [ROW_W-1:0] MASK_RUNNING = ONES >> (ROW_W - `DGN_ROW_RUNNING_END);
  localparam logic [ROW_W-1:0] MASK_RATES =
      (ONES >> (ROW_W - (`DGN_ROW_RATES_END - `DGN_ROW_RUNNING_END))) << `DGN_ROW_RUNNING_END;
  localparam logic [ROW_W-1:0] MASK_TIC =
      (ONES >> (ROW_W - (`DGN_ROW_TIC_END - `DGN_ROW_CONFIG_END))) << `DGN_ROW_CONFIG_END;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // take flags of the sample being written back
  logic s2_take_data;
  logic s2_take_pilot;

  always_ff @(posedge clk) begin
    s2_take_data  <= s1_take_data;
    s2_take_pilot <= s1_take_pilot;
  end

  // the dump-pending flag has one setter and one clearer, never on one channel in one clock
  a_pending_set_or_clear :
  assert property (!(s2_dump && dump_clear && (dump_clear_channel == s2_channel)));

  a_clear_only_pending :
  assert property (dump_clear |-> dump_pending[dump_clear_channel]);

  a_dump_only_clear :
  assert property (s2_dump |-> !dump_pending[s2_channel] && !s2_overrun);

  // a bank read never meets the bank written in the same clock
  a_bank_read_apart :
  assert property (dump_clear |-> !(s1_valid && (s1_channel == dump_clear_channel)));

  a_bank_write_from_pipeline :
  assert property (bank_wr_en |-> s2_dump);

  a_bank_read_from_clear :
  assert property (bank_rd_en |-> $past(dump_clear));

  // memory ports
  a_one_row_per_clock :
  assert property (ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr);

  a_one_writer_per_clock :
  assert property (!(command_wr_en && pipe_wr_en));

  // a command landing between an epoch read and its write-back is checked against that epoch
  logic s1_epoch_read;

  always_ff @(posedge clk) s1_epoch_read <= read_epoch;

  wire landing_after_epoch = command_wr_en && s1_valid && s1_epoch_read &&
      (s1_channel == command_wr_channel);

  a_landing_sees_epoch :
  assert property (landing_after_epoch |-> command_epoch == frame_period);

  a_rate_after_epoch_late :
  assert property (landing_after_epoch && s_rate_ready && (s_rate_period != frame_period) |->
      command_event_valid && (command_event_type == `DGN_LANE_EVENT_LATE));

  a_secondary_after_epoch_late :
  assert property (landing_after_epoch && ctl_done && (ctl_op == `DGN_LANE_OP_SECONDARY) &&
      (ctl_period != frame_period) |->
      command_event_valid && (command_event_type == `DGN_LANE_EVENT_LATE));

  // STOP and ARM finish only after every enabled read of the row has been written back
  a_finish_after_write_back :
  assert property (finish_valid |-> !(s1_valid && s1_enable && (s1_channel == finish_channel)) &&
      !(pipe_wr_en && (s2_channel == finish_channel)));

  // frame spacing that the slot plan relies on
  a_frame_spacing :
  assert property (s_frame_valid |=> !s_frame_valid [* 9]);

  a_slot_zero_after_frame :
  assert property (read_busy && (age == 4'd0) |-> $past(s_frame_valid));

  // pipeline write-back comes from a read two clocks earlier
  a_write_from_read :
  assert property (pipe_wr_en |-> $past(read_busy, 2) && ($past(read_channel, 2) == ram_wr_addr));

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel++) begin : g_channel
      wire running = read_busy && (read_channel == channel) && enable[channel] && started[channel];

      // one read of every channel per frame, and an update for every running one
      a_read_per_frame :
      assert property (s_frame_valid |-> ##(channel+1) (read_busy && (read_channel == channel)));

      a_single_read :
      assert property (read_busy && (read_channel == channel) |=>
          !(read_busy && (read_channel == channel)) [* 9]);

      a_update :
      assert property (running |-> ##2 (pipe_wr_en && (ram_wr_addr == channel)));

      // the late check predicts the epoch from the previous sample
      a_epoch_prediction :
      assert property (running |-> ##2 (s2_epoch == $past(epoch_ahead[channel], 2)));

      // every running channel latches on a tic sample
      a_tic_capture :
      assert property (running && frame_tic |-> ##2
          (pipe_wr_en && (ram_wr_addr == channel) && ((ram_wr_mask & MASK_TIC) == MASK_TIC))
          ##1 tic_active[channel]);

      // a recorded index appears only through a SECONDARY operation and ends with the channel
      a_take_data_source :
      assert property (!take_data[channel] ##1 take_data[channel] |-> $past(
          secondary_valid && (secondary_channel == channel) && secondary_mask[0]
      ));

      a_take_pilot_source :
      assert property (!take_pilot[channel] ##1 take_pilot[channel] |-> $past(
          secondary_valid && (secondary_channel == channel) && secondary_mask[1]
      ));

      a_take_cleared_by_finish :
      assert property (finish_valid && (finish_channel == channel) |=>
          !take_data[channel] && !take_pilot[channel]);

      // a command never writes the running state of an enabled channel
      a_command_keeps_running :
      assert property (command_wr_en && (command_wr_channel == channel) && enable[channel] |->
          ((command_wr_mask & (MASK_RUNNING | MASK_RATES)) == '0));
    end
  endgenerate

  // rates change only at an epoch, and the nco steps by exactly the active rate
  a_rate_at_epoch :
  assert property (pipe_wr_en && ((ram_wr_mask & MASK_RATES) != '0) |-> s2_epoch);

  a_phase_step :
  assert property (pipe_wr_en |-> ram_wr_data[`DGN_ROW_PHASE+:`DGN_PHASE_W] == $past(
      rd_data[`DGN_ROW_PHASE+:`DGN_PHASE_W] + rd_data[`DGN_ROW_CARRIER_RATE+:RATE_W]
  ));

  a_fraction_step :
  assert property (pipe_wr_en |-> ram_wr_data[`DGN_ROW_FRACTION+:`DGN_PHASE_W] == $past(
      rd_data[`DGN_ROW_FRACTION+:`DGN_PHASE_W] + rd_data[`DGN_ROW_CODE_RATE+:RATE_W]
  ));

  // secondary indices move only at an epoch, where a SECONDARY correction replaces the advance
  wire [INDEX_W-1:0] written_data_index = ram_wr_data[`DGN_ROW_DATA_INDEX+:INDEX_W];
  wire [INDEX_W-1:0] written_pilot_index = ram_wr_data[`DGN_ROW_PILOT_INDEX+:INDEX_W];
  wire [`DGN_SYMBOL_W-1:0] written_symbols = ram_wr_data[`DGN_ROW_SYMBOLS+:`DGN_SYMBOL_W];

  // row fields as read for the sample being written back
  logic [INDEX_W-1:0] read_data_index;
  logic [INDEX_W-1:0] read_pilot_index;
  logic [INDEX_W-1:0] read_take_data;
  logic [INDEX_W-1:0] read_take_pilot;
  logic [`DGN_SYMBOL_W-1:0] read_symbols;

  always_ff @(posedge clk) begin
    read_data_index <= rd_data[`DGN_ROW_DATA_INDEX+:INDEX_W];
    read_pilot_index <= rd_data[`DGN_ROW_PILOT_INDEX+:INDEX_W];
    read_take_data <= rd_data[`DGN_ROW_TAKE_DATA+:INDEX_W];
    read_take_pilot <= rd_data[`DGN_ROW_TAKE_PILOT+:INDEX_W];
    read_symbols <= rd_data[`DGN_ROW_SYMBOLS+:`DGN_SYMBOL_W];
  end

  function automatic logic [INDEX_W-1:0] advanced(logic [INDEX_W-1:0] index,
                                                  logic [`DGN_SEC_LENGTH_W-1:0] length);
    return (int'(index) + 1 >= int'(length)) ? '0 : index + 1'b1;
  endfunction

  a_take_only_at_epoch :
  assert property (pipe_wr_en && (s2_take_data || s2_take_pilot) |-> s2_epoch);

  a_indices_between_epochs :
  assert property (pipe_wr_en && !s2_epoch |-> (written_data_index == read_data_index) &&
      (written_pilot_index == read_pilot_index) && (written_symbols == read_symbols));

  wire [INDEX_W-1:0] usual_data_index = advanced(read_data_index, sec_data_length);
  wire [INDEX_W-1:0] usual_pilot_index = advanced(read_pilot_index, sec_pilot_length);

  a_data_index_at_epoch :
  assert property (pipe_wr_en && s2_epoch |->
      written_data_index == (s2_take_data ? read_take_data : usual_data_index));

  a_pilot_index_at_epoch :
  assert property (pipe_wr_en && s2_epoch |->
      written_pilot_index == (s2_take_pilot ? read_take_pilot : usual_pilot_index));

  // a taken data index is never a wrap of the symbol count
  a_symbols_at_epoch :
  assert property (pipe_wr_en && s2_epoch |-> written_symbols ==
      read_symbols + ((!s2_take_data && (written_data_index == '0)) ? 1 : 0));

  // every late pulse is a LATE event
  a_late_is_event :
  assert property (late_event |-> $past(
      command_event_valid && (command_event_type == `DGN_LANE_EVENT_LATE)
  ));

  // the generation changes through HALF_DUMP or a finish, never both at once
  a_generation_one_source :
  assert property (!(generation_valid && finish_valid));

  // control words: ready holds from the header to the last word, and the operation's length
  // follows from its header
  localparam logic [ROW_W-1:0] MASK_PENDING_CARRIER = (ONES >> (ROW_W - RATE_W)) <<
      `DGN_ROW_PENDING_CARRIER;
  localparam logic [ROW_W-1:0] MASK_PENDING_CODE = (ONES >> (ROW_W - RATE_W)) <<
      `DGN_ROW_PENDING_CODE;

  int unsigned ctl_words;
  int unsigned ctl_length;
  wire ctl_take = s_ctl_valid && s_ctl_ready;

  function automatic int unsigned operation_words(logic [`DGN_LANE_OP_W-1:0] op);
    case (op)
      `DGN_LANE_OP_ARM: return `DGN_CTL_ARM_WORDS;
      `DGN_LANE_OP_RATE: return `DGN_CTL_RATE_WORDS;
      `DGN_LANE_OP_SECONDARY: return `DGN_CTL_SECONDARY_WORDS;
      default: return 1;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_words <= 0;
    end else if (ctl_take) begin
      if (ctl_words == 0) ctl_length <= operation_words(s_ctl_data[`DGN_CTL_OP]);
      ctl_words <= s_ctl_last ? 0 : ctl_words + 1;
    end
  end

  a_ctl_ready_in_operation :
  assert property (ctl_words != 0 |-> s_ctl_ready);

  a_ctl_length :
  assert property (ctl_take && s_ctl_last |-> ((ctl_words == 0) ? operation_words(
      s_ctl_data[`DGN_CTL_OP]
  ) : ctl_length) == ctl_words + 1);

  // nothing of an operation happens before its last word, and one operation is held at a time
  a_ctl_act_when_held :
  assert property ((ctl_disable || finish_valid || generation_valid || secondary_valid ||
      (command_wr_en && !land_rate)) |-> ctl_held);

  a_ctl_done_held :
  assert property (ctl_done |-> ctl_held);

  a_ctl_no_header_while_held :
  assert property (ctl_held && !ctl_done |-> !s_ctl_ready);

  // both pending rates move in one write, so an epoch never pairs a new rate with an old one
  a_pending_rates_together :
  assert property (command_wr_en |->
      ((command_wr_mask & MASK_PENDING_CARRIER) == '0) ==
      ((command_wr_mask & MASK_PENDING_CODE) == '0));

  // handshakes
  a_rate_ready_with_valid :
  assert property (s_rate_ready |-> s_rate_valid);

  // the sender starts an operation only while ready is high and then sends a word a clock
  a_ctl_header_when_ready :
  assert property (s_ctl_valid && (ctl_words == 0) |-> s_ctl_ready);

  a_ctl_words_back_to_back :
  assert property (ctl_words != 0 |-> s_ctl_valid);

  a_rate_hold :
  assert property (s_rate_valid && !s_rate_ready |=> s_rate_valid && $stable(
      {s_rate_channel, s_rate_generation, s_rate_rates}
  ));

  a_dump_hold :
  assert property (m_dump_valid && !m_dump_ready |=> m_dump_valid && $stable(
      {m_dump_sums, m_dump_channel, m_dump_generation, m_dump_position}
  ));

  a_tic_hold :
  assert property (m_tic_valid && !m_tic_ready |=> m_tic_valid && $stable(
      {m_tic_channel, m_tic_active, m_tic_fraction}
  ));

  a_event_hold :
  assert property (m_event_valid && !m_event_ready |=> m_event_valid && $stable(
      {m_event_type, m_event_channel, m_event_generation}
  ));

`ifdef FORMAL
  // one-expression forms for the prover
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(ram_rd_en && ram_wr_en && (ram_rd_addr == ram_wr_addr)));
      assert (!(pipe_wr_en && ((ram_wr_mask & MASK_RATES) != '0) && !s2_epoch));
    end
  end
`endif

endmodule

bind dgn_lane dgn_lane_checker #(
    .CHANNELS(CHANNELS)
) u_lane_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_frame_valid      (s_frame_valid),
    .frame_tic          (frame_tic_reg),
    .age                (age_reg),
    .read_busy          (read_busy),
    .read_channel       (read_channel),
    .enable             (enable_reg),
    .started            (started_reg),
    .epoch_ahead        (epoch_ahead_reg),
    .tic_active         (tic_active_reg),
    .take_data          (take_data_reg),
    .take_pilot         (take_pilot_reg),
    .sec_data_length    (sec_data_length),
    .sec_pilot_length   (sec_pilot_length),
    .ram_rd_en          (ram_rd_en),
    .ram_rd_addr        (ram_rd_addr),
    .rd_data            (rd_data),
    .ram_wr_en          (ram_wr_en),
    .ram_wr_addr        (ram_wr_addr),
    .ram_wr_data        (ram_wr_data),
    .ram_wr_mask        (ram_wr_mask),
    .pipe_wr_en         (pipe_wr_en),
    .s2_epoch           (u_pipe.s2_epoch_reg),
    .s1_take_data       (u_pipe.s1_take_data_reg),
    .s1_take_pilot      (u_pipe.s1_take_pilot_reg),
    .s1_valid           (s1_valid),
    .s1_channel         (s1_channel),
    .dump_pending       (dump_pending_reg),
    .dump_clear         (dump_clear),
    .dump_clear_channel (dump_clear_channel),
    .s2_dump            (s2_dump),
    .s2_overrun         (s2_overrun),
    .s2_channel         (s2_channel),
    .bank_rd_en         (bank_rd_en),
    .bank_wr_en         (bank_wr_en),
    .command_wr_en      (command_wr_en),
    .command_wr_channel (command_wr_channel),
    .command_wr_mask    (command_wr_mask),
    .secondary_valid    (secondary_valid),
    .secondary_channel  (secondary_channel),
    .secondary_mask     (secondary_mask),
    .generation_valid   (generation_valid),
    .finish_valid       (finish_valid),
    .finish_channel     (finish_channel),
    .read_epoch         (read_epoch),
    .s1_enable          (u_pipe.s1_enable_reg),
    .frame_period       (frame_period_reg),
    .command_epoch      (latest_epoch_reg[command_wr_channel]),
    .command_event_valid(command_event_valid),
    .command_event_type (command_event_type),
    .late_event         (late_event),
    .s_ctl_valid        (s_ctl_valid),
    .s_ctl_ready        (s_ctl_ready),
    .s_ctl_data         (s_ctl_data),
    .s_ctl_last         (s_ctl_last),
    .ctl_held           (u_command.held_reg),
    .ctl_done           (u_command.ctl_done),
    .ctl_disable        (disable_valid),
    .land_rate          (u_command.land_rate_reg),
    .ctl_op             (u_command.ctl_op),
    .ctl_period         (u_command.ctl_period),
    .s_rate_valid       (s_rate_valid),
    .s_rate_ready       (s_rate_ready),
    .s_rate_channel     (s_rate_channel),
    .s_rate_generation  (s_rate_generation),
    .s_rate_rates       ({s_rate_code, s_rate_carrier}),
    .s_rate_period      (s_rate_period),
    .m_dump_valid       (m_dump_valid),
    .m_dump_ready       (m_dump_ready),
    .m_dump_sums        (m_dump_sums),
    .m_dump_channel     (m_dump_channel),
    .m_dump_generation  (m_dump_generation),
    .m_dump_position    (m_dump_position),
    .m_tic_valid        (m_tic_valid),
    .m_tic_ready        (m_tic_ready),
    .m_tic_channel      (m_tic_channel),
    .m_tic_active       (m_tic_active),
    .m_tic_fraction     (m_tic_fraction),
    .m_event_valid      (m_event_valid),
    .m_event_ready      (m_event_ready),
    .m_event_type       (m_event_type),
    .m_event_channel    (m_event_channel),
    .m_event_generation (m_event_generation)
);
