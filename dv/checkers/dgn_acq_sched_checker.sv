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
    input logic        busy
);

  // an offered request stays until taken, unless a cancel or stop withdraws it
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready && !cancel && !stop |=> valid)
  else $error("dgn_acq_sched: request withdrawn without a cancel or stop");

  wire [88:0] request = {period, pair, address, phase, sec, block_first, block_last};

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> !valid || $stable(request))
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

endmodule

bind dgn_acq_sched dgn_acq_sched_checker u_acq_sched_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (m_replay_valid),
    .ready      (m_replay_ready),
    .cancel     (cancel),
    .stop       (stop),
    .period     (m_replay_period),
    .pair       (m_replay_pair),
    .address    (m_replay_address),
    .phase      (m_replay_phase),
    .sec        (m_replay_sec),
    .block_first(m_replay_block_first),
    .block_last (m_replay_block_last),
    .coherent   (m_replay_coherent),
    .job_start  (job_start),
    .busy       (busy)
);
