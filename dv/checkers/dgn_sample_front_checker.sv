module dgn_sample_front_checker (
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
    input logic [2:0] core_state,
    input logic [2:0] core_state_next,
    input logic       fe_ack_seen,
    input logic       read_zero,
    input logic       fe_raw_seen,
    input logic       fe_request_seen,
    input logic       drop_event,
    input logic       frame_valid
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

  a_read_zeroed_under_ack :
  assert property (@(posedge core_clk) read_zero |-> fe_ack_seen)
  else $error("read pointer cleared without the front end's acknowledge");

  // a peer reset stops reads until the front end has raised and dropped
  // its acknowledge and the reset is no longer seen
  logic [1:0] flush_phase;
  logic trigger;

  assign trigger = fe_raw_seen || fe_request_seen;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) flush_phase <= 2'd1;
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

  c_frame :
  cover property (@(posedge core_clk) frame_valid);
  c_drop :
  cover property (@(posedge fe_clk) write_drop);
  c_flush :
  cover property (@(posedge core_clk) core_state == CORE_RELEASE);

endmodule

bind dgn_sample_front dgn_sample_front_checker u_sample_front_checker (
    .fe_clk           (fe_clk),
    .fe_rst_n         (fe_rst_n),
    .core_clk         (core_clk),
    .core_rst_n       (core_rst_n),
    .fe_rst_raw_n     (fe_rst_raw_n),
    .core_rst_raw_n   (core_rst_raw_n),
    .write_enable     (u_fifo.write_enable),
    .write_drop       (u_fifo.write_drop),
    .full             (u_fifo.full),
    .drop_toggle      (u_fifo.drop_toggle_reg),
    .fe_state         (u_fifo.fe_state_reg),
    .fe_state_new     (u_fifo.fe_state_new),
    .core_request_seen(u_fifo.core_request_seen),
    .core_raw_seen    (u_fifo.core_raw_seen),
    .pop              (u_fifo.pop),
    .empty            (u_fifo.empty),
    .core_state       (u_fifo.core_state_reg),
    .core_state_next  (u_fifo.core_state_next),
    .fe_ack_seen      (u_fifo.fe_ack_seen),
    .read_zero        (u_fifo.read_zero),
    .fe_raw_seen      (u_fifo.fe_raw_seen),
    .fe_request_seen  (u_fifo.fe_request_seen),
    .drop_event       (sample_drop_event),
    .frame_valid      (m_frame_valid)
);
