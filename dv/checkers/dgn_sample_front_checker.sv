`include "dgn_defs.vh"

module dgn_sample_front_checker #(
    parameter HIST_BINS   = 9,
    parameter WORDS       = 4 * HIST_BINS,
    parameter HIST_ADDR_W = 6
) (
    input logic       fe_clk,
    input logic       fe_rst_n,
    input logic       core_clk,
    input logic       core_rst_n,
    input logic       fe_rst_raw_n,
    input logic       core_rst_raw_n,
    input logic       write_enable,
    input logic       write_drop,
    input logic       full,
    input logic       drop_toggle,
    input logic [1:0] fe_state,
    input logic [1:0] fe_state_new,
    input logic       core_request_seen,
    input logic       core_raw_seen,
    input logic       pop,
    input logic       empty,
    input logic       skip_step,
    input logic [2:0] core_state,
    input logic       fe_ack_seen,
    input logic       read_zero,
    input logic       fe_raw_seen,
    input logic       fe_request_seen,
    input logic       drop_event,
    input logic       frame_valid,

    input logic [`DGN_POSITION_W-1:0] frame_position,
    input logic [`DGN_PERIOD_W-1:0] frame_period,
    input logic [`DGN_CHIP_W-1:0] code_length,

    input logic                   cfg_valid,
    input logic                   cfg_write,
    input logic [`DGN_ADDR_W-1:0] cfg_addr,
    input logic                   cfg_ack,

    input logic                     hist_counting,
    input logic                     hist_window_end,
    input logic [  `DGN_DATA_W-1:0] hist_window,
    input logic                     hist_restart,
    input logic [`DGN_SAMPLE_W-1:0] hist_sample_i,
    input logic [`DGN_SAMPLE_W-1:0] hist_sample_q,
    input logic                     hist_count_i,
    input logic                     hist_count_q,
    input logic                     hist_end_i,
    input logic                     hist_end_q,
    input logic                     hist_live_bank,
    input logic [  `DGN_DATA_W-1:0] hist_sample_count,
    input logic [        WORDS-1:0] hist_valid,
    input logic                     hist_write,
    input logic [  HIST_ADDR_W-1:0] hist_write_address,
    input logic [  `DGN_DATA_W-1:0] hist_write_data,
    input logic                     hist_read_issue,
    input logic [  HIST_ADDR_W-1:0] hist_read_address,
    input logic                     hist_read_ready,
    input logic [  `DGN_DATA_W-1:0] hist_read_count
);

  localparam logic [1:0] FE_RUN = 2'd0;
  localparam logic [1:0] FE_ACKED = 2'd2;
  localparam logic [2:0] CORE_RELEASE = 3'd3;
  localparam int FRAME_CLOCKS = 10;

  // write side
  a_no_write_when_full :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) write_enable |-> !full)
  else $error("sample fifo written while full");

  a_no_write_in_hold :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      write_enable |-> fe_state == FE_RUN && !core_raw_seen && !core_request_seen)
  else $error("sample fifo written while held");

  // the first edge after the core reset pin falls may still write
  a_no_write_in_core_reset :
  assert property (@(posedge fe_clk) !core_rst_raw_n ##1 !core_rst_raw_n |-> !write_enable)
  else $error("sample fifo written while the core reset pin is low");

  a_drop_counted :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) write_drop |=> drop_toggle != $past(
      drop_toggle
  ))
  else $error("dropped sample not carried to the core");

  a_write_zeroed_under_request :
  assert property (@(posedge fe_clk) fe_state_new == FE_ACKED |-> core_request_seen === 1'b1)
  else $error("write pointer cleared without the core's request");

  // read side
  a_no_read_when_empty :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pop |-> !empty)
  else $error("sample fifo read while empty");

  a_skip_within_written :
  assert property (@(posedge core_clk) skip_step |-> !empty)
  else $error("sample fifo skipped past the write pointer after a core reset");

  // checked from the second edge, since the FIFO's flop of the core reset
  // holds its power-up value until the first
  a_read_zeroed_under_ack :
  assert property (@(posedge core_clk) ##1 read_zero |-> fe_ack_seen)
  else $error("read pointer cleared without the front end's acknowledge");

  // A peer reset stops reads until the front end has raised and dropped
  // its acknowledge and the reset is no longer seen. A core reset alone
  // starts no flush.
  logic [1:0] flush_phase;
  logic trigger;

  assign trigger = fe_raw_seen || fe_request_seen;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n && trigger) flush_phase <= 2'd1;
    else begin
      case (flush_phase)
        2'd0: if (trigger) flush_phase <= 2'd1;
        2'd1: if (fe_ack_seen) flush_phase <= 2'd2;
        2'd2: if (!fe_ack_seen) flush_phase <= 2'd3;
        default:
        if (fe_request_seen) flush_phase <= 2'd1;
        else if (!trigger) flush_phase <= 2'd0;
      endcase
    end
  end

  a_no_read_in_flush :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pop |-> flush_phase == 2'd0 && !trigger)
  else $error("sample fifo read between a peer reset and the end of the flush");

  a_no_read_in_raw_reset :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !fe_rst_raw_n ##2 !fe_rst_raw_n |-> !pop)
  else $error("sample fifo read while the front-end reset was seen");

  a_drop_event_single :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) drop_event |=> !drop_event)
  else $error("sample drop event longer than one clock");

  // frames
  a_frame_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      frame_valid |=> !frame_valid [* (FRAME_CLOCKS - 1)])
  else $error("frames closer than %0d clocks", FRAME_CLOCKS);

  a_frame_has_sample :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frame_valid |-> $past(pop))
  else $error("frame without a popped sample");

  // frame counters, rederived with the code length as each frame was formed
  logic                       frame_seen;
  logic [`DGN_POSITION_W-1:0] last_position;
  logic [  `DGN_PERIOD_W-1:0] last_period;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      frame_seen <= 1'b0;
    end else if (frame_valid) begin
      frame_seen    <= 1'b1;
      last_position <= frame_position;
      last_period   <= frame_period;
    end
  end

  a_first_frame_zero :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      frame_valid && !frame_seen |-> frame_position == '0 && frame_period == '0)
  else $error("first frame after reset not at position 0 of period 0");

  a_frame_counters :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      frame_valid && frame_seen |->
      ({1'b0, last_position} + 1 >= {1'b0, $past(code_length), 2'b00} ?
          frame_position == '0 && frame_period == last_period + 1'b1 :
          frame_position == last_position + 1'b1 && frame_period == last_period))
  else
    $error(
        "frame position %0d period %0d do not follow %0d %0d",
        $sampled(frame_position),
        $sampled(frame_period),
        $sampled(last_position),
        $sampled(last_period)
    );

  // configuration answers, a histogram read waits up to three clocks for
  // a read-modify-write and its swap
  logic [`DGN_ADDR_W:0] cfg_request;
  logic [`DGN_ADDR_W:0] cfg_request_last;

  assign cfg_request = {cfg_write, cfg_addr};

  always_ff @(posedge core_clk) cfg_request_last <= cfg_request;

  a_cfg_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      cfg_valid && !cfg_ack |=> !cfg_valid || cfg_request == cfg_request_last)
  else $error("front-end configuration access changed before its ack");

  a_cfg_answer :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      (cfg_valid && !cfg_ack) [* 5] |=> cfg_ack)
  else $error("front-end configuration access not answered in time");

  a_cfg_ack_single :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) cfg_ack |=> !cfg_ack)
  else $error("front-end configuration ack longer than one clock");

  // histogram, a shadow of the count memory built from its writes
  logic [(`DGN_DATA_W<<HIST_ADDR_W)-1:0] shadow;
  logic [               `DGN_DATA_W-1:0] ending_length;
  logic [               `DGN_DATA_W-1:0] finished_length;
  logic [               HIST_ADDR_W-1:0] host_address;
  logic                                  hist_ending;
  logic                                  hist_swap;
  logic [               `DGN_DATA_W-1:0] live_target;

  function automatic int word_of(input logic [HIST_ADDR_W-1:0] address);
    return (address[HIST_ADDR_W-1] * 2 + address[HIST_ADDR_W-2]) * HIST_BINS + address[3:0];
  endfunction

  // the memory is an argument, so that it is sampled with the valid bits
  function automatic logic [`DGN_DATA_W-1:0] bank_sum(
      input logic [(`DGN_DATA_W<<HIST_ADDR_W)-1:0] memory, input logic [WORDS-1:0] valid,
      input logic bank, input logic component);
    logic [`DGN_DATA_W-1:0] sum;
    sum = '0;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      if (valid[(bank*2+component)*HIST_BINS+bin])
        sum += memory[`DGN_DATA_W*{bank, component, 4'(bin)}+:`DGN_DATA_W];
    end
    return sum;
  endfunction

  always_ff @(posedge core_clk) begin
    if (hist_write) shadow[`DGN_DATA_W*hist_write_address+:`DGN_DATA_W] <= hist_write_data;
    if (hist_read_issue) host_address <= hist_read_address;
    if (hist_window_end) ending_length <= hist_window;
  end

  assign hist_ending = (hist_count_i && hist_end_i) || (hist_count_q && hist_end_q);
  assign hist_swap   = hist_count_q && hist_end_q;
  assign live_target = hist_ending ? ending_length : hist_sample_count;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) finished_length <= '0;
    else if (hist_swap) finished_length <= ending_length;
  end

  // a repeated bin is safe only because a sample's writes land before the next frame
  a_hist_sample_landed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hist_counting |-> !hist_count_i && !hist_count_q)
  else $error("histogram sample before the previous one has been counted");

  a_hist_sample_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hist_count_i || hist_count_q |-> $stable(
      hist_sample_i
  ) && $stable(
      hist_sample_q
  ))
  else $error("frame sample changed before the histogram counted it");

  a_hist_live_bank_only :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hist_write |-> hist_write_address[HIST_ADDR_W-1] == hist_live_bank)
  else $error("histogram count written into the bank of the last window");

  a_hist_read_not_live :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hist_read_issue |-> hist_read_address[HIST_ADDR_W-1] != hist_live_bank)
  else $error("host read of the running histogram bank");

  a_hist_control_quiet :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !hist_count_i && !hist_count_q && !hist_restart |=> $stable(
      hist_valid
  ) && $stable(
      hist_live_bank
  ))
  else $error("histogram valid bits or bank changed without a count or restart");

  a_hist_live_sum :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) bank_sum(
      shadow, hist_valid, hist_live_bank, 1'b0
  ) + hist_count_i == live_target && bank_sum(
      shadow, hist_valid, hist_live_bank, 1'b1
  ) + hist_count_i + hist_count_q == live_target)
  else $error("histogram running counts do not add up to the samples of the window");

  a_hist_window_sum :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) bank_sum(
      shadow, hist_valid, !hist_live_bank, 1'b0
  ) == finished_length && bank_sum(
      shadow, hist_valid, !hist_live_bank, 1'b1
  ) == finished_length)
  else $error("last histogram window does not add up to its length %0d", $sampled(finished_length));

  a_hist_read_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hist_read_ready |-> hist_read_count ==
      (hist_valid[word_of(
      host_address
  )] ? shadow[`DGN_DATA_W*host_address+:`DGN_DATA_W] : '0))
  else $error("host read of histogram word %0d returned %0d", host_address, hist_read_count);

  c_frame :
  cover property (@(posedge core_clk) frame_valid);
  c_hist_window :
  cover property (@(posedge core_clk) hist_window_end);
  c_hist_restart_at_swap :
  cover property (@(posedge core_clk) hist_ending && hist_restart);
  c_hist_restart_drop :
  cover property (@(posedge core_clk) (hist_count_i || hist_count_q) && !hist_ending && hist_restart);
  c_hist_wait :
  cover property (@(posedge core_clk) cfg_valid && !cfg_ack ##1 cfg_valid && !cfg_ack);
  c_drop :
  cover property (@(posedge fe_clk) write_drop);
  c_flush :
  cover property (@(posedge core_clk) core_state == CORE_RELEASE);

endmodule

bind dgn_sample_front dgn_sample_front_checker u_sample_front_checker (
    .fe_clk            (fe_clk),
    .fe_rst_n          (fe_rst_n),
    .core_clk          (core_clk),
    .core_rst_n        (core_rst_n),
    .fe_rst_raw_n      (fe_rst_raw_n),
    .core_rst_raw_n    (core_rst_raw_n),
    .write_enable      (u_fifo.write_enable),
    .write_drop        (u_fifo.write_drop),
    .full              (u_fifo.full),
    .drop_toggle       (u_fifo.drop_toggle_reg),
    .fe_state          (u_fifo.fe_state_reg),
    .fe_state_new      (u_fifo.fe_state_new),
    .core_request_seen (u_fifo.core_request_seen),
    .core_raw_seen     (u_fifo.core_raw_seen_reg),
    .pop               (u_fifo.pop),
    .empty             (u_fifo.empty),
    .skip_step         (u_fifo.skip_step),
    .core_state        (u_fifo.core_state_reg),
    .fe_ack_seen       (u_fifo.fe_ack_seen),
    .read_zero         (u_fifo.read_zero),
    .fe_raw_seen       (u_fifo.fe_raw_seen),
    .fe_request_seen   (u_fifo.fe_request_seen),
    .drop_event        (sample_drop_event),
    .frame_valid       (m_frame_valid),
    .frame_position    (m_frame_position),
    .frame_period      (m_frame_period),
    .code_length       (code_length),
    .cfg_valid         (s_cfg_valid),
    .cfg_write         (s_cfg_write),
    .cfg_addr          (s_cfg_addr),
    .cfg_ack           (s_cfg_ack),
    .hist_counting     (u_histogram.counting),
    .hist_window_end   (u_histogram.window_end),
    .hist_window       (u_histogram.window),
    .hist_restart      (u_histogram.restart),
    .hist_sample_i     (u_histogram.s_i),
    .hist_sample_q     (u_histogram.s_q),
    .hist_count_i      (u_histogram.count_i_reg),
    .hist_count_q      (u_histogram.count_q_reg),
    .hist_end_i        (u_histogram.end_i_reg),
    .hist_end_q        (u_histogram.end_q_reg),
    .hist_live_bank    (u_histogram.live_bank_reg),
    .hist_sample_count (u_histogram.sample_count_reg),
    .hist_valid        (u_histogram.valid_reg),
    .hist_write        (u_histogram.write_enable),
    .hist_write_address(u_histogram.write_address),
    .hist_write_data   (u_histogram.incremented),
    .hist_read_issue   (u_histogram.read_issue),
    .hist_read_address (u_histogram.address_host),
    .hist_read_ready   (u_histogram.read_ready),
    .hist_read_count   (u_histogram.read_count)
);
