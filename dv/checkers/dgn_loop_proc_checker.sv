`include "dgn_defs.vh"
`include "dgn_loop_steps.vh"

module dgn_loop_proc_checker #(
    parameter CHANNELS   = `DGN_CHANNELS,
    parameter LANES      = `DGN_LANES,
    parameter JOB_CLOCKS = 1000,
    parameter CFG_CLOCKS = 48,
    parameter PENDING    = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_cfg_valid,
    input logic                   s_cfg_write,
    input logic [`DGN_ADDR_W-1:0] s_cfg_addr,
    input logic [`DGN_DATA_W-1:0] s_cfg_wdata,
    input logic                   s_cfg_ack,

    input logic                   s_job_valid,
    input logic                   s_job_ready,
    input logic [`DGN_WORD_W-1:0] s_job_data,
    input logic                   s_job_last,

    input logic [            LANES-1:0] m_rate_valid,
    input logic [            LANES-1:0] m_rate_ready,
    input logic [      `DGN_SLOT_W-1:0] m_rate_slot,
    input logic [       `DGN_GEN_W-1:0] m_rate_generation,
    input logic [      `DGN_RATE_W-1:0] m_rate_carrier,
    input logic [      `DGN_RATE_W-1:0] m_rate_code,
    input logic [`DGN_PERIOD_LOW_W-1:0] m_rate_period,

    input logic                         m_result_valid,
    input logic                         m_result_ready,
    input logic [   `DGN_CHANNEL_W-1:0] m_result_channel,
    input logic [       `DGN_GEN_W-1:0] m_result_generation,
    input logic [      `DGN_RATE_W-1:0] m_result_carrier_rate,
    input logic [      `DGN_RATE_W-1:0] m_result_code_rate,
    input logic [`DGN_PERIOD_LOW_W-1:0] m_result_period,
    input logic                         m_result_lock,
    input logic                         m_result_lock_change,
    input logic [       `DGN_CN0_W-1:0] m_result_cn0,

    input logic [CHANNELS*`DGN_GEN_W-1:0] channel_generation,

    input logic job_running,
    input logic job_idle,

    input logic [`DGN_LOOP_STEP_W-1:0] step,
    input logic                        proceed,
    input logic                        command_held,
    input logic [  `DGN_CHANNEL_W-1:0] command_channel,
    input logic                        commit_valid,
    input logic [  `DGN_CHANNEL_W-1:0] commit_channel
);

  localparam PTR_W = $clog2(PENDING);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire word_fire = s_job_valid && s_job_ready;
  wire rate_any = |m_rate_valid;
  wire rate_fire = |(m_rate_valid & m_rate_ready);
  wire result_fire = m_result_valid && m_result_ready;
  wire downstream_stall = (rate_any && !rate_fire) || (m_result_valid && !m_result_ready);

  // lane of the rate write
  logic [`DGN_CHANNEL_W-1:0] rate_channel;
  always_comb begin
    rate_channel = {{(`DGN_CHANNEL_W - `DGN_SLOT_W) {1'b0}}, m_rate_slot};
    for (int lane = 0; lane < LANES; lane++)
    if (m_rate_valid[lane]) rate_channel[`DGN_CHANNEL_W-1:`DGN_SLOT_W] = lane;
  end

  // job words, header first, one a clock after it
  logic in_job;
  logic [4:0] word_index;
  logic [4:0] job_words;
  logic [1:0] ready_low;
  wire [`DGN_JOB_TYPE_W-1:0] header_type = s_job_data[`DGN_JOB_HDR_TYPE];
  wire [4:0] header_words = (header_type == `DGN_JOB_FLL) ? `DGN_JOB_FLL_WORDS :
      (header_type == `DGN_JOB_TRACK || header_type == `DGN_JOB_COSTAS ||
       header_type == `DGN_JOB_COAST) ? `DGN_JOB_SUM_WORDS :
      (header_type == `DGN_JOB_INIT) ? `DGN_JOB_INIT_WORDS : 5'd1;
  wire [4:0] words_now = in_job ? job_words : header_words;
  wire [4:0] index_now = in_job ? word_index : 5'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job     <= 1'b0;
      word_index <= '0;
      job_words  <= '0;
      ready_low  <= '0;
    end else begin
      if (word_fire) begin
        in_job     <= !s_job_last;
        word_index <= index_now + 1'b1;
        if (!in_job) job_words <= header_words;
      end
      ready_low <= (in_job && !s_job_ready) ? ready_low + 1'b1 : 2'd0;
    end
  end

  job_header_when_ready :
  assert property (s_job_valid && !in_job |-> s_job_ready);

  job_words_back_to_back :
  assert property (in_job |-> s_job_valid);

  job_word_stable :
  assert property (s_job_valid && !s_job_ready |=> $stable({s_job_data, s_job_last}));

  job_last_at_length :
  assert property (word_fire |-> s_job_last == (index_now == words_now - 1'b1));

  job_type_known :
  assert property (word_fire && !in_job |-> header_type <= `DGN_JOB_COAST);

  job_ready_low_short :
  assert property (ready_low < 2'd3);

  // rate writes and results
  rate_one_lane :
  assert property ($onehot0(m_rate_valid));

  rate_stable :
  assert property (rate_any && !rate_fire |=> $stable(
      {m_rate_valid, m_rate_slot, m_rate_generation, m_rate_carrier, m_rate_code, m_rate_period}
  ));

  result_stable :
  assert property (m_result_valid && !m_result_ready |=> m_result_valid && $stable(
      {
        m_result_channel,
        m_result_generation,
        m_result_carrier_rate,
        m_result_code_rate,
        m_result_period,
        m_result_lock,
        m_result_lock_change,
        m_result_cn0
      }
  ));

  cfg_stable :
  assert property (s_cfg_valid && !s_cfg_ack |=> s_cfg_valid && $stable(
      {s_cfg_write, s_cfg_addr, s_cfg_wdata}
  ));

  cfg_ack_with_valid :
  assert property (s_cfg_ack |-> s_cfg_valid);

  cfg_ack_pulse :
  assert property (s_cfg_ack |=> !s_cfg_ack);

  // Jobs run in arrival order, so a job's generation test and the lock it starts from follow
  // from the headers before it. Jobs with outputs wait in a list for their rate write and result.
  // A job whose channel has since moved to a newer generation may end without them, and leaves
  // the list when it ends.
  logic [`DGN_GEN_W-1:0] generation[CHANNELS];
  logic [CHANNELS-1:0] started;
  logic [CHANNELS-1:0] cleared;
  logic [CHANNELS-1:0] locked;
  logic [`DGN_CHANNEL_W-1:0] pending_channel[PENDING];
  logic [`DGN_GEN_W-1:0] pending_generation[PENDING];
  logic [`DGN_PERIOD_LOW_W-1:0] pending_period[PENDING];
  logic [PENDING-1:0] pending_track;
  logic [PENDING-1:0] pending_cleared;
  logic [PENDING-1:0] pending_started;
  logic [PENDING-1:0] pending_moved;
  logic [7:0] pending_number[PENDING];
  logic [7:0] headers;
  logic [7:0] endings;
  logic running_before;
  logic [PTR_W:0] head;
  logic [PTR_W:0] tail;
  logic rate_seen;
  logic [`DGN_RATE_W-1:0] rate_carrier_seen;
  logic [`DGN_RATE_W-1:0] rate_code_seen;

  wire [`DGN_CHANNEL_W-1:0] header_channel = s_job_data[`DGN_JOB_HDR_CHANNEL];
  wire [`DGN_GEN_W-1:0] header_generation = s_job_data[`DGN_JOB_HDR_GENERATION];
  wire header_fire = word_fire && !in_job;
  wire header_loop = header_type == `DGN_JOB_TRACK || header_type == `DGN_JOB_FLL ||
      header_type == `DGN_JOB_COSTAS || header_type == `DGN_JOB_COAST;
  wire header_sets = header_type == `DGN_JOB_INIT || header_type == `DGN_JOB_STOP ||
      header_type == `DGN_JOB_RESUME;
  wire header_clears = header_type == `DGN_JOB_INIT || header_type == `DGN_JOB_RESUME;
  wire header_outputs = header_loop && generation[header_channel] == header_generation;
  wire [PTR_W-1:0] head_index = head[PTR_W-1:0];
  wire [PTR_W-1:0] tail_index = tail[PTR_W-1:0];
  wire waiting = head != tail;
  wire [`DGN_CHANNEL_W-1:0] head_channel = pending_channel[head_index];
  wire head_track = pending_track[head_index];
  wire lock_before = pending_cleared[head_index] ? 1'b0 : locked[head_channel];

  function automatic logic generation_moved(input logic [`DGN_CHANNEL_W-1:0] channel,
                                            input logic [`DGN_GEN_W-1:0] job_generation);
    generation_moved = channel_generation[channel*`DGN_GEN_W+:`DGN_GEN_W] != job_generation;
  endfunction

  // a job has ended once as many jobs have ended as were taken before it, and one more
  wire job_end = running_before && !job_running;
  wire [7:0] endings_now = endings + {7'd0, job_end};
  wire [7:0] head_age = endings_now - pending_number[head_index];
  wire head_ended = (head_age != 8'd0) && !head_age[7];
  wire head_dropped = waiting && head_ended && !result_fire &&
      (pending_moved[head_index] || generation_moved(head_channel, pending_generation[head_index]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) generation[channel] <= '0;
      started           <= '0;
      cleared           <= '0;
      locked            <= '0;
      pending_track     <= '0;
      pending_cleared   <= '0;
      pending_started   <= '0;
      pending_moved     <= '0;
      headers           <= '0;
      endings           <= '0;
      running_before    <= 1'b0;
      head              <= '0;
      tail              <= '0;
      rate_seen         <= 1'b0;
      rate_carrier_seen <= '0;
      rate_code_seen    <= '0;
    end else begin
      running_before <= job_running;
      endings        <= endings_now;
      for (int k = 0; k < PENDING; k++)
      if (generation_moved(pending_channel[k], pending_generation[k])) pending_moved[k] <= 1'b1;
      if (header_fire) begin
        headers <= headers + 1'b1;
        if (header_sets) generation[header_channel] <= header_generation;
        if (header_type == `DGN_JOB_INIT) started[header_channel] <= 1'b1;
        if (header_clears) cleared[header_channel] <= 1'b1;
        if (header_outputs) begin
          pending_channel[tail_index]    <= header_channel;
          pending_generation[tail_index] <= header_generation;
          pending_period[tail_index]     <= s_job_data[`DGN_JOB_HDR_PERIOD];
          pending_track[tail_index]      <= header_type == `DGN_JOB_TRACK;
          pending_cleared[tail_index]    <= cleared[header_channel];
          pending_started[tail_index]    <= started[header_channel];
          pending_moved[tail_index]      <= generation_moved(header_channel, header_generation);
          pending_number[tail_index]     <= headers;
          cleared[header_channel]        <= 1'b0;
          tail                           <= tail + 1'b1;
        end
      end
      if (rate_fire) begin
        rate_seen         <= 1'b1;
        rate_carrier_seen <= m_rate_carrier;
        rate_code_seen    <= m_rate_code;
      end
      if (result_fire) begin
        rate_seen <= 1'b0;
        head      <= head + 1'b1;
        if (head_track) locked[head_channel] <= m_result_lock;
        else if (pending_cleared[head_index]) locked[head_channel] <= 1'b0;
      end
      if (head_dropped) begin
        rate_seen <= 1'b0;
        head      <= head + 1'b1;
      end
    end
  end

  // the count is taken at the pointers' width, so a wrapped tail still counts right
  wire [PTR_W:0] pending_count = tail - head;

  pending_room :
  assert property (header_fire && header_outputs |-> pending_count < PENDING);

  rate_of_job :
  assert property (rate_fire |-> waiting && !rate_seen && rate_channel == head_channel &&
      m_rate_generation == pending_generation[head_index] &&
      m_rate_period == pending_period[head_index]);

  result_of_job :
  assert property (result_fire |-> waiting && rate_seen &&
      m_result_channel == head_channel &&
      m_result_generation == pending_generation[head_index] &&
      m_result_period == pending_period[head_index]);

  result_rates :
  assert property (result_fire |-> m_result_carrier_rate == rate_carrier_seen &&
      m_result_code_rate == rate_code_seen);

  // lock belongs to TRACK results only, and a change is a change against the last one
  pullin_unlocked :
  assert property (result_fire && !head_track |-> !m_result_lock && !m_result_lock_change);

  lock_change_flag :
  assert property (result_fire && head_track && pending_started[head_index] |->
      m_result_lock_change == (m_result_lock != lock_before));

  outputs_before_idle :
  assert property (job_idle |-> (!waiting || head_dropped) && !in_job);

  // the commit step waits out a command of the job's channel, and opens the window
  wire commit_step = step[`DGN_LOOP_MISC] == `DGN_LOOP_MISC_COMMIT;

  // a job that has seen its channel move closes its window and is dropped whatever it meets
  commit_after_command :
  assert property (proceed && commit_step && commit_valid |->
                   !(command_held && command_channel == commit_channel))
  else $error("dgn_loop_proc: commit of channel %0d during its command", commit_channel);

  commit_window_in_job :
  assert property (commit_valid |-> job_running);

  // time budgets, not counting clocks stalled downstream
  logic [$clog2(JOB_CLOCKS+1):0] job_clocks;
  logic [$clog2(CFG_CLOCKS+1):0] cfg_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_clocks <= '0;
      cfg_clocks <= '0;
    end else begin
      if (!job_running) job_clocks <= '0;
      else if (!downstream_stall) job_clocks <= job_clocks + 1'b1;
      if (!s_cfg_valid || s_cfg_ack) cfg_clocks <= '0;
      else cfg_clocks <= cfg_clocks + 1'b1;
    end
  end

  job_time :
  assert property (job_clocks < JOB_CLOCKS);

  cfg_time :
  assert property (cfg_clocks < CFG_CLOCKS);

endmodule

bind dgn_loop_proc dgn_loop_proc_checker #(
    .CHANNELS(CHANNELS),
    .LANES   (LANES)
) u_loop_proc_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_cfg_valid          (s_cfg_valid),
    .s_cfg_write          (s_cfg_write),
    .s_cfg_addr           (s_cfg_addr),
    .s_cfg_wdata          (s_cfg_wdata),
    .s_cfg_ack            (s_cfg_ack),
    .s_job_valid          (s_job_valid),
    .s_job_ready          (s_job_ready),
    .s_job_data           (s_job_data),
    .s_job_last           (s_job_last),
    .m_rate_valid         (m_rate_valid),
    .m_rate_ready         (m_rate_ready),
    .m_rate_slot          (m_rate_slot),
    .m_rate_generation    (m_rate_generation),
    .m_rate_carrier       (m_rate_carrier),
    .m_rate_code          (m_rate_code),
    .m_rate_period        (m_rate_period),
    .m_result_valid       (m_result_valid),
    .m_result_ready       (m_result_ready),
    .m_result_channel     (m_result_channel),
    .m_result_generation  (m_result_generation),
    .m_result_carrier_rate(m_result_carrier_rate),
    .m_result_code_rate   (m_result_code_rate),
    .m_result_period      (m_result_period),
    .m_result_lock        (m_result_lock),
    .m_result_lock_change (m_result_lock_change),
    .m_result_cn0         (m_result_cn0),
    .channel_generation   (channel_generation),
    .job_running          (job_running),
    .job_idle             (job_idle),
    .step                 (step),
    .proceed              (proceed),
    .command_held         (command_held),
    .command_channel      (command_channel),
    .commit_valid         (commit_valid),
    .commit_channel       (commit_channel)
);
