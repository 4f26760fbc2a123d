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

    input logic                   ram_rd_en,
    input logic [`DGN_SLOT_W-1:0] ram_rd_addr,
    input logic [ `DGN_ROW_W-1:0] rd_data,
    input logic                   ram_wr_en,
    input logic [`DGN_SLOT_W-1:0] ram_wr_addr,
    input logic [ `DGN_ROW_W-1:0] ram_wr_data,
    input logic [ `DGN_ROW_W-1:0] ram_wr_mask,

    input logic                   pipe_wr_en,
    input logic                   s2_epoch,
    input logic                   command_wr_en,
    input logic [`DGN_SLOT_W-1:0] command_wr_channel,
    input logic [ `DGN_ROW_W-1:0] command_wr_mask,

    input logic                      s_ctl_valid,
    input logic                      s_ctl_ready,
    input logic [`DGN_LANE_OP_W-1:0] s_ctl_op,
    input logic [   `DGN_SLOT_W-1:0] s_ctl_channel,
    input logic [    `DGN_GEN_W-1:0] s_ctl_generation,
    input logic                      s_rate_valid,
    input logic                      s_rate_ready,
    input logic [   `DGN_SLOT_W-1:0] s_rate_channel,
    input logic [    `DGN_GEN_W-1:0] s_rate_generation,
    input logic [ 2*`DGN_RATE_W-1:0] s_rate_rates,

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
  localparam logic [ROW_W-1:0] ONES = '1;
  localparam logic [ROW_W-1:0] MASK_RUNNING = ONES >> (ROW_W - `DGN_ROW_RUNNING_END);
  localparam logic [ROW_W-1:0] MASK_RATES =
      (ONES >> (ROW_W - (`DGN_ROW_RATES_END - `DGN_ROW_RUNNING_END))) << `DGN_ROW_RUNNING_END;
  localparam logic [ROW_W-1:0] MASK_TIC =
      (ONES >> (ROW_W - (`DGN_ROW_TIC_END - `DGN_ROW_DUMP_END))) << `DGN_ROW_DUMP_END;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // memory ports
  a_one_row_per_clock :
  assert property (ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr);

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

  // handshakes
  a_ctl_ready_with_valid :
  assert property (s_ctl_ready |-> s_ctl_valid);

  a_rate_ready_with_valid :
  assert property (s_rate_ready |-> s_rate_valid);

  a_ctl_hold :
  assert property (s_ctl_valid && !s_ctl_ready |=> s_ctl_valid && $stable(
      {s_ctl_op, s_ctl_channel, s_ctl_generation}
  ));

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
    .clk               (clk),
    .rst_n             (rst_n),
    .s_frame_valid     (s_frame_valid),
    .frame_tic         (frame_tic_reg),
    .age               (age_reg),
    .read_busy         (read_busy),
    .read_channel      (read_channel),
    .enable            (enable_reg),
    .started           (started_reg),
    .epoch_ahead       (epoch_ahead_reg),
    .tic_active        (tic_active_reg),
    .ram_rd_en         (ram_rd_en),
    .ram_rd_addr       (ram_rd_addr),
    .rd_data           (rd_data),
    .ram_wr_en         (ram_wr_en),
    .ram_wr_addr       (ram_wr_addr),
    .ram_wr_data       (ram_wr_data),
    .ram_wr_mask       (ram_wr_mask),
    .pipe_wr_en        (pipe_wr_en),
    .s2_epoch          (u_pipe.s2_epoch_reg),
    .command_wr_en     (command_wr_en),
    .command_wr_channel(command_wr_channel),
    .command_wr_mask   (command_wr_mask),
    .s_ctl_valid       (s_ctl_valid),
    .s_ctl_ready       (s_ctl_ready),
    .s_ctl_op          (s_ctl_op),
    .s_ctl_channel     (s_ctl_channel),
    .s_ctl_generation  (s_ctl_generation),
    .s_rate_valid      (s_rate_valid),
    .s_rate_ready      (s_rate_ready),
    .s_rate_channel    (s_rate_channel),
    .s_rate_generation (s_rate_generation),
    .s_rate_rates      ({s_rate_code, s_rate_carrier}),
    .m_dump_valid      (m_dump_valid),
    .m_dump_ready      (m_dump_ready),
    .m_dump_sums       (m_dump_sums),
    .m_dump_channel    (m_dump_channel),
    .m_dump_generation (m_dump_generation),
    .m_dump_position   (m_dump_position),
    .m_tic_valid       (m_tic_valid),
    .m_tic_ready       (m_tic_ready),
    .m_tic_channel     (m_tic_channel),
    .m_tic_active      (m_tic_active),
    .m_tic_fraction    (m_tic_fraction),
    .m_event_valid     (m_event_valid),
    .m_event_ready     (m_event_ready),
    .m_event_type      (m_event_type),
    .m_event_channel   (m_event_channel),
    .m_event_generation(m_event_generation)
);
