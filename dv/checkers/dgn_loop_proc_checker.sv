`include "dgn_defs.vh"

module dgn_loop_proc_checker #(
    parameter CHANNELS   = `DGN_CHANNELS,
    parameter JOB_CLOCKS = 1000,
    parameter CFG_CLOCKS = 48
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_cfg_valid,
    input logic                   s_cfg_write,
    input logic [`DGN_ADDR_W-1:0] s_cfg_addr,
    input logic [`DGN_DATA_W-1:0] s_cfg_wdata,
    input logic                   s_cfg_ack,

    input logic                            s_job_valid,
    input logic                            s_job_ready,
    input logic [     `DGN_JOB_TYPE_W-1:0] s_job_type,
    input logic [      `DGN_CHANNEL_W-1:0] s_job_channel,
    input logic [          `DGN_GEN_W-1:0] s_job_generation,
    input logic [    `DGN_JOB_FLAGS_W-1:0] s_job_flags,
    input logic [   `DGN_PERIOD_LOW_W-1:0] s_job_period,
    input logic [`DGN_COHERENT_SUMS_W-1:0] s_job_sums,
    input logic [    `DGN_HALF_SUMS_W-1:0] s_job_half_sums,
    input logic [         `DGN_RATE_W-1:0] s_job_init_carrier,
    input logic [         `DGN_RATE_W-1:0] s_job_init_code,

    input logic                         m_rate_valid,
    input logic                         m_rate_ready,
    input logic [   `DGN_CHANNEL_W-1:0] m_rate_channel,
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
    input logic [       `DGN_CN0_W-1:0] m_result_cn0
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire job_fire = s_job_valid && s_job_ready;
  wire rate_fire = m_rate_valid && m_rate_ready;
  wire result_fire = m_result_valid && m_result_ready;
  wire downstream_stall = (m_rate_valid && !m_rate_ready) || (m_result_valid && !m_result_ready);

  // handshake stability
  job_stable :
  assert property (s_job_valid && !s_job_ready |=> s_job_valid && $stable(
      {
        s_job_type,
        s_job_channel,
        s_job_generation,
        s_job_flags,
        s_job_period,
        s_job_sums,
        s_job_half_sums,
        s_job_init_carrier,
        s_job_init_code
      }
  ));

  rate_stable :
  assert property (m_rate_valid && !m_rate_ready |=> m_rate_valid && $stable(
      {m_rate_channel, m_rate_generation, m_rate_carrier, m_rate_code, m_rate_period}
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

  job_ready_with_valid :
  assert property (s_job_ready |-> s_job_valid);

  // outputs belong to the job on the port
  rate_of_job :
  assert property (m_rate_valid |-> s_job_valid && m_rate_channel == s_job_channel &&
      m_rate_generation == s_job_generation && m_rate_period == s_job_period);

  result_of_job :
  assert property (m_result_valid |-> s_job_valid && m_result_channel == s_job_channel &&
      m_result_generation == s_job_generation && m_result_period == s_job_period);

  result_rates :
  assert property (m_result_valid |-> m_result_carrier_rate == m_rate_carrier &&
      m_result_code_rate == m_rate_code);

  // one rate write, then one result, per current TRACK, FLL or COSTAS job
  logic [`DGN_GEN_W-1:0] generation[CHANNELS];
  logic [CHANNELS-1:0] started;
  logic [CHANNELS-1:0] locked;
  logic [1:0] rate_count;
  logic [1:0] result_count;
  logic [1:0] rate_count_next;
  logic [1:0] result_count_next;
  logic [$clog2(JOB_CLOCKS+1):0] job_clocks;
  logic [$clog2(CFG_CLOCKS+1):0] cfg_clocks;

  assign rate_count_next   = rate_count + rate_fire;
  assign result_count_next = result_count + result_fire;
  wire current = generation[s_job_channel] == s_job_generation;
  wire is_track = s_job_type == `DGN_JOB_TRACK;
  wire loop_type = is_track || s_job_type == `DGN_JOB_FLL || s_job_type == `DGN_JOB_COSTAS;
  wire sets_generation = s_job_type == `DGN_JOB_INIT || s_job_type == `DGN_JOB_STOP ||
      s_job_type == `DGN_JOB_RESUME;
  wire clears_lock = s_job_type == `DGN_JOB_INIT || s_job_type == `DGN_JOB_RESUME;
  wire track_current = loop_type && current;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) generation[channel] <= '0;
      started      <= '0;
      locked       <= '0;
      rate_count   <= '0;
      result_count <= '0;
    end else if (job_fire) begin
      if (sets_generation) generation[s_job_channel] <= s_job_generation;
      if (s_job_type == `DGN_JOB_INIT) started[s_job_channel] <= 1'b1;
      if (clears_lock) locked[s_job_channel] <= 1'b0;
      if (is_track && current) locked[s_job_channel] <= m_result_lock;
      rate_count   <= '0;
      result_count <= '0;
    end else begin
      rate_count   <= rate_count_next;
      result_count <= result_count_next;
    end
  end

  rate_once :
  assert property (rate_fire |-> rate_count == 0 && result_count == 0 && track_current);

  result_after_rate :
  assert property (result_fire |-> rate_count == 1 && result_count == 0 && track_current);

  // lock belongs to TRACK results, and a change is a change against the last one
  pullin_unlocked :
  assert property (m_result_valid && !is_track |-> !m_result_lock && !m_result_lock_change);

  lock_change_flag :
  assert property (m_result_valid && is_track && started[s_job_channel] |->
      m_result_lock_change == (m_result_lock != locked[s_job_channel]));

  job_outputs :
  assert property (job_fire |-> track_current ?
      (rate_count_next == 1 && result_count_next == 1) :
      (rate_count_next == 0 && result_count_next == 0));

  // time budgets, not counting clocks stalled downstream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_clocks <= '0;
      cfg_clocks <= '0;
    end else begin
      if (!s_job_valid || job_fire) job_clocks <= '0;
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
    .CHANNELS(CHANNELS)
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
    .s_job_type           (s_job_type),
    .s_job_channel        (s_job_channel),
    .s_job_generation     (s_job_generation),
    .s_job_flags          (s_job_flags),
    .s_job_period         (s_job_period),
    .s_job_sums           (s_job_sums),
    .s_job_half_sums      (s_job_half_sums),
    .s_job_init_carrier   (s_job_init_carrier),
    .s_job_init_code      (s_job_init_code),
    .m_rate_valid         (m_rate_valid),
    .m_rate_ready         (m_rate_ready),
    .m_rate_channel       (m_rate_channel),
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
    .m_result_cn0         (m_result_cn0)
);
