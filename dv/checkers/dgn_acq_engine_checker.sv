`include "dgn_defs.vh"

module dgn_acq_engine_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        replay_valid,
    input logic        replay_ready,
    input logic [31:0] replay_period,
    input logic [14:0] replay_address,
    input logic [31:0] replay_rate,
    input logic        start,
    input logic        skip,
    input logic        read_enable,
    input logic        read_bank,
    input logic [31:0] writing_period,
    input logic [ 1:0] flight,
    input logic        tap_first,
    input logic        taps_busy,
    input logic        drain_read,
    input logic        drain_bank,
    input logic        spill_valid,
    input logic        spill_bank,
    input logic        drain_busy,
    input logic        drain_pilot_only
);

  // the core keeps no state of a request that is not taken, so a request can
  // be withdrawn, but not changed while it is offered
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_valid && !replay_ready |=> !replay_valid || $stable(
      replay_period
  ) && $stable(
      replay_address
  ) && $stable(
      replay_rate
  ))
  else $error("dgn_acq_core: replay request changed before it was taken");

  a_start_or_skip :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && skip))
  else $error("dgn_acq_core: a request both started and skipped");

  // a replay never reads the bank that the capture is filling
  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> read_bank != writing_period[0])
  else $error("dgn_acq_core: replay read of the bank being captured");

  // two replays at most between start and drain
  a_flight :
  assert property (@(posedge clk) disable iff (!rst_n) flight <= 2'd2)
  else $error("dgn_acq_core: %0d replays in flight", flight);

  // accumulation starts only after the previous flush has landed
  a_taps_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tap_first |-> !taps_busy)
  else $error("dgn_acq_core: accumulation started during a flush");

  // the drain and the spills never share a tap-sum bank
  a_bank_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_read && spill_valid |-> drain_bank != spill_bank)
  else $error("dgn_acq_core: drain read of the bank taking spills");

  // one drain of 64 cells stays within the clocks that the job check allows
  // for it, counted from the clock after the bank is taken
  int drain_clocks;

  always @(posedge clk) begin
    if (!rst_n || !drain_busy) drain_clocks <= 0;
    else drain_clocks <= drain_clocks + 1;
  end

  a_drain_clocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_busy |-> drain_clocks < (drain_pilot_only ? `DGN_DRAIN_CLOCKS_PILOT : `DGN_DRAIN_CLOCKS_DUAL))
  else $error("dgn_acq_core: drain busy for more than %0d clocks", drain_clocks);

endmodule

bind dgn_acq_core dgn_acq_engine_checker u_acq_engine_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .replay_valid    (s_replay_valid),
    .replay_ready    (s_replay_ready),
    .replay_period   (s_replay_period),
    .replay_address  (s_replay_address),
    .replay_rate     (s_replay_rate),
    .start           (start),
    .skip            (skip),
    .read_enable     (read_enable),
    .read_bank       (read_bank),
    .writing_period  (writing_period),
    .flight          (flight_reg),
    .tap_first       (tap_first),
    .taps_busy       (taps_busy),
    .drain_read      (drain_read),
    .drain_bank      (drain_bank),
    .spill_valid     (u_taps.spill_valid_reg),
    .spill_bank      (u_taps.spill_bank_reg),
    .drain_busy      (drain_busy),
    .drain_pilot_only(u_drain.pilot_only_reg)
);
