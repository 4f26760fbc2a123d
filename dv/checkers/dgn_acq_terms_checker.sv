module dgn_acq_terms_checker #(
    parameter int PAIR_W = 5,
    parameter int TAG_W  = 20
) (
    input logic              clk,
    input logic              rst_n,
    input logic              job_start,
    input logic              cancel,
    input logic              stop,
    input logic [       7:0] job_terms,
    input logic [       6:0] job_coherent,
    input logic              replay_valid,
    input logic              replay_ready,
    input logic [PAIR_W-1:0] replay_pair,
    input logic              replay_first_term,
    input logic              replay_block_first,
    input logic              replay_block_last,
    input logic [ TAG_W-1:0] replay_tag,
    input logic              skip_event,
    input logic              cell_valid,
    input logic [PAIR_W-1:0] cell_pair,
    input logic [ TAG_W-1:0] cell_tag,
    input logic              cell_taken
);

  localparam int SLOTS = 1 << PAIR_W;
  localparam int CELL_W = TAG_W - 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // request taken in the last clock, started unless the core skips it now
  logic              taken_q;
  logic [PAIR_W-1:0] pair_q;
  logic              first_term_q;
  logic              block_first_q;
  logic              block_last_q;
  logic [CELL_W-1:0] cell_q;

  always_ff @(posedge clk) begin
    taken_q       <= rst_n && replay_valid && replay_ready;
    pair_q        <= replay_pair;
    first_term_q  <= replay_first_term;
    block_first_q <= replay_block_first;
    block_last_q  <= replay_block_last;
    cell_q        <= replay_tag[CELL_W-1:0];
  end

  wire               started = taken_q && !skip_event;

  // per pair slot: captures of the open K block, terms since the cell's write,
  // the cell and the job that wrote it
  logic [       7:0] captures_q                       [SLOTS];
  logic [       7:0] terms_q                          [SLOTS];
  logic [CELL_W-1:0] block_cell_q                     [SLOTS];
  logic [CELL_W-1:0] term_cell_q                      [SLOTS];
  logic [ SLOTS-1:0] block_open_q;
  logic [ SLOTS-1:0] written_q;
  logic [ SLOTS-1:0] written_job_q;
  logic              job_q;
  logic              halted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_open_q <= '0;
      written_q    <= '0;
      job_q        <= 1'b0;
      halted_q     <= 1'b0;
    end else begin
      if (job_start) begin
        job_q    <= !job_q;
        halted_q <= 1'b0;
      end else if (stop || cancel) begin
        halted_q <= 1'b1;
      end

      if (started) begin
        captures_q[pair_q]   <= block_first_q ? 8'd1 : captures_q[pair_q] + 8'd1;
        block_open_q[pair_q] <= !block_last_q;
        if (block_first_q) begin
          block_cell_q[pair_q] <= cell_q;
          terms_q[pair_q]      <= first_term_q ? 8'd1 : terms_q[pair_q] + 8'd1;
          if (first_term_q) begin
            term_cell_q[pair_q]   <= cell_q;
            written_q[pair_q]     <= 1'b1;
            written_job_q[pair_q] <= job_q;
          end
        end
      end
    end
  end

  // a term is counted at the first capture of its K block
  a_block_whole :
  assert property (started && !block_first_q |->
      block_open_q[pair_q] && (block_cell_q[pair_q] == cell_q))
  else $error("dgn_acq_terms: capture of a K block without its first capture");

  a_block_captures :
  assert property (started && block_last_q |->
      (block_first_q ? 8'd1 : captures_q[pair_q] + 8'd1) == {1'b0, job_coherent})
  else $error("dgn_acq_terms: K block of a wrong capture count");

  a_term_adds :
  assert property (started && block_first_q && !first_term_q |->
      written_q[pair_q] && (written_job_q[pair_q] == job_q) && (term_cell_q[pair_q] == cell_q))
  else $error("dgn_acq_terms: term added onto a cell the group did not write");

  // the peak list takes a cell with exactly M terms of its own group and job
  a_cell_terms :
  assert property (cell_valid && cell_taken |->
      written_q[cell_pair] && (written_job_q[cell_pair] == job_q) &&
      (term_cell_q[cell_pair] == cell_tag[CELL_W-1:0]) && (terms_q[cell_pair] == job_terms))
  else $error("dgn_acq_terms: cell taken without exactly M terms of its group");

  a_no_cell_after_halt :
  assert property (cell_taken |-> !halted_q)
  else $error("dgn_acq_terms: cell of a stopped or cancelled job taken");

  c_skip :
  cover property (skip_event);

endmodule

bind dgn_acq_engine dgn_acq_terms_checker u_acq_terms_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_start         (job_start),
    .cancel            (withdraw),
    .stop              (stop),
    .job_terms         (u_sched.terms_reg),
    .job_coherent      (u_sched.coherent_reg),
    .replay_valid      (replay_valid),
    .replay_ready      (replay_ready),
    .replay_pair       (replay_pair),
    .replay_first_term (replay_first_term),
    .replay_block_first(replay_block_first),
    .replay_block_last (replay_block_last),
    .replay_tag        (replay_tag),
    .skip_event        (skip_event),
    .cell_valid        (cell_valid),
    .cell_pair         (cell_pair),
    .cell_tag          (cell_tag),
    .cell_taken        (u_peaks.take)
);
