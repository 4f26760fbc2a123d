`include "dgn_defs.vh"
`include "dgn_lane_row.vh"

module dgn_lane_stop_formal #(
    parameter CHANNELS     = `DGN_LANE_CHANNELS,
    parameter START_COPIES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire s_ctl_valid,
    input wire [`DGN_WORD_W-1:0] s_ctl_data,
    input wire s_ctl_last,
    input wire s_rate_valid,
    input wire [`DGN_SLOT_W-1:0] s_rate_channel,
    input wire [`DGN_GEN_W-1:0] s_rate_generation,
    input wire [`DGN_RATE_W-1:0] s_rate_carrier,
    input wire [`DGN_RATE_W-1:0] s_rate_code,
    input wire [`DGN_PERIOD_LOW_W-1:0] s_rate_period,
    input wire frame_seen,
    input wire [`DGN_POSITION_W-1:0] frame_position,
    input wire [`DGN_PERIOD_LOW_W-1:0] frame_period,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,
    input wire [`DGN_GEN_W-1:0] ctl_row_generation,
    input wire [`DGN_GEN_W-1:0] rate_row_generation,
    input wire [`DGN_PERIOD_LOW_W-1:0] land_row_epoch,
    input wire read_next_busy,
    input wire [`DGN_SLOT_W-1:0] read_next_channel,
    input wire write_next_busy,
    input wire event_full
);

  localparam ROW_W = `DGN_ROW_W;
  localparam [ROW_W-1:0] HALF_BIT = {{(ROW_W - 1) {1'b0}}, 1'b1} << `DGN_ROW_HALF_DUMP;

  // reset in the first clock
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) assume (!rst_n);
  end

  // the operation words go to both copies, except that the second sees every STOP header
  // with the half-dump flag cleared
  wire stop_header = (u_given.word_reg == 3'd0) && (s_ctl_data[`DGN_CTL_OP] == `DGN_LANE_OP_STOP);
  reg [`DGN_WORD_W-1:0] cleared_data;

  always @* begin
    cleared_data = s_ctl_data;
    if (stop_header) cleared_data[`DGN_CTL_HALF_DUMP] = 1'b0;
  end

  wire given_s_ctl_ready;
  wire given_s_rate_ready;
  wire [`DGN_SLOT_W-1:0] given_ctl_channel;
  wire given_write_go;
  wire [`DGN_SLOT_W-1:0] given_write_go_channel;
  wire given_wr_en;
  wire [START_COPIES-1:0] given_wr_start;
  wire [`DGN_SLOT_W-1:0] given_wr_channel;
  wire [`DGN_ROW_W-1:0] given_wr_data;
  wire [`DGN_ROW_W-1:0] given_wr_mask;
  wire given_disable_valid;
  wire [`DGN_SLOT_W-1:0] given_disable_channel;
  wire given_finish_valid;
  wire [`DGN_SLOT_W-1:0] given_finish_channel;
  wire given_finish_enable;
  wire [`DGN_GEN_W-1:0] given_finish_generation;
  wire given_generation_valid;
  wire [`DGN_SLOT_W-1:0] given_generation_channel;
  wire [`DGN_GEN_W-1:0] given_generation_value;
  wire given_secondary_valid;
  wire [`DGN_SLOT_W-1:0] given_secondary_channel;
  wire [2-1:0] given_secondary_mask;
  wire given_event_valid;
  wire [`DGN_LANE_EVENT_W-1:0] given_event_type;
  wire [`DGN_SLOT_W-1:0] given_event_channel;
  wire [`DGN_GEN_W-1:0] given_event_generation;
  wire given_late_event;

  wire cleared_s_ctl_ready;
  wire cleared_s_rate_ready;
  wire [`DGN_SLOT_W-1:0] cleared_ctl_channel;
  wire cleared_write_go;
  wire [`DGN_SLOT_W-1:0] cleared_write_go_channel;
  wire cleared_wr_en;
  wire [START_COPIES-1:0] cleared_wr_start;
  wire [`DGN_SLOT_W-1:0] cleared_wr_channel;
  wire [`DGN_ROW_W-1:0] cleared_wr_data;
  wire [`DGN_ROW_W-1:0] cleared_wr_mask;
  wire cleared_disable_valid;
  wire [`DGN_SLOT_W-1:0] cleared_disable_channel;
  wire cleared_finish_valid;
  wire [`DGN_SLOT_W-1:0] cleared_finish_channel;
  wire cleared_finish_enable;
  wire [`DGN_GEN_W-1:0] cleared_finish_generation;
  wire cleared_generation_valid;
  wire [`DGN_SLOT_W-1:0] cleared_generation_channel;
  wire [`DGN_GEN_W-1:0] cleared_generation_value;
  wire cleared_secondary_valid;
  wire [`DGN_SLOT_W-1:0] cleared_secondary_channel;
  wire [2-1:0] cleared_secondary_mask;
  wire cleared_event_valid;
  wire [`DGN_LANE_EVENT_W-1:0] cleared_event_type;
  wire [`DGN_SLOT_W-1:0] cleared_event_channel;
  wire [`DGN_GEN_W-1:0] cleared_event_generation;
  wire cleared_late_event;

  dgn_lane_command #(
      .CHANNELS    (CHANNELS),
      .START_COPIES(START_COPIES)
  ) u_given (
      .clk(clk),
      .rst_n(rst_n),
      .s_ctl_valid(s_ctl_valid),
      .s_ctl_data(s_ctl_data),
      .s_ctl_last(s_ctl_last),
      .s_rate_valid(s_rate_valid),
      .s_rate_channel(s_rate_channel),
      .s_rate_generation(s_rate_generation),
      .s_rate_carrier(s_rate_carrier),
      .s_rate_code(s_rate_code),
      .s_rate_period(s_rate_period),
      .frame_seen(frame_seen),
      .frame_position(frame_position),
      .frame_period(frame_period),
      .sec_data_length(sec_data_length),
      .sec_pilot_length(sec_pilot_length),
      .ctl_row_generation(ctl_row_generation),
      .rate_row_generation(rate_row_generation),
      .land_row_epoch(land_row_epoch),
      .read_next_busy(read_next_busy),
      .read_next_channel(read_next_channel),
      .write_next_busy(write_next_busy),
      .event_full(event_full),
      .s_ctl_ready(given_s_ctl_ready),
      .s_rate_ready(given_s_rate_ready),
      .ctl_channel(given_ctl_channel),
      .write_go(given_write_go),
      .write_go_channel(given_write_go_channel),
      .wr_en(given_wr_en),
      .wr_start(given_wr_start),
      .wr_channel(given_wr_channel),
      .wr_data(given_wr_data),
      .wr_mask(given_wr_mask),
      .disable_valid(given_disable_valid),
      .disable_channel(given_disable_channel),
      .finish_valid(given_finish_valid),
      .finish_channel(given_finish_channel),
      .finish_enable(given_finish_enable),
      .finish_generation(given_finish_generation),
      .generation_valid(given_generation_valid),
      .generation_channel(given_generation_channel),
      .generation_value(given_generation_value),
      .secondary_valid(given_secondary_valid),
      .secondary_channel(given_secondary_channel),
      .secondary_mask(given_secondary_mask),
      .event_valid(given_event_valid),
      .event_type(given_event_type),
      .event_channel(given_event_channel),
      .event_generation(given_event_generation),
      .late_event(given_late_event)
  );

  dgn_lane_command #(
      .CHANNELS    (CHANNELS),
      .START_COPIES(START_COPIES)
  ) u_cleared (
      .clk(clk),
      .rst_n(rst_n),
      .s_ctl_valid(s_ctl_valid),
      .s_ctl_data(cleared_data),
      .s_ctl_last(s_ctl_last),
      .s_rate_valid(s_rate_valid),
      .s_rate_channel(s_rate_channel),
      .s_rate_generation(s_rate_generation),
      .s_rate_carrier(s_rate_carrier),
      .s_rate_code(s_rate_code),
      .s_rate_period(s_rate_period),
      .frame_seen(frame_seen),
      .frame_position(frame_position),
      .frame_period(frame_period),
      .sec_data_length(sec_data_length),
      .sec_pilot_length(sec_pilot_length),
      .ctl_row_generation(ctl_row_generation),
      .rate_row_generation(rate_row_generation),
      .land_row_epoch(land_row_epoch),
      .read_next_busy(read_next_busy),
      .read_next_channel(read_next_channel),
      .write_next_busy(write_next_busy),
      .event_full(event_full),
      .s_ctl_ready(cleared_s_ctl_ready),
      .s_rate_ready(cleared_s_rate_ready),
      .ctl_channel(cleared_ctl_channel),
      .write_go(cleared_write_go),
      .write_go_channel(cleared_write_go_channel),
      .wr_en(cleared_wr_en),
      .wr_start(cleared_wr_start),
      .wr_channel(cleared_wr_channel),
      .wr_data(cleared_wr_data),
      .wr_mask(cleared_wr_mask),
      .disable_valid(cleared_disable_valid),
      .disable_channel(cleared_disable_channel),
      .finish_valid(cleared_finish_valid),
      .finish_channel(cleared_finish_channel),
      .finish_enable(cleared_finish_enable),
      .finish_generation(cleared_finish_generation),
      .generation_valid(cleared_generation_valid),
      .generation_channel(cleared_generation_channel),
      .generation_value(cleared_generation_value),
      .secondary_valid(cleared_secondary_valid),
      .secondary_channel(cleared_secondary_channel),
      .secondary_mask(cleared_secondary_mask),
      .event_valid(cleared_event_valid),
      .event_type(cleared_event_type),
      .event_channel(cleared_event_channel),
      .event_generation(cleared_event_generation),
      .late_event(cleared_late_event)
  );

  // both copies power up alike
  always @(posedge clk) begin
    if (!started_reg) begin
      assume (u_given.ready_reg == u_cleared.ready_reg);
      assume (u_given.held_reg == u_cleared.held_reg);
      assume (u_given.word_reg == u_cleared.word_reg);
      assume (u_given.header_reg == u_cleared.header_reg);
      assume (u_given.carrier_reg == u_cleared.carrier_reg);
      assume (u_given.code_reg == u_cleared.code_reg);
      assume (u_given.phase_reg == u_cleared.phase_reg);
      assume (u_given.data_states_reg == u_cleared.data_states_reg);
      assume (u_given.pilot_states_reg == u_cleared.pilot_states_reg);
      assume (u_given.secondary_reg == u_cleared.secondary_reg);
      assume (u_given.arm_time_reg == u_cleared.arm_time_reg);
      assume (u_given.state_reg == u_cleared.state_reg);
      assume (u_given.count_reg == u_cleared.count_reg);
      assume (u_given.rate_turn_reg == u_cleared.rate_turn_reg);
      assume (u_given.land_reg == u_cleared.land_reg);
      assume (u_given.land_rate_reg == u_cleared.land_rate_reg);
      assume (u_given.land_start_reg == u_cleared.land_start_reg);
      assume (u_given.start_copies_reg == u_cleared.start_copies_reg);
      assume (u_given.land_pending_reg == u_cleared.land_pending_reg);
      assume (u_given.land_half_reg == u_cleared.land_half_reg);
      assume (u_given.land_spacing_reg == u_cleared.land_spacing_reg);
      assume (u_given.land_take_data_reg == u_cleared.land_take_data_reg);
      assume (u_given.land_take_pilot_reg == u_cleared.land_take_pilot_reg);
      assume (u_given.land_channel_reg == u_cleared.land_channel_reg);
      assume (u_given.ctl_drop_reg == u_cleared.ctl_drop_reg);
      assume (u_given.rate_drop_reg == u_cleared.rate_drop_reg);
      assume (u_given.late_event == u_cleared.late_event);
    end
  end

  // the half-dump bit of the row data counts only under the command's mask, because the
  // write-back's mask never covers the configuration fields
  wire [ROW_W-1:0] data_care = given_wr_mask[`DGN_ROW_HALF_DUMP] ? {ROW_W{1'b1}} : ~HALF_BIT;

  always @(posedge clk) begin
    if (started_reg && rst_n) begin
      assert (given_s_ctl_ready == cleared_s_ctl_ready);
      assert (given_s_rate_ready == cleared_s_rate_ready);
      assert (given_ctl_channel == cleared_ctl_channel);
      assert (given_write_go == cleared_write_go);
      assert (given_write_go_channel == cleared_write_go_channel);
      assert (given_wr_en == cleared_wr_en);
      assert (given_wr_start == cleared_wr_start);
      assert (given_wr_channel == cleared_wr_channel);
      assert ((given_wr_data & data_care) == (cleared_wr_data & data_care));
      assert (given_wr_mask == cleared_wr_mask);
      assert (given_disable_valid == cleared_disable_valid);
      assert (given_disable_channel == cleared_disable_channel);
      assert (given_finish_valid == cleared_finish_valid);
      assert (given_finish_channel == cleared_finish_channel);
      assert (given_finish_enable == cleared_finish_enable);
      assert (given_finish_generation == cleared_finish_generation);
      assert (given_generation_valid == cleared_generation_valid);
      assert (given_generation_channel == cleared_generation_channel);
      assert (given_generation_value == cleared_generation_value);
      assert (given_secondary_valid == cleared_secondary_valid);
      assert (given_secondary_channel == cleared_secondary_channel);
      assert (given_secondary_mask == cleared_secondary_mask);
      assert (given_event_valid == cleared_event_valid);
      assert (given_event_type == cleared_event_type);
      assert (given_event_channel == cleared_event_channel);
      assert (given_event_generation == cleared_event_generation);
      assert (given_late_event == cleared_late_event);
    end
  end

endmodule
