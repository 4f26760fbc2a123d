`include "dgn_defs.vh"

module dgn_host_port #(
    parameter LANES  = `DGN_LANES,
    parameter ENGINE = 1
) (
    input wire clk,
    input wire rst_n,

    // apb
    input  wire                   s_apb_psel,
    input  wire                   s_apb_penable,
    input  wire                   s_apb_pwrite,
    input  wire [`DGN_ADDR_W-1:0] s_apb_paddr,
    input  wire [`DGN_DATA_W-1:0] s_apb_pwdata,
    input  wire [            3:0] s_apb_pstrb,
    // protection is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`DGN_DATA_W-1:0] s_apb_prdata,
    output wire                   s_apb_pready,
    output wire                   s_apb_pslverr,
    output wire                   irq,

    // configuration bus
    output wire                   m_cfg_write,
    output wire [`DGN_ADDR_W-1:0] m_cfg_addr,
    output wire [`DGN_DATA_W-1:0] m_cfg_wdata,
    output wire                   m_cfg_front_valid,
    input  wire                   m_cfg_front_ack,
    input  wire                   m_cfg_front_error,
    input  wire [`DGN_DATA_W-1:0] m_cfg_front_rdata,
    output wire                   m_cfg_seq_valid,
    input  wire                   m_cfg_seq_ack,
    input  wire                   m_cfg_seq_error,
    input  wire [`DGN_DATA_W-1:0] m_cfg_seq_rdata,
    output wire                   m_cfg_loop_valid,
    input  wire                   m_cfg_loop_ack,
    input  wire                   m_cfg_loop_error,
    input  wire [`DGN_DATA_W-1:0] m_cfg_loop_rdata,
    output wire                   m_cfg_engine_valid,
    input  wire                   m_cfg_engine_ack,
    input  wire                   m_cfg_engine_error,
    input  wire [`DGN_DATA_W-1:0] m_cfg_engine_rdata,

    // global configuration
    output wire [      `DGN_LFSR_W-1:0] data_taps_a,
    output wire [      `DGN_LFSR_W-1:0] data_taps_b,
    output wire [      `DGN_LFSR_W-1:0] pilot_taps_a,
    output wire [      `DGN_LFSR_W-1:0] pilot_taps_b,
    output wire [      `DGN_CHIP_W-1:0] code_length,
    output wire [      `DGN_CHIP_W-1:0] short_cycle,
    output wire [       `DGN_SEC_W-1:0] sec_data,
    output wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    output wire [       `DGN_SEC_W-1:0] sec_pilot,
    output wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,
    output wire [      `DGN_RATE_W-1:0] code_nominal,

    // frame bus
    input  wire                       s_frame_valid,
    input  wire                       s_frame_tic,
    input  wire [`DGN_POSITION_W-1:0] s_frame_position,
    input  wire [  `DGN_PERIOD_W-1:0] s_frame_period,
    output wire                       tic_block,

    // tic readout from the lanes
    input  wire [                 LANES-1:0] s_tic_valid,
    output wire [                 LANES-1:0] s_tic_ready,
    input  wire [     LANES*`DGN_SLOT_W-1:0] s_tic_channel,
    input  wire [                 LANES-1:0] s_tic_active,
    input  wire [                 LANES-1:0] s_tic_last,
    input  wire [     LANES*`DGN_CHIP_W-1:0] s_tic_chip,
    input  wire [    LANES*`DGN_PHASE_W-1:0] s_tic_fraction,
    input  wire [    LANES*`DGN_PHASE_W-1:0] s_tic_phase,
    input  wire [   LANES*`DGN_CYCLES_W-1:0] s_tic_cycles,
    input  wire [LANES*`DGN_SEC_INDEX_W-1:0] s_tic_data_index,
    input  wire [LANES*`DGN_SEC_INDEX_W-1:0] s_tic_pilot_index,
    input  wire [   LANES*`DGN_SYMBOL_W-1:0] s_tic_symbols,
    input  wire [      LANES*`DGN_GEN_W-1:0] s_tic_generation,

    // record streams
    input  wire                   s_seq_rec_valid,
    output wire                   s_seq_rec_ready,
    input  wire [`DGN_DATA_W-1:0] s_seq_rec_data,
    input  wire                   s_seq_rec_last,
    input  wire                   s_engine_rec_valid,
    output wire                   s_engine_rec_ready,
    input  wire [`DGN_DATA_W-1:0] s_engine_rec_data,
    input  wire                   s_engine_rec_last,

    // events
    input wire             sample_drop_event,
    input wire             sample_gap_event,
    input wire             tic_overrun_event,
    input wire [LANES-1:0] dump_overrun_event,
    input wire [LANES-1:0] loop_late_event,
    input wire             state_change_event,
    input wire             lock_change_event,
    input wire             missed_arm_event,
    input wire             search_done_event,
    input wire             search_skip_event,
    input wire             job_refused_event
);

  localparam UNIT_FRONT = 0;
  localparam UNIT_SEQ = 1;
  localparam UNIT_LOOP = 2;
  localparam UNIT_ENGINE = 3;

  localparam SOURCES = 3;
  localparam SOURCE_SEQ = 0;
  localparam SOURCE_LATCH = 1;
  localparam SOURCE_ENGINE = 2;

  localparam FIFO_ADDR_W = 10;

  // configuration bus
  wire [                    3:0] cfg_valid;

  // interrupt and counters
  wire [         `DGN_IRQ_W-1:0] irq_events;
  wire [         `DGN_IRQ_W-1:0] irq_status;
  wire [         `DGN_IRQ_W-1:0] irq_enable;
  wire                           irq_status_write;
  wire                           irq_enable_write;
  wire [        `DGN_DATA_W-1:0] record_drops;
  wire [        `DGN_DATA_W-1:0] sample_drops;
  wire [        `DGN_DATA_W-1:0] dump_losses;
  wire                           record_drops_clear;
  wire                           sample_drops_clear;
  wire                           dump_losses_clear;
  wire                           tic_latched;
  reg                            tic_latched_reg;
  wire                           latch_busy;

  // records and output fifo
  wire                           latch_rec_valid;
  wire                           latch_rec_ready;
  wire [        `DGN_DATA_W-1:0] latch_rec_data;
  wire                           latch_rec_last;
  wire [            SOURCES-1:0] rec_valid;
  wire [            SOURCES-1:0] rec_ready;
  wire [SOURCES*`DGN_DATA_W-1:0] rec_data;
  wire [            SOURCES-1:0] rec_last;
  wire                           record_drop;
  wire                           fifo_write;
  wire [        `DGN_DATA_W-1:0] fifo_write_data;
  wire                           fifo_pop;
  wire                           fifo_head_valid;
  wire [        `DGN_DATA_W-1:0] fifo_head_data;
  wire [   `DGN_OUT_LEVEL_W-1:0] fifo_level;
  wire [   `DGN_OUT_LEVEL_W-1:0] fifo_room;
  wire [   `DGN_OUT_LEVEL_W-1:0] fifo_threshold;

  dgn_apb_regs #(
      .LANES (LANES),
      .ENGINE(ENGINE)
  ) u_apb_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_cfg_write(m_cfg_write),
      .m_cfg_addr(m_cfg_addr),
      .m_cfg_wdata(m_cfg_wdata),
      .m_cfg_valid(cfg_valid),
      .m_cfg_ack({m_cfg_engine_ack, m_cfg_loop_ack, m_cfg_seq_ack, m_cfg_front_ack}),
      .m_cfg_error({m_cfg_engine_error, m_cfg_loop_error, m_cfg_seq_error, m_cfg_front_error}),
      .m_cfg_rdata({m_cfg_engine_rdata, m_cfg_loop_rdata, m_cfg_seq_rdata, m_cfg_front_rdata}),
      .data_taps_a(data_taps_a),
      .data_taps_b(data_taps_b),
      .pilot_taps_a(pilot_taps_a),
      .pilot_taps_b(pilot_taps_b),
      .code_length(code_length),
      .short_cycle(short_cycle),
      .sec_data(sec_data),
      .sec_data_length(sec_data_length),
      .sec_pilot(sec_pilot),
      .sec_pilot_length(sec_pilot_length),
      .code_nominal(code_nominal),
      .fifo_threshold(fifo_threshold),
      .s_frame_position(s_frame_position),
      .s_frame_period(s_frame_period),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .record_drops(record_drops),
      .sample_drops(sample_drops),
      .dump_losses(dump_losses),
      .irq_status_write(irq_status_write),
      .irq_enable_write(irq_enable_write),
      .record_drops_clear(record_drops_clear),
      .sample_drops_clear(sample_drops_clear),
      .dump_losses_clear(dump_losses_clear),
      .fifo_head_valid(fifo_head_valid),
      .fifo_head_data(fifo_head_data),
      .fifo_level(fifo_level),
      .fifo_pop(fifo_pop)
  );

  assign m_cfg_front_valid  = cfg_valid[UNIT_FRONT];
  assign m_cfg_seq_valid    = cfg_valid[UNIT_SEQ];
  assign m_cfg_loop_valid   = cfg_valid[UNIT_LOOP];
  assign m_cfg_engine_valid = cfg_valid[UNIT_ENGINE];

  dgn_meas_latch #(
      .LANES(LANES)
  ) u_meas_latch (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_frame_valid    (s_frame_valid),
      .s_frame_tic      (s_frame_tic),
      .s_frame_position (s_frame_position),
      .s_frame_period   (s_frame_period[`DGN_PERIOD_LOW_W-1:0]),
      .tic_block        (latch_busy),
      .s_tic_valid      (s_tic_valid),
      .s_tic_ready      (s_tic_ready),
      .s_tic_channel    (s_tic_channel),
      .s_tic_active     (s_tic_active),
      .s_tic_last       (s_tic_last),
      .s_tic_chip       (s_tic_chip),
      .s_tic_fraction   (s_tic_fraction),
      .s_tic_phase      (s_tic_phase),
      .s_tic_cycles     (s_tic_cycles),
      .s_tic_data_index (s_tic_data_index),
      .s_tic_pilot_index(s_tic_pilot_index),
      .s_tic_symbols    (s_tic_symbols),
      .s_tic_generation (s_tic_generation),
      .m_rec_valid      (latch_rec_valid),
      .m_rec_ready      (latch_rec_ready),
      .m_rec_data       (latch_rec_data),
      .m_rec_last       (latch_rec_last),
      .tic_latched      (tic_latched)
  );

  // record sources
  assign rec_valid[SOURCE_SEQ] = s_seq_rec_valid;
  assign rec_valid[SOURCE_LATCH] = latch_rec_valid;
  assign rec_valid[SOURCE_ENGINE] = s_engine_rec_valid && (ENGINE != 0);
  assign rec_data[SOURCE_SEQ*`DGN_DATA_W+:`DGN_DATA_W] = s_seq_rec_data;
  assign rec_data[SOURCE_LATCH*`DGN_DATA_W+:`DGN_DATA_W] = latch_rec_data;
  assign rec_data[SOURCE_ENGINE*`DGN_DATA_W+:`DGN_DATA_W] = s_engine_rec_data;
  assign rec_last[SOURCE_SEQ] = s_seq_rec_last;
  assign rec_last[SOURCE_LATCH] = latch_rec_last;
  assign rec_last[SOURCE_ENGINE] = s_engine_rec_last;
  assign s_seq_rec_ready = rec_ready[SOURCE_SEQ];
  assign latch_rec_ready = rec_ready[SOURCE_LATCH];
  assign s_engine_rec_ready = rec_ready[SOURCE_ENGINE];

  dgn_record_arbiter #(
      .SOURCES(SOURCES)
  ) u_record_arbiter (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rec_valid    (rec_valid),
      .s_rec_ready    (rec_ready),
      .s_rec_data     (rec_data),
      .s_rec_last     (rec_last),
      .fifo_room      (fifo_room),
      .fifo_write     (fifo_write),
      .fifo_write_data(fifo_write_data),
      .record_drop    (record_drop)
  );

  dgn_out_fifo #(
      .DEPTH (`DGN_OUT_FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (fifo_write),
      .write_data(fifo_write_data),
      .pop       (fifo_pop),
      .head_valid(fifo_head_valid),
      .head_data (fifo_head_data),
      .level     (fifo_level),
      .room      (fifo_room)
  );

  // the arbiter writes a word one clock after taking it, so the flag and the
  // end of the block wait for the final observables word to land
  always @(posedge clk) begin
    if (!rst_n) begin
      tic_latched_reg <= 1'b0;
    end else begin
      tic_latched_reg <= tic_latched;
    end
  end

  assign tic_block = latch_busy || tic_latched_reg;

  // interrupt sources
  assign irq_events[`DGN_IRQ_FIFO_LEVEL] = fifo_level >= fifo_threshold;
  assign irq_events[`DGN_IRQ_FIFO_OVERFLOW] = record_drop;
  assign irq_events[`DGN_IRQ_SEARCH_DONE] = search_done_event;
  assign irq_events[`DGN_IRQ_TIC_LATCHED] = tic_latched_reg;
  assign irq_events[`DGN_IRQ_LOCK_CHANGE] = lock_change_event;
  assign irq_events[`DGN_IRQ_STATE_CHANGE] = state_change_event;
  assign irq_events[`DGN_IRQ_SAMPLE_OVERFLOW] = sample_drop_event;
  assign irq_events[`DGN_IRQ_SAMPLE_GAP] = sample_gap_event;
  assign irq_events[`DGN_IRQ_DUMP_OVERRUN] = |dump_overrun_event;
  assign irq_events[`DGN_IRQ_LOOP_LATE] = |loop_late_event;
  assign irq_events[`DGN_IRQ_TIC_OVERRUN] = tic_overrun_event;
  assign irq_events[`DGN_IRQ_MISSED_ARM] = missed_arm_event;
  assign irq_events[`DGN_IRQ_SEARCH_SKIP] = search_skip_event;
  assign irq_events[`DGN_IRQ_JOB_REFUSED] = job_refused_event;

  dgn_irq #(
      .LANES(LANES)
  ) u_irq (
      .clk               (clk),
      .rst_n             (rst_n),
      .events            (irq_events),
      .status_write      (irq_status_write),
      .enable_write      (irq_enable_write),
      .write_data        (m_cfg_wdata[`DGN_IRQ_W-1:0]),
      .status            (irq_status),
      .enable            (irq_enable),
      .irq               (irq),
      .record_drop       (record_drop),
      .sample_drop       (sample_drop_event),
      .dump_overrun      (dump_overrun_event),
      .record_drops_clear(record_drops_clear),
      .sample_drops_clear(sample_drops_clear),
      .dump_losses_clear (dump_losses_clear),
      .record_drops      (record_drops),
      .sample_drops      (sample_drops),
      .dump_losses       (dump_losses)
  );

endmodule
