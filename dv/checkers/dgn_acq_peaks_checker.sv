module dgn_acq_peaks_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        take,
    input logic        climbing,
    input logic [ 1:0] step,
    input logic        sending,
    input logic [ 3:0] full,
    input logic [31:0] energy_0,
    input logic [31:0] energy_1,
    input logic [31:0] energy_2,
    input logic [31:0] energy_3
);

  // the one comparator serves one candidate at a time
  a_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !climbing || step == 2'd0)
  else $error("dgn_acq_peaks: a cell arrived during the climb of the one before");

  // between insertions and outside a record the ranks are in order, full
  // ranks above empty ones
  wire settled = !climbing && !sending;

  a_full_above_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |-> (full[1] -> full[0]) && (full[2] -> full[1]) && (full[3] -> full[2]))
  else $error("dgn_acq_peaks: an empty rank above a full one, %b", full);

  a_rank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |-> (!full[1] || energy_0 >= energy_1) && (!full[2] || energy_1 >= energy_2) &&
      (!full[3] || energy_2 >= energy_3))
  else $error("dgn_acq_peaks: ranks out of order");

endmodule

bind dgn_acq_peaks dgn_acq_peaks_checker u_acq_peaks_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .take    (take),
    .climbing(climbing_reg),
    .step    (step_reg),
    .sending (sending_reg),
    .full    (full_reg),
    .energy_0(energy_reg[0]),
    .energy_1(energy_reg[1]),
    .energy_2(energy_reg[2]),
    .energy_3(energy_reg[3])
);
