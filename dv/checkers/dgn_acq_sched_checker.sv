module dgn_acq_sched_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic        ready,
    input logic        cancel,
    input logic        stop,
    input logic [31:0] period,
    input logic [ 4:0] pair,
    input logic [14:0] address,
    input logic [31:0] phase,
    input logic        job_start,
    input logic        busy
);

  // an offered request stays until taken, unless a cancel or stop withdraws it
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready && !cancel && !stop |=> valid)
  else $error("dgn_acq_sched: request withdrawn without a cancel or stop");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> !valid || ($stable(period) && $stable(pair) && $stable(address) &&
                                   $stable(phase)))
  else $error("dgn_acq_sched: request changed while offered");

  // one job at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !busy)
  else $error("dgn_acq_sched: job started while another runs");

endmodule

bind dgn_acq_sched dgn_acq_sched_checker u_acq_sched_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (m_replay_valid),
    .ready    (m_replay_ready),
    .cancel   (cancel),
    .stop     (stop),
    .period   (m_replay_period),
    .pair     (m_replay_pair),
    .address  (m_replay_address),
    .phase    (m_replay_phase),
    .job_start(job_start),
    .busy     (busy)
);
