`include "dgn_defs.vh"

module dgn_acq_jobs_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_valid,
    input logic       cfg_ack,
    input logic [3:0] level,
    input logic       job_start,
    input logic       job_reacq,
    input logic       reacq_valid,
    input logic       reacq_ready,
    input logic       reacq_last,
    input logic [2:0] reacq_word,
    input logic       reacq_full,
    input logic       reacq_take,
    input logic       busy,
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

  // a host job leaves only a queue that holds one
  a_start_level :
  assert property (@(posedge clk) disable iff (!rst_n) job_start && !job_reacq |-> level != 4'd0)
  else $error("dgn_acq_jobs: job started from an empty queue");

  // a refused push leaves the queue as it was and takes no row
  a_refused_level :
  assert property (@(posedge clk) disable iff (!rst_n) pushing && !accepted |=> $stable(level))
  else $error("dgn_acq_jobs: a refused job changed the queue level");

  a_refused_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pushing |=> refused == !$past(accepted))
  else $error("dgn_acq_jobs: refusal event does not match the verdict");

  // a channel's request is taken only while no job runs or drains
  a_reacq_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reacq_take |-> !busy)
  else $error("dgn_acq_jobs: channel request taken while a job runs");

  // ready only with room for a whole request, which is five words long
  a_reacq_room :
  assert property (@(posedge clk) disable iff (!rst_n) reacq_ready |-> !reacq_full)
  else $error("dgn_acq_jobs: request ready while the slot holds one");

  a_reacq_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    reacq_valid && reacq_ready |-> reacq_last == (reacq_word == `DGN_REACQ_WORDS - 1))
  else $error("dgn_acq_jobs: request last on word %0d", reacq_word);

  // once the header is taken, the words follow one a clock
  a_reacq_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    reacq_valid && reacq_ready && !reacq_last |=> reacq_valid)
  else $error("dgn_acq_jobs: gap in a request stream");

  // a request is acted on only after its last word
  a_reacq_whole :
  assert property (@(posedge clk) disable iff (!rst_n) reacq_take |-> reacq_full)
  else $error("dgn_acq_jobs: channel request taken before its last word");

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 4'd15)
  else $error("dgn_acq_jobs: queue level above 15");

endmodule

bind dgn_acq_jobs dgn_acq_jobs_checker u_acq_jobs_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_valid  (s_cfg_valid),
    .cfg_ack    (s_cfg_ack),
    .level      (level_reg),
    .job_start  (job_start),
    .job_reacq  (job_reacq),
    .reacq_valid(s_reacq_valid),
    .reacq_ready(s_reacq_ready),
    .reacq_last (s_reacq_last),
    .reacq_word (word_reg),
    .reacq_full (request_full_reg),
    .reacq_take (state_reg == STATE_REACQ),
    .busy       (busy),
    .pushing    (state_reg == STATE_PUSH),
    .accepted   (copy_reg),
    .refused    (refused_event)
);
