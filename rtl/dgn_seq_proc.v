`include "dgn_defs.vh"
`include "dgn_seq_context.vh"

module dgn_seq_proc #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS,
    parameter SLOT_BITS     = 3,
    parameter CHANNELS      = LANES * LANE_CHANNELS
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [`DGN_PERIOD_LOW_W-1:0] frame_period,
    input wire [  `DGN_POSITION_W-1:0] frame_position,

    input wire [       `DGN_SEC_W-1:0] sec_data,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input wire [       `DGN_SEC_W-1:0] sec_pilot,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,

    // held event
    input  wire [                  2:0] event_kind,
    input  wire [                  1:0] event_lane_kind,
    input  wire [   `DGN_CHANNEL_W-1:0] event_channel,
    input  wire                         event_take,
    input  wire [       `DGN_GEN_W-1:0] event_generation,
    input  wire                         dump_half,
    input  wire [ `DGN_DUMP_SUMS_W-1:0] dump_sums,
    input  wire                         dump_data_chip,
    input  wire                         dump_pilot_chip,
    input  wire [ `DGN_SEC_INDEX_W-1:0] dump_data_index,
    input  wire [ `DGN_SEC_INDEX_W-1:0] dump_pilot_index,
    input  wire [  `DGN_POSITION_W-1:0] dump_position,
    input  wire [`DGN_PERIOD_LOW_W-1:0] dump_period,
    input  wire [      `DGN_RATE_W-1:0] result_carrier_rate,
    input  wire [      `DGN_RATE_W-1:0] result_code_rate,
    input  wire [`DGN_PERIOD_LOW_W-1:0] result_period,
    input  wire                         result_lock,
    input  wire                         result_lock_change,
    input  wire [       `DGN_CN0_W-1:0] result_cn0,
    output wire                         event_done,
    output wire                         idle,

    // host side
    input  wire [15:0] written_flags,
    input  wire        channel_known,
    input  wire        command_parity,
    output wire        flag_read,
    output wire        read_pending,
    output wire        stream_lock,
    output wire        sweep_done,
    output wire        command_taken,
    output wire        rate_taken,
    output wire        job_pending_write,
    output wire        job_pending_value,

    // generation of the held channel
    input  wire [`DGN_GEN_W-1:0] generation,
    output wire                  generation_write,
    output wire [`DGN_GEN_W-1:0] generation_next,

    // work memory
    output wire        ram_read,
    output wire [ 9:0] ram_read_row,
    input  wire [63:0] ram_rdata,
    output wire        ram_write,
    output wire [ 9:0] ram_write_row,
    output wire [63:0] ram_wdata,
    output wire [63:0] ram_wmask,

    // output streams
    input  wire        ctl_ready,
    input  wire        job_ready,
    input  wire        reacq_ready,
    input  wire        rec_ready,
    input  wire        ctl_room,
    input  wire        job_room,
    input  wire        reacq_room,
    output wire [ 1:0] stream_target,
    output wire        stream_valid,
    output wire [31:0] stream_data,
    output wire        stream_last,

    output wire state_change_event,
    output wire lock_change_event,
    output wire missed_arm_event
);

  `include "dgn_seq_steps.vh"

  localparam [31:0] CONFIG_RESET = 32'h0000_0110;

  // temporaries, written by the microsequence module of the current step
  reg [`SEQ_CONTEXT_W-1:0] work_reg;
  wire [`SEQ_CONTEXT_W-1:0] flow_work;
  wire [`SEQ_CONTEXT_W-1:0] result_work;
  wire [`SEQ_CONTEXT_W-1:0] dump_work;
  wire [`SEQ_CONTROL_W-1:0] flow_control;
  wire [`SEQ_CONTROL_W-1:0] result_control;
  wire [`SEQ_CONTROL_W-1:0] dump_control;
  reg [`SEQ_CONTEXT_W-1:0] work_next;
  reg [`SEQ_CONTROL_W-1:0] control;
  wire stream_move;
  wire stream_end;
  wire [31:0] next_held;

  wire [6:0] step_reg = work_reg[`SEQ_C_STEP];
  wire [4:0] index_reg = work_reg[`SEQ_C_INDEX];
  wire [4:0] stream_kind_reg = work_reg[`SEQ_C_STREAM_KIND];
  wire [31:0] header_reg = work_reg[`SEQ_C_HEADER];
  wire [31:0] rate_carrier_reg = work_reg[`SEQ_C_RATE_CARRIER];
  wire [31:0] rate_code_reg = work_reg[`SEQ_C_RATE_CODE];
  wire component_reg = work_reg[`SEQ_C_COMPONENT];
  wire [15:0] period_reg = work_reg[`SEQ_C_PERIOD];

  // only some fields of these temporaries go into stream words
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] status_reg = work_reg[`SEQ_C_STATUS];
  wire [31:0] active_reg = work_reg[`SEQ_C_ACTIVE];
  wire [31:0] counts_reg = work_reg[`SEQ_C_COUNTS];
  wire [31:0] positions_reg = work_reg[`SEQ_C_POSITIONS];
  wire [31:0] pilot_progress_reg = work_reg[`SEQ_C_PILOT_PROGRESS];
  wire [31:0] data_progress_reg = work_reg[`SEQ_C_DATA_PROGRESS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DGN_TP_W-1:0] interval = active_reg[`DGN_CONFIG_TP];
  wire [15:0] symbol_count = counts_reg[31:16];

  always @(*) begin
    if (step_reg < S_RESULT) begin
      work_next = flow_work;
      control   = flow_control;
    end else if ((step_reg < S_DUMP) || (step_reg >= S_RETRY)) begin
      work_next = result_work;
      control   = result_control;
    end else begin
      work_next = dump_work;
      control   = dump_control;
    end
    // past the header, the header temporary holds the next word not read from memory
    if (stream_move && !stream_end) work_next[`SEQ_C_HEADER] = next_held;
  end

  wire read_enable = control[`SEQ_K_READ_ENABLE];
  wire [5:0] read_row = control[`SEQ_K_READ_ROW];
  wire read_half = control[`SEQ_K_READ_HALF];

  reg state_event_reg;
  reg lock_event_reg;
  reg missed_event_reg;

  // memory read data, a host word never written read as its reset value
  reg read_pending_reg;
  reg read_host_reg;
  reg read_known_reg;
  reg [2:0] read_row_reg;
  reg read_half_reg;

  wire [3:0] low_word = {read_row_reg, 1'b0};
  wire [3:0] high_word = {read_row_reg, 1'b1};
  wire low_written = !read_host_reg || (low_word == 4'd0) ||
      (read_known_reg && written_flags[low_word]);
  wire high_written = !read_host_reg || (read_known_reg && written_flags[high_word]);
  wire [31:0] low_reset = (read_host_reg && (low_word == 4'd0)) ? ram_rdata[31:0] : 32'd0;
  wire [31:0] high_reset = (read_host_reg && (high_word == 4'd1)) ? CONFIG_RESET : 32'd0;
  wire [63:0] row = {
    high_written ? ram_rdata[63:32] : high_reset, low_written ? ram_rdata[31:0] : low_reset
  };
  wire [31:0] word = read_half_reg ? row[63:32] : row[31:0];

  // dump sum of this step, the four unused codes of its index reading zero
  wire [3:0] sum_index;
  wire [16*`DGN_SUM_W-1:0] sums_padded = {
    {(16 * `DGN_SUM_W - `DGN_DUMP_SUMS_W) {1'b0}}, dump_sums
  };
  wire [`DGN_SUM_W-1:0] sum_raw = sums_padded[sum_index*`DGN_SUM_W+:`DGN_SUM_W];
  wire [31:0] dump_sum = {{(32 - `DGN_SUM_W) {sum_raw[`DGN_SUM_W-1]}}, sum_raw};

  // fields of the stream words
  wire [`DGN_STATE_W-1:0] state = status_reg[`SEQ_STATUS_STATE];
  wire [`DGN_GEN_W-1:0] current_generation = status_reg[`SEQ_STATUS_GENERATION];
  wire [4:0] progress_index = component_reg ? data_progress_reg[`SEQ_PROG_INDEX] :
      pilot_progress_reg[`SEQ_PROG_INDEX];
  wire [15:0] record_cn0 = (state == `DGN_STATE_ARMED) ? 16'd0 : status_reg[`SEQ_STATUS_NOTE];

  // adder, which also compares
  wire [31:0] add_a = control[`SEQ_K_ADD_A];
  wire [31:0] add_b = control[`SEQ_K_ADD_B];
  wire add_subtract = control[`SEQ_K_ADD_SUBTRACT];
  wire [32:0] add_sum = {1'b0, add_a} + {1'b0, add_subtract ? ~add_b : add_b} +
      {32'd0, add_subtract};

  // multiplier
  wire multiply_busy;
  wire [47:0] product;

  dgn_seq_multiplier u_multiplier (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (control[`SEQ_K_MULTIPLY_START]),
      .multiplicand(control[`SEQ_K_MULTIPLY_A]),
      .multiplier  (control[`SEQ_K_MULTIPLY_B]),
      .busy        (multiply_busy),
      .product     (product)
  );

  // stream words
  wire [ 4:0] stream_length;
  wire [ 1:0] target;
  wire        next_from_memory;
  wire [ 6:0] next_word;
  wire [31:0] words_data;


  // a header goes out on the registered ready, which the receiver keeps high until it takes one
  reg         target_ready;
  reg         target_room;

  always @(*) begin
    case (target)
      `SEQ_TARGET_JOB: begin
        target_ready = job_ready;
        target_room  = job_room;
      end
      `SEQ_TARGET_CTL: begin
        target_ready = ctl_ready;
        target_room  = ctl_room;
      end
      `SEQ_TARGET_REACQ: begin
        target_ready = reacq_ready;
        target_room  = reacq_room;
      end
      default: begin
        target_ready = rec_ready;
        target_room  = rec_ready;
      end
    endcase
  end

  wire in_stream = step_reg == S_STREAM;
  wire header_clock = in_stream && (index_reg == 5'd0);
  wire stream_go = in_stream && (!header_clock || (target == `SEQ_TARGET_RECORD) || target_room);
  assign stream_move = stream_go && target_ready;
  assign stream_end = index_reg == (stream_length - 5'd1);

  assign stream_target = target;
  assign stream_valid  = stream_go;
  assign stream_data   = words_data;
  assign stream_last   = stream_end;
  assign stream_lock   = in_stream && (index_reg != 5'd0);

  // stream words formed from the work and the held dump
  reg [31:0] word_c;
  reg [31:0] word_d;

  always @(*) begin
    word_c = {16'd0, dump_position};
    word_d = {16'd0, record_cn0};
    case (stream_kind_reg)
      `SEQ_STREAM_REC_STATUS: begin
        word_c = {
          period_reg,
          5'd0,
          status_reg[`SEQ_STATUS_LATE],
          status_reg[`SEQ_STATUS_MISSED],
          status_reg[`SEQ_STATUS_LOCK],
          status_reg[`SEQ_STATUS_GENERATION],
          1'b0,
          status_reg[`SEQ_STATUS_STATE]
        };
      end
      `SEQ_STREAM_REC_CORR: begin
        word_c = {dump_period, dump_position};
        word_d = {
          3'd0, dump_pilot_index, 3'd0, dump_data_index, 4'd0, current_generation, 1'b0, interval
        };
      end
      `SEQ_STREAM_REC_SYMBOL: word_c = {dump_period, symbol_count - 16'd1};
      `SEQ_STREAM_CTL_SECONDARY: begin
        word_c = component_reg ? {27'd0, progress_index} : {22'd0, progress_index, 5'd0};
      end
      default: ;
    endcase
  end

  dgn_seq_words u_words (
      .kind            (stream_kind_reg),
      .index           (index_reg),
      .memory_word     (word),
      .header          (header_reg),
      .word_a          (rate_carrier_reg),
      .word_b          (rate_code_reg),
      .word_c          (word_c),
      .word_d          (word_d),
      .length          (stream_length),
      .target          (target),
      .next_from_memory(next_from_memory),
      .next_word       (next_word),
      .next_held       (next_held),
      .data            (words_data)
  );

  // microsequences
  dgn_seq_flow #(
      .SLOT_BITS(SLOT_BITS),
      .CHANNELS (CHANNELS)
  ) u_flow (
      .work               (work_reg),
      .work_next          (flow_work),
      .control            (flow_control),
      .frame_period       (frame_period),
      .frame_position     (frame_position),
      .sec_data           (sec_data),
      .sec_data_length    (sec_data_length),
      .sec_pilot          (sec_pilot),
      .sec_pilot_length   (sec_pilot_length),
      .event_kind         (event_kind),
      .event_lane_kind    (event_lane_kind),
      .event_channel      (event_channel),
      .event_take         (event_take),
      .event_generation   (event_generation),
      .dump_half          (dump_half),
      .dump_sum           (dump_sum),
      .dump_data_chip     (dump_data_chip),
      .dump_pilot_chip    (dump_pilot_chip),
      .dump_data_index    (dump_data_index),
      .dump_pilot_index   (dump_pilot_index),
      .dump_position      (dump_position),
      .dump_period        (dump_period),
      .result_carrier_rate(result_carrier_rate),
      .result_code_rate   (result_code_rate),
      .result_period      (result_period),
      .result_lock        (result_lock),
      .result_lock_change (result_lock_change),
      .result_cn0         (result_cn0),
      .generation         (generation),
      .command_parity     (command_parity),
      .ctl_room           (ctl_room),
      .job_room           (job_room),
      .reacq_room         (reacq_room),
      .row                (row),
      .word               (word),
      .add_sum            (add_sum),
      .product            (product),
      .multiply_busy      (multiply_busy),
      .stream_move        (stream_move),
      .stream_end         (stream_end),
      .next_from_memory   (next_from_memory),
      .next_word          (next_word)
  );

  dgn_seq_result #(
      .SLOT_BITS(SLOT_BITS)
  ) u_result (
      .work               (work_reg),
      .work_next          (result_work),
      .control            (result_control),
      .frame_period       (frame_period),
      .frame_position     (frame_position),
      .sec_data           (sec_data),
      .sec_data_length    (sec_data_length),
      .sec_pilot          (sec_pilot),
      .sec_pilot_length   (sec_pilot_length),
      .event_kind         (event_kind),
      .event_lane_kind    (event_lane_kind),
      .event_channel      (event_channel),
      .event_take         (event_take),
      .event_generation   (event_generation),
      .dump_half          (dump_half),
      .dump_sum           (dump_sum),
      .dump_data_chip     (dump_data_chip),
      .dump_pilot_chip    (dump_pilot_chip),
      .dump_data_index    (dump_data_index),
      .dump_pilot_index   (dump_pilot_index),
      .dump_position      (dump_position),
      .dump_period        (dump_period),
      .result_carrier_rate(result_carrier_rate),
      .result_code_rate   (result_code_rate),
      .result_period      (result_period),
      .result_lock        (result_lock),
      .result_lock_change (result_lock_change),
      .result_cn0         (result_cn0),
      .generation         (generation),
      .command_parity     (command_parity),
      .ctl_room           (ctl_room),
      .job_room           (job_room),
      .reacq_room         (reacq_room),
      .row                (row),
      .word               (word),
      .add_sum            (add_sum),
      .product            (product),
      .multiply_busy      (multiply_busy),
      .stream_move        (stream_move),
      .stream_end         (stream_end),
      .next_from_memory   (next_from_memory),
      .next_word          (next_word)
  );

  dgn_seq_dump #(
      .SLOT_BITS(SLOT_BITS)
  ) u_dump (
      .work               (work_reg),
      .work_next          (dump_work),
      .control            (dump_control),
      .frame_period       (frame_period),
      .frame_position     (frame_position),
      .sec_data           (sec_data),
      .sec_data_length    (sec_data_length),
      .sec_pilot          (sec_pilot),
      .sec_pilot_length   (sec_pilot_length),
      .event_kind         (event_kind),
      .event_lane_kind    (event_lane_kind),
      .event_channel      (event_channel),
      .event_take         (event_take),
      .event_generation   (event_generation),
      .dump_half          (dump_half),
      .dump_sum           (dump_sum),
      .dump_data_chip     (dump_data_chip),
      .dump_pilot_chip    (dump_pilot_chip),
      .dump_data_index    (dump_data_index),
      .dump_pilot_index   (dump_pilot_index),
      .dump_position      (dump_position),
      .dump_period        (dump_period),
      .result_carrier_rate(result_carrier_rate),
      .result_code_rate   (result_code_rate),
      .result_period      (result_period),
      .result_lock        (result_lock),
      .result_lock_change (result_lock_change),
      .result_cn0         (result_cn0),
      .generation         (generation),
      .command_parity     (command_parity),
      .ctl_room           (ctl_room),
      .job_room           (job_room),
      .reacq_room         (reacq_room),
      .row                (row),
      .word               (word),
      .add_sum            (add_sum),
      .product            (product),
      .multiply_busy      (multiply_busy),
      .stream_move        (stream_move),
      .stream_end         (stream_end),
      .next_from_memory   (next_from_memory),
      .next_word          (next_word),
      .sum_index          (sum_index)
  );

  // control state is reset; every other temporary is written by a step before it is read
  always @(posedge clk) begin
    work_reg <= work_next;
    if (!rst_n) begin
      work_reg[`SEQ_C_STEP] <= S_SWEEP;
      work_reg[`SEQ_C_INDEX] <= 5'd0;
      work_reg[`SEQ_C_STREAM_KIND] <= 5'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_event_reg  <= 1'b0;
      lock_event_reg   <= 1'b0;
      missed_event_reg <= 1'b0;
      read_pending_reg <= 1'b0;
    end else begin
      state_event_reg  <= control[`SEQ_K_STATE_EVENT_NEXT];
      lock_event_reg   <= control[`SEQ_K_LOCK_EVENT_NEXT];
      missed_event_reg <= control[`SEQ_K_MISSED_EVENT_NEXT];
      read_pending_reg <= ram_read;
    end
  end

  always @(posedge clk) begin
    if (ram_read) begin
      read_host_reg  <= ram_read_row[5:0] <= `SEQ_ROW_HOST_LAST;
      read_known_reg <= channel_known;
      read_row_reg   <= ram_read_row[2:0];
      read_half_reg  <= read_half;
    end
  end

  wire sweeping = step_reg == S_SWEEP;
  wire [`DGN_CHANNEL_W-1:0] row_channel = sweeping ? index_reg[`DGN_CHANNEL_W:1] : event_channel;

  assign ram_read = read_enable;
  assign ram_read_row = {row_channel, read_row};
  assign ram_write = control[`SEQ_K_WRITE_ENABLE];
  assign ram_write_row = {row_channel, control[`SEQ_K_WRITE_ROW]};
  assign ram_wdata = control[`SEQ_K_WRITE_DATA];
  assign ram_wmask = control[`SEQ_K_WRITE_MASK];
  assign flag_read = ram_read && (read_row <= `SEQ_ROW_HOST_LAST);

  assign event_done = control[`SEQ_K_FINISH];
  assign read_pending = read_pending_reg;
  assign idle = step_reg == S_IDLE;
  assign sweep_done = !sweeping;
  assign command_taken = control[`SEQ_K_TAKE_COMMAND];
  assign rate_taken = control[`SEQ_K_TAKE_RATE];
  assign generation_write = control[`SEQ_K_WRITE_GENERATION];

  // the arbiter sees a channel's pending loop job in flops, copied from its positions word
  assign job_pending_write = step_reg == S_WRITE_POSITIONS;
  assign job_pending_value = positions_reg[`SEQ_POS_JOB_PENDING];
  assign generation_next = control[`SEQ_K_GENERATION_VALUE];

  assign state_change_event = state_event_reg;
  assign lock_change_event = lock_event_reg;
  assign missed_arm_event = missed_event_reg;

endmodule
