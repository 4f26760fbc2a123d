`include "dgn_defs.vh"
`include "dgn_loop_steps.vh"

module dgn_loop_proc #(
    parameter CHANNELS = `DGN_CHANNELS,
    parameter LANES    = `DGN_LANES
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [        `DGN_RATE_W-1:0] code_nominal,
    input wire [CHANNELS*`DGN_GEN_W-1:0] channel_generation,
    input wire                           command_held,
    input wire [     `DGN_CHANNEL_W-1:0] command_channel,

    input  wire                   s_cfg_valid,
    input  wire                   s_cfg_write,
    input  wire [`DGN_ADDR_W-1:0] s_cfg_addr,
    input  wire [`DGN_DATA_W-1:0] s_cfg_wdata,
    output wire                   s_cfg_ack,
    output wire                   s_cfg_error,
    output wire [`DGN_DATA_W-1:0] s_cfg_rdata,

    input  wire                   s_job_valid,
    output wire                   s_job_ready,
    input  wire [`DGN_WORD_W-1:0] s_job_data,
    input  wire                   s_job_last,

    output wire [            LANES-1:0] m_rate_valid,
    input  wire [            LANES-1:0] m_rate_ready,
    output wire [      `DGN_SLOT_W-1:0] m_rate_slot,
    output wire [       `DGN_GEN_W-1:0] m_rate_generation,
    output wire [      `DGN_RATE_W-1:0] m_rate_carrier,
    output wire [      `DGN_RATE_W-1:0] m_rate_code,
    output wire [`DGN_PERIOD_LOW_W-1:0] m_rate_period,

    output wire                         m_result_valid,
    input  wire                         m_result_ready,
    output wire [   `DGN_CHANNEL_W-1:0] m_result_channel,
    output wire [       `DGN_GEN_W-1:0] m_result_generation,
    output wire [      `DGN_RATE_W-1:0] m_result_carrier_rate,
    output wire [      `DGN_RATE_W-1:0] m_result_code_rate,
    output wire [`DGN_PERIOD_LOW_W-1:0] m_result_period,
    output wire                         m_result_lock,
    output wire                         m_result_lock_change,
    output wire [       `DGN_CN0_W-1:0] m_result_cn0,

    output wire                      commit_valid,
    output wire [`DGN_CHANNEL_W-1:0] commit_channel
);

  localparam ADDR_W = `DGN_CHANNEL_W + 5;
  localparam DATA_W = `DGN_DATA_W;

  // job words into the job area of the state memory
  wire rx_write;
  wire [ADDR_W-1:0] rx_addr;
  wire [DATA_W-1:0] rx_wdata;
  wire job_queued;
  wire job_slot;
  wire job_done;
  wire receive_busy;

  dgn_loop_receive #(
      .ADDR_W(ADDR_W)
  ) u_receive (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_job_valid(s_job_valid),
      .s_job_ready(s_job_ready),
      .s_job_data (s_job_data),
      .s_job_last (s_job_last),
      .ram_write  (rx_write),
      .ram_addr   (rx_addr),
      .ram_wdata  (rx_wdata),
      .job_queued (job_queued),
      .job_slot   (job_slot),
      .job_done   (job_done),
      .busy       (receive_busy)
  );

  // state memory, shared with the host window
  wire ram_request;
  wire ram_priority;
  wire ram_write;
  wire ram_fill_check;
  wire [ADDR_W-1:0] ram_addr;
  wire [DATA_W-1:0] ram_wdata;
  wire ram_grant;
  wire [DATA_W-1:0] ram_rdata;

  dgn_loop_regs #(
      .CHANNELS(CHANNELS),
      .ADDR_W  (ADDR_W)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_cfg_valid       (s_cfg_valid),
      .s_cfg_write       (s_cfg_write),
      .s_cfg_addr        (s_cfg_addr),
      .s_cfg_wdata       (s_cfg_wdata),
      .s_cfg_ack         (s_cfg_ack),
      .s_cfg_error       (s_cfg_error),
      .s_cfg_rdata       (s_cfg_rdata),
      .rx_write          (rx_write),
      .rx_addr           (rx_addr),
      .rx_wdata          (rx_wdata),
      .job_ram_request   (ram_request),
      .job_ram_priority  (ram_priority),
      .job_ram_write     (ram_write),
      .job_ram_fill_check(ram_fill_check),
      .job_ram_addr      (ram_addr),
      .job_ram_wdata     (ram_wdata),
      .job_ram_grant     (ram_grant),
      .ram_rdata         (ram_rdata)
  );

  // step sequence
  wire [`DGN_LOOP_STEP_W-1:0] step;
  wire proceed;
  wire fold_pilot;
  wire read_valid;
  wire read_zero;
  wire h_flag;
  wire [DATA_W-1:0] lock_word;
  wire [`DGN_GEN_W-1:0] generation;
  wire [4:0] loop_count;
  wire [DATA_W-1:0] data;
  wire acc_negative;
  wire [31:0] acc_low;
  wire [`DGN_RATE_W-1:0] acc_clamped;
  wire [7:0] h_count;
  wire [DATA_W-1:0] e_value;
  wire cordic_busy;
  wire drained;

  // job activity, read only by the bound checker and the unit testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire job_running;
  wire job_idle = !receive_busy && !job_running;
  /* verilator lint_on UNUSEDSIGNAL */

  dgn_loop_control #(
      .CHANNELS(CHANNELS),
      .LANES   (LANES),
      .ADDR_W  (ADDR_W)
  ) u_control (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_queued           (job_queued),
      .job_slot             (job_slot),
      .job_done             (job_done),
      .channel_generation   (channel_generation),
      .command_held         (command_held),
      .command_channel      (command_channel),
      .commit_valid         (commit_valid),
      .commit_channel       (commit_channel),
      .ram_request          (ram_request),
      .ram_priority         (ram_priority),
      .ram_write            (ram_write),
      .ram_fill_check       (ram_fill_check),
      .ram_addr             (ram_addr),
      .ram_grant            (ram_grant),
      .step_reg             (step),
      .proceed              (proceed),
      .fold_pilot           (fold_pilot),
      .read_valid_reg       (read_valid),
      .read_zero_reg        (read_zero),
      .h_reg                (h_flag),
      .lock_word            (lock_word),
      .generation           (generation),
      .loop_reg             (loop_count),
      .data                 (data),
      .acc_negative         (acc_negative),
      .acc_low              (acc_low),
      .acc_clamped          (acc_clamped),
      .h_count              (h_count),
      .e_value              (e_value),
      .cordic_busy          (cordic_busy),
      .drained              (drained),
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
      .running              (job_running)
  );

  dgn_loop_datapath u_datapath (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (step),
      .proceed     (proceed),
      .fold_pilot  (fold_pilot),
      .code_nominal(code_nominal),
      .ram_rdata   (ram_rdata),
      .read_valid  (read_valid),
      .read_zero   (read_zero),
      .h_flag      (h_flag),
      .lock_word   (lock_word),
      .generation  (generation),
      .loop_count  (loop_count),
      .data        (data),
      .acc_negative(acc_negative),
      .acc_low     (acc_low),
      .acc_clamped (acc_clamped),
      .write_data  (ram_wdata),
      .h_count     (h_count),
      .e_value     (e_value),
      .cordic_busy (cordic_busy),
      .drained     (drained)
  );

endmodule
