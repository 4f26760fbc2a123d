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
    input logic [ 2:0] sec,
    input logic        block_first,
    input logic        block_last,
    input logic        coherent,
    input logic        job_start,
    input logic        busy,
    input logic        handoff_valid,
    input logic        handoff_ready,
    input logic [31:0] handoff_arm_time,
    input logic [31:0] handoff_code_rate,
    input logic [ 7:0] handoff_owner
);

  // an offered request stays until taken, unless a cancel, a stale channel or a stop withdraws it
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready && !cancel && !stop |=> valid)
  else $error("dgn_acq_sched: request withdrawn without a cancel or stop");

  wire [88:0] request = {period, pair, address, phase, sec, block_first, block_last};

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> !valid || $stable(
      request
  ))
  else $error("dgn_acq_sched: request changed while offered");

  // a job with K = 1 makes every capture both ends of its block
  a_single_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && !coherent |-> block_first && block_last)
  else $error("dgn_acq_sched: block flags of a job with K = 1");

  // one job at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !busy)
  else $error("dgn_acq_sched: job started while another runs");

  // a handoff is held unchanged until it is taken, and no job starts before
  a_handoff_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    handoff_valid && !handoff_ready |=> handoff_valid && $stable(
      handoff_arm_time
  ) && $stable(
      handoff_code_rate
  ) && $stable(
      handoff_owner
  ))
  else $error("dgn_acq_sched: handoff withdrawn or changed before it was taken");

  a_handoff_busy :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_valid |-> busy && !job_start)
  else $error("dgn_acq_sched: job started while a handoff waits");

endmodule

bind dgn_acq_sched dgn_acq_sched_checker u_acq_sched_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .valid            (m_replay_valid),
    .ready            (m_replay_ready),
    .cancel           (withdraw),
    .stop             (stop),
    .period           (m_replay_period),
    .pair             (m_replay_pair),
    .address          (m_replay_address),
    .phase            (m_replay_phase),
    .sec              (m_replay_sec),
    .block_first      (m_replay_block_first),
    .block_last       (m_replay_block_last),
    .coherent         (m_replay_coherent),
    .job_start        (job_start),
    .busy             (busy),
    .handoff_valid    (m_handoff_valid),
    .handoff_ready    (m_handoff_ready),
    .handoff_arm_time (m_handoff_arm_time),
    .handoff_code_rate(m_handoff_code_rate),
    .handoff_owner    ({m_handoff_channel, m_handoff_generation})
);
