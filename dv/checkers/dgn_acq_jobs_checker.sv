module dgn_acq_jobs_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_valid,
    input logic       cfg_ack,
    input logic [3:0] level,
    input logic       job_start,
    input logic       pushing,
    input logic       accepted,
    input logic       refused
);

  // an access is answered within 48 clocks
  a_answer :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid && !cfg_ack |-> ##[1:48] cfg_ack)
  else $error("dgn_acq_jobs: access not answered within 48 clocks");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |=> !cfg_ack)
  else $error("dgn_acq_jobs: ack held for two clocks");

  // a job leaves only a queue that holds one
  a_start_level :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> level != 4'd0)
  else $error("dgn_acq_jobs: job started from an empty queue");

  // a refused push leaves the queue as it was and takes no row
  a_refused_level :
  assert property (@(posedge clk) disable iff (!rst_n) pushing && !accepted |=> $stable(level))
  else $error("dgn_acq_jobs: a refused job changed the queue level");

  a_refused_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pushing |=> refused == !$past(accepted))
  else $error("dgn_acq_jobs: refusal event does not match the verdict");

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 4'd15)
  else $error("dgn_acq_jobs: queue level above 15");

endmodule

bind dgn_acq_jobs dgn_acq_jobs_checker u_acq_jobs_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg_valid(s_cfg_valid),
    .cfg_ack  (s_cfg_ack),
    .level    (level_reg),
    .job_start(job_start),
    .pushing  (state_reg == STATE_PUSH),
    .accepted (copy_reg),
    .refused  (refused_event)
);
