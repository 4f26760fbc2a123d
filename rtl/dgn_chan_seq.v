`include "dgn_defs.vh"

module dgn_chan_seq #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [`DGN_PERIOD_LOW_W-1:0] s_frame_period,
    input wire [  `DGN_POSITION_W-1:0] s_frame_position,

    input wire [       `DGN_SEC_W-1:0] sec_data,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input wire [       `DGN_SEC_W-1:0] sec_pilot,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,

    input  wire                   s_cfg_valid,
    input  wire                   s_cfg_write,
    input  wire [`DGN_ADDR_W-1:0] s_cfg_addr,
    input  wire [`DGN_DATA_W-1:0] s_cfg_wdata,
    output wire                   s_cfg_ack,
    output wire                   s_cfg_error,
    output wire [`DGN_DATA_W-1:0] s_cfg_rdata,

    input  wire [                  LANES-1:0] s_dump_valid,
    output wire [                  LANES-1:0] s_dump_ready,
    input  wire [      LANES*`DGN_SLOT_W-1:0] s_dump_channel,
    input  wire [       LANES*`DGN_GEN_W-1:0] s_dump_generation,
    input  wire [                  LANES-1:0] s_dump_half,
    input  wire [ LANES*`DGN_DUMP_SUMS_W-1:0] s_dump_sums,
    input  wire [                  LANES-1:0] s_dump_data_chip,
    input  wire [                  LANES-1:0] s_dump_pilot_chip,
    input  wire [ LANES*`DGN_SEC_INDEX_W-1:0] s_dump_data_index,
    input  wire [ LANES*`DGN_SEC_INDEX_W-1:0] s_dump_pilot_index,
    input  wire [  LANES*`DGN_POSITION_W-1:0] s_dump_position,
    input  wire [LANES*`DGN_PERIOD_LOW_W-1:0] s_dump_period,

    input  wire [                  LANES-1:0] s_event_valid,
    output wire [                  LANES-1:0] s_event_ready,
    input  wire [LANES*`DGN_LANE_EVENT_W-1:0] s_event_type,
    input  wire [      LANES*`DGN_SLOT_W-1:0] s_event_channel,
    input  wire [       LANES*`DGN_GEN_W-1:0] s_event_generation,

    output wire [      LANES-1:0] m_ctl_valid,
    input  wire [      LANES-1:0] m_ctl_ready,
    output wire [`DGN_WORD_W-1:0] m_ctl_data,
    output wire                   m_ctl_last,

    output wire                   m_job_valid,
    input  wire                   m_job_ready,
    output wire [`DGN_WORD_W-1:0] m_job_data,
    output wire                   m_job_last,

    input  wire                         s_result_valid,
    output wire                         s_result_ready,
    input  wire [   `DGN_CHANNEL_W-1:0] s_result_channel,
    input  wire [       `DGN_GEN_W-1:0] s_result_generation,
    input  wire [      `DGN_RATE_W-1:0] s_result_carrier_rate,
    input  wire [      `DGN_RATE_W-1:0] s_result_code_rate,
    input  wire [`DGN_PERIOD_LOW_W-1:0] s_result_period,
    input  wire                         s_result_lock,
    input  wire                         s_result_lock_change,
    input  wire [       `DGN_CN0_W-1:0] s_result_cn0,

    output wire [LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] channel_generation,
    output wire                                      command_held,
    output wire [                `DGN_CHANNEL_W-1:0] command_channel,
    input  wire                                      commit_valid,
    input  wire [                `DGN_CHANNEL_W-1:0] commit_channel,

    output wire                   m_reacq_valid,
    input  wire                   m_reacq_ready,
    output wire [`DGN_WORD_W-1:0] m_reacq_data,
    output wire                   m_reacq_last,

    input  wire                       s_handoff_valid,
    output wire                       s_handoff_ready,
    input  wire [ `DGN_CHANNEL_W-1:0] s_handoff_channel,
    input  wire [     `DGN_GEN_W-1:0] s_handoff_generation,
    input  wire                       s_handoff_detected,
    input  wire [    `DGN_RATE_W-1:0] s_handoff_carrier_rate,
    input  wire [    `DGN_RATE_W-1:0] s_handoff_code_rate,
    input  wire [`DGN_ARM_TIME_W-1:0] s_handoff_arm_time,
    input  wire [  2*`DGN_LFSR_W-1:0] s_handoff_data_states,
    input  wire [  2*`DGN_LFSR_W-1:0] s_handoff_pilot_states,

    output wire                   m_rec_valid,
    input  wire                   m_rec_ready,
    output wire [`DGN_DATA_W-1:0] m_rec_data,
    output wire                   m_rec_last,

    output wire state_change_event,
    output wire lock_change_event,
    output wire missed_arm_event
);

  localparam CHANNELS = LANES * LANE_CHANNELS;
  localparam SLOT_BITS = (LANE_CHANNELS > 4) ? 3 : (LANE_CHANNELS > 2) ? 2 :
      (LANE_CHANNELS > 1) ? 1 : 0;

  localparam [2:0] KIND_EVENT = 3'd0;
  localparam [2:0] KIND_COMMAND = 3'd1;
  localparam [2:0] KIND_RATE = 3'd2;
  localparam [2:0] KIND_RESULT = 3'd3;
  localparam [2:0] KIND_DUMP = 3'd4;
  localparam [2:0] KIND_JOB = 3'd5;

  localparam [`DGN_SLOT_W-1:0] SLOT_MASK = LANE_CHANNELS[`DGN_SLOT_W-1:0] - 1'b1;

  function [`DGN_CHANNEL_W-1:0] lane_channel;
    input lane;
    input [`DGN_SLOT_W-1:0] slot;
    reg [`DGN_CHANNEL_W-1:0] base;
    begin
      base = lane ? LANE_CHANNELS[`DGN_CHANNEL_W-1:0] : {`DGN_CHANNEL_W{1'b0}};
      lane_channel = base | {1'b0, slot & SLOT_MASK};
    end
  endfunction

  // first channel of a request set after the one served last, in rotation
  function [`DGN_CHANNEL_W-1:0] rotation_pick;
    input [CHANNELS-1:0] request;
    input [`DGN_CHANNEL_W-1:0] last;
    reg [CHANNELS-1:0] after;
    integer n;
    begin
      for (n = 0; n < CHANNELS; n = n + 1) after[n] = request[n] && (n > last);
      if (after == {CHANNELS{1'b0}}) after = request;
      rotation_pick = {`DGN_CHANNEL_W{1'b0}};
      for (n = CHANNELS - 1; n >= 0; n = n - 1) begin
        if (after[n]) rotation_pick = n[`DGN_CHANNEL_W-1:0];
      end
    end
  endfunction

  // per-channel flops, the processor their one writer
  reg  [CHANNELS*`DGN_GEN_W-1:0] generation_reg;
  reg  [         CHANNELS*2-1:0] taken_reg;
  wire [         CHANNELS*2-1:0] commands_written;
  wire                           rate_write;
  wire [     `DGN_CHANNEL_W-1:0] rate_channel;
  reg  [           CHANNELS-1:0] rate_pending_reg;
  reg  [           CHANNELS-1:0] job_pending_reg;
  wire                           job_pending_write;
  wire                           job_pending_value;
  wire [           CHANNELS-1:0] written_known;

  // receivers' ready, registered so that no valid depends on a ready in the same clock
  reg  [              LANES-1:0] ctl_room_reg;
  reg                            job_room_reg;
  reg                            reacq_room_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_room_reg   <= {LANES{1'b0}};
      job_room_reg   <= 1'b0;
      reacq_room_reg <= 1'b0;
    end else begin
      ctl_room_reg   <= m_ctl_ready & ~m_ctl_valid;
      job_room_reg   <= m_job_ready && !m_job_valid;
      reacq_room_reg <= m_reacq_ready && !m_reacq_valid;
    end
  end

  // Host work waiting, with room at its lane. A channel's command waits while the loop
  // processor is at or past the commit step of a job of that channel, so the job's state
  // writes and its result share one generation. Its rate write waits behind the command, as
  // it does when both are ready.
  reg     [CHANNELS-1:0] command_pending;
  reg     [CHANNELS-1:0] command_ready;
  reg     [CHANNELS-1:0] host_ready;
  integer                c;

  always @(*) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      command_pending[c] = commands_written[c*2+:2] != taken_reg[c*2+:2];
      command_ready[c] = command_pending[c] &&
          !(commit_valid && (commit_channel == c[`DGN_CHANNEL_W-1:0]));
      host_ready[c] = ctl_room_reg[c/LANE_CHANNELS] &&
          (command_ready[c] || (rate_pending_reg[c] && !command_pending[c]));
    end
  end

  // A half dump of a channel whose loop job still waits for the loop processor is left at
  // the lane until that job has gone, because the half dump overwrites the job's sums.
  reg     [`DGN_CHANNEL_W-1:0] dump_channel[0:LANES-1];
  reg     [         LANES-1:0] half_waits;
  integer                      l;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      dump_channel[l] = lane_channel(l[0], s_dump_channel[l*`DGN_SLOT_W+:`DGN_SLOT_W]);
      half_waits[l] = s_dump_valid[l] && s_dump_half[l] && job_pending_reg[dump_channel[l]];
    end
  end

  // event arbiter: lane events, host work, results, then dumps
  wire                         proc_idle;
  wire                         event_done;
  reg                          held_reg;
  reg     [               2:0] kind_reg;
  reg     [`DGN_CHANNEL_W-1:0] channel_reg;
  reg                          lane_reg;
  reg     [`DGN_CHANNEL_W-1:0] host_last_reg;
  reg                          dump_last_reg;
  reg                          take;
  reg     [               2:0] take_kind;
  reg     [`DGN_CHANNEL_W-1:0] take_channel;
  reg                          take_lane;
  reg                          found;
  integer                      i;
  integer                      candidate;

  wire    [`DGN_CHANNEL_W-1:0] host_pick = rotation_pick(host_ready, host_last_reg);
  wire    [`DGN_CHANNEL_W-1:0] job_pick = rotation_pick(job_pending_reg, host_last_reg);

  always @(*) begin
    candidate = 0;
    take = 1'b0;
    take_kind = KIND_DUMP;
    take_channel = {`DGN_CHANNEL_W{1'b0}};
    take_lane = 1'b0;
    found = 1'b0;
    for (i = LANES - 1; i >= 0; i = i - 1) begin
      if (s_event_valid[i]) begin
        found = 1'b1;
        take_kind = KIND_EVENT;
        take_lane = i[0];
        take_channel = lane_channel(i[0], s_event_channel[i*`DGN_SLOT_W+:`DGN_SLOT_W]);
      end
    end
    // A command held back by a loop job's commit waits for that job's result, so a result
    // whose channel has a command waiting goes ahead of host work.
    if (!found && s_result_valid && command_pending[s_result_channel]) begin
      found = 1'b1;
      take_kind = KIND_RESULT;
      take_channel = s_result_channel;
    end
    if (!found && (host_ready != {CHANNELS{1'b0}})) begin
      found = 1'b1;
      take_channel = host_pick;
      take_kind = command_ready[host_pick] ? KIND_COMMAND : KIND_RATE;
    end
    if (!found && s_result_valid) begin
      found = 1'b1;
      take_kind = KIND_RESULT;
      take_channel = s_result_channel;
    end
    if (!found && job_room_reg) begin
      if (job_pending_reg != {CHANNELS{1'b0}}) begin
        found = 1'b1;
        take_channel = job_pick;
        take_kind = KIND_JOB;
      end
      for (i = LANES - 1; i >= 0; i = i - 1) begin
        if (half_waits[i]) begin
          found = 1'b1;
          take_channel = dump_channel[i];
          take_kind = KIND_JOB;
        end
      end
    end
    if (!found) begin
      for (i = LANES; i >= 1; i = i - 1) begin
        candidate = ({31'd0, dump_last_reg} + i) % LANES;
        if (s_dump_valid[candidate] && !half_waits[candidate]) begin
          found = 1'b1;
          take_kind = KIND_DUMP;
          take_lane = candidate[0];
          take_channel =
              lane_channel(candidate[0], s_dump_channel[candidate*`DGN_SLOT_W+:`DGN_SLOT_W]);
        end
      end
    end
    take = found && proc_idle && !held_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 1'b0;
      kind_reg <= KIND_EVENT;
      channel_reg <= {`DGN_CHANNEL_W{1'b0}};
      lane_reg <= 1'b0;
      host_last_reg <= CHANNELS - 1;
      dump_last_reg <= 1'b0;
    end else begin
      if (take) begin
        held_reg <= 1'b1;
        kind_reg <= take_kind;
        channel_reg <= take_channel;
        lane_reg <= take_lane;
        if ((take_kind == KIND_COMMAND) || (take_kind == KIND_RATE)) host_last_reg <= take_channel;
        if (take_kind == KIND_DUMP) dump_last_reg <= take_lane;
      end else if (event_done) begin
        held_reg <= 1'b0;
      end
    end
  end

  assign s_dump_ready = (event_done && (kind_reg == KIND_DUMP)) ? ({{(LANES - 1) {1'b0}}, 1'b1} << lane_reg) :
      {LANES{1'b0}};
  assign s_event_ready = (event_done && (kind_reg == KIND_EVENT)) ?
      ({{(LANES - 1) {1'b0}}, 1'b1} << lane_reg) : {LANES{1'b0}};
  assign s_result_ready = event_done && (kind_reg == KIND_RESULT);

  // payload of the held event, read from its port
  wire [`DGN_GEN_W-1:0] held_generation =
      (kind_reg == KIND_RESULT) ? s_result_generation :
      (kind_reg == KIND_EVENT) ? s_event_generation[lane_reg*`DGN_GEN_W+:`DGN_GEN_W] :
      s_dump_generation[lane_reg*`DGN_GEN_W+:`DGN_GEN_W];

  wire ctl_lane = channel_reg >= LANE_CHANNELS[`DGN_CHANNEL_W-1:0];

  // context memory
  wire host_take;
  wire host_read;
  wire [9:0] host_row;
  wire [63:0] host_wdata;
  wire [63:0] host_wmask;
  wire proc_read;
  wire [9:0] proc_read_row;
  wire proc_write;
  wire [9:0] proc_write_row;
  wire [63:0] proc_wdata;
  wire [63:0] proc_wmask;
  wire [63:0] ram_rdata;
  wire proc_flag_read;
  wire proc_read_pending;
  wire [15:0] written_flags;
  wire stream_lock;
  wire sweep_done;

  wire host_cancel;

  wire host_write = host_take && !host_read;
  wire ram_read = host_read || proc_read;

  // writes reach the memory a clock after they are issued, because a write is decided late
  // in the clock and its mask and data fan out to all sixteen tiles. No read may meet the
  // row whose write lands in its clock. The processor never reads a row in the clock after
  // it writes it, a host read waits, and a host write is withdrawn when the processor reads
  // a host row of its channel in that clock.
  wire        issue_write = host_write || proc_write;
  wire [63:0] issue_data = host_write ? host_wdata : proc_wdata;
  wire [63:0] issue_mask = host_write ? host_wmask : proc_wmask;
  reg         store_reg;
  reg  [ 9:0] store_row_reg;
  reg  [63:0] store_data_reg;
  reg  [31:0] store_pairs_reg;
  reg  [63:0] store_mask;
  integer     b;

  always @(posedge clk) begin
    if (!rst_n) store_reg <= 1'b0;
    else store_reg <= issue_write;
    store_row_reg  <= host_write ? host_row : proc_write_row;
    store_data_reg <= issue_data;
    for (b = 0; b < 32; b = b + 1) begin
      store_pairs_reg[b] <= issue_write ? issue_mask[2*b] : issue_data[2*b];
    end
  end

  // masks come in whole bytes, so one flop serves two mask bits and drives 32 tile pins.
  // without a write it takes a data bit instead, only so that synthesis cannot merge the
  // copies into a few nets of 512 pins, which the router does not buffer.
  always @(*) begin
    for (b = 0; b < 64; b = b + 1) store_mask[b] = store_pairs_reg[b/2];
  end

  dgn_ram_1r1w #(
      .DEPTH (CHANNELS * 64),
      .WIDTH (64),
      .ADDR_W(10)
  ) u_context (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(host_read ? host_row : proc_read_row),
      .rd_data(ram_rdata),
      .wr_en  (store_reg && !host_cancel),
      .wr_addr(store_row_reg),
      .wr_data(store_data_reg),
      .wr_mask(store_mask)
  );

  dgn_seq_host #(
      .CHANNELS(CHANNELS)
  ) u_host (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_cfg_valid           (s_cfg_valid),
      .s_cfg_write           (s_cfg_write),
      .s_cfg_addr            (s_cfg_addr),
      .s_cfg_wdata           (s_cfg_wdata),
      .s_cfg_ack             (s_cfg_ack),
      .s_cfg_error           (s_cfg_error),
      .s_cfg_rdata           (s_cfg_rdata),
      .s_handoff_valid       (s_handoff_valid),
      .s_handoff_ready       (s_handoff_ready),
      .s_handoff_channel     (s_handoff_channel),
      .s_handoff_generation  (s_handoff_generation),
      .s_handoff_detected    (s_handoff_detected),
      .s_handoff_carrier_rate(s_handoff_carrier_rate),
      .s_handoff_code_rate   (s_handoff_code_rate),
      .s_handoff_arm_time    (s_handoff_arm_time),
      .s_handoff_data_states (s_handoff_data_states),
      .s_handoff_pilot_states(s_handoff_pilot_states),
      .generation            (generation_reg),
      .commands_taken        (taken_reg),
      .command_busy          (command_held),
      .busy_channel          (channel_reg),
      .stream_lock           (stream_lock),
      .proc_read             (proc_read),
      .proc_write            (proc_write),
      .proc_read_pending     (proc_read_pending),
      .store_valid           (store_reg),
      .store_row             (store_row_reg),
      .sweep_done            (sweep_done),
      .commands_written      (commands_written),
      .rate_write            (rate_write),
      .rate_channel          (rate_channel),
      .host_take             (host_take),
      .host_cancel           (host_cancel),
      .host_read             (host_read),
      .host_row              (host_row),
      .host_wdata            (host_wdata),
      .host_wmask            (host_wmask),
      .ram_rdata             (ram_rdata),
      .proc_flag_read        (proc_flag_read),
      .proc_flag_channel     (proc_read_row[9:6]),
      .written_flags         (written_flags),
      .written_known         (written_known)
  );

  // processor
  wire                  command_taken;
  wire                  rate_taken;
  wire                  generation_write;
  wire [`DGN_GEN_W-1:0] generation_next;
  wire [           1:0] stream_target;
  wire                  stream_valid;
  wire [          31:0] stream_data;
  wire                  stream_last;

  dgn_seq_proc #(
      .LANES        (LANES),
      .LANE_CHANNELS(LANE_CHANNELS),
      .SLOT_BITS    (SLOT_BITS),
      .CHANNELS     (CHANNELS)
  ) u_proc (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_period       (s_frame_period),
      .frame_position     (s_frame_position),
      .sec_data           (sec_data),
      .sec_data_length    (sec_data_length),
      .sec_pilot          (sec_pilot),
      .sec_pilot_length   (sec_pilot_length),
      .event_kind         (kind_reg),
      .event_lane_kind    (s_event_type[lane_reg*`DGN_LANE_EVENT_W+:`DGN_LANE_EVENT_W]),
      .event_channel      (channel_reg),
      .event_take         (held_reg),
      .event_generation   (held_generation),
      .dump_half          (s_dump_half[lane_reg]),
      .dump_sums          (s_dump_sums[lane_reg*`DGN_DUMP_SUMS_W+:`DGN_DUMP_SUMS_W]),
      .dump_data_chip     (s_dump_data_chip[lane_reg]),
      .dump_pilot_chip    (s_dump_pilot_chip[lane_reg]),
      .dump_data_index    (s_dump_data_index[lane_reg*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W]),
      .dump_pilot_index   (s_dump_pilot_index[lane_reg*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W]),
      .dump_position      (s_dump_position[lane_reg*`DGN_POSITION_W+:`DGN_POSITION_W]),
      .dump_period        (s_dump_period[lane_reg*`DGN_PERIOD_LOW_W+:`DGN_PERIOD_LOW_W]),
      .result_carrier_rate(s_result_carrier_rate),
      .result_code_rate   (s_result_code_rate),
      .result_period      (s_result_period),
      .result_lock        (s_result_lock),
      .result_lock_change (s_result_lock_change),
      .result_cn0         (s_result_cn0),
      .event_done         (event_done),
      .idle               (proc_idle),
      .written_flags      (written_flags),
      .channel_known      (written_known[proc_read_row[9:6]]),
      .command_parity     (taken_reg[channel_reg*2]),
      .flag_read          (proc_flag_read),
      .read_pending       (proc_read_pending),
      .stream_lock        (stream_lock),
      .sweep_done         (sweep_done),
      .command_taken      (command_taken),
      .rate_taken         (rate_taken),
      .job_pending_write  (job_pending_write),
      .job_pending_value  (job_pending_value),
      .generation         (generation_reg[channel_reg*`DGN_GEN_W+:`DGN_GEN_W]),
      .generation_write   (generation_write),
      .generation_next    (generation_next),
      .ram_read           (proc_read),
      .ram_read_row       (proc_read_row),
      .ram_rdata          (ram_rdata),
      .ram_write          (proc_write),
      .ram_write_row      (proc_write_row),
      .ram_wdata          (proc_wdata),
      .ram_wmask          (proc_wmask),
      .ctl_ready          (m_ctl_ready[ctl_lane]),
      .job_ready          (m_job_ready),
      .reacq_ready        (m_reacq_ready),
      .rec_ready          (m_rec_ready),
      .ctl_room           (ctl_room_reg[ctl_lane]),
      .job_room           (job_room_reg),
      .reacq_room         (reacq_room_reg),
      .stream_target      (stream_target),
      .stream_valid       (stream_valid),
      .stream_data        (stream_data),
      .stream_last        (stream_last),
      .state_change_event (state_change_event),
      .lock_change_event  (lock_change_event),
      .missed_arm_event   (missed_arm_event)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      generation_reg <= {(CHANNELS * `DGN_GEN_W) {1'b0}};
      taken_reg <= {(CHANNELS * 2) {1'b0}};
      rate_pending_reg <= {CHANNELS{1'b0}};
      job_pending_reg <= {CHANNELS{1'b0}};
    end else begin
      if (generation_write) generation_reg[channel_reg*`DGN_GEN_W+:`DGN_GEN_W] <= generation_next;
      if (command_taken) taken_reg[channel_reg*2+:2] <= taken_reg[channel_reg*2+:2] + 2'd1;
      // a RATE_CODE write in the clock of the processor's read sets the bit again
      if (rate_taken) rate_pending_reg[channel_reg] <= 1'b0;
      if (rate_write) rate_pending_reg[rate_channel] <= 1'b1;
      if (job_pending_write) job_pending_reg[channel_reg] <= job_pending_value;
    end
  end

  assign channel_generation = generation_reg;
  assign command_held = held_reg && (kind_reg == KIND_COMMAND);
  assign command_channel = channel_reg;

  // output streams

  assign m_ctl_valid = (stream_valid && (stream_target == 2'd1)) ?
      ({{(LANES - 1) {1'b0}}, 1'b1} << ctl_lane) : {LANES{1'b0}};
  assign m_ctl_data = stream_data;
  assign m_ctl_last = stream_last;
  assign m_job_valid = stream_valid && (stream_target == 2'd0);
  assign m_job_data = stream_data;
  assign m_job_last = stream_last;
  assign m_reacq_valid = stream_valid && (stream_target == 2'd2);
  assign m_reacq_data = stream_data;
  assign m_reacq_last = stream_last;
  assign m_rec_valid = stream_valid && (stream_target == 2'd3);
  assign m_rec_data = stream_data;
  assign m_rec_last = stream_last;

endmodule
