`include "dgn_defs.vh"

module dgn_seq_sums #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire clk,
    input wire rst_n,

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

    input wire [    LANES*LANE_CHANNELS*`DGN_STATE_W-1:0] state,
    input wire [      LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] generation,
    input wire [       LANES*LANE_CHANNELS*`DGN_TP_W-1:0] interval,
    input wire [                 LANES*LANE_CHANNELS-1:0] records_enable,
    input wire [                 LANES*LANE_CHANNELS-1:0] loop_enable,
    input wire [LANES*LANE_CHANNELS*`DGN_JOB_FLAGS_W-1:0] job_flags,
    input wire [                 LANES*LANE_CHANNELS-1:0] inverted,
    input wire [                 LANES*LANE_CHANNELS-1:0] symbols_enable,
    input wire [                   `DGN_SEC_LENGTH_W-1:0] sec_data_length,

    input wire                      s_clear_valid,
    input wire [`DGN_CHANNEL_W-1:0] s_clear_channel,
    input wire                      s_clear_skip,

    output wire                         m_sync_valid,
    input  wire                         m_sync_done,
    output wire [   `DGN_CHANNEL_W-1:0] m_sync_channel,
    output wire                         m_sync_pullin,
    output wire [       `DGN_SUM_W-1:0] m_sync_pilot,
    output wire [       `DGN_SUM_W-1:0] m_sync_data,
    output wire [`DGN_PERIOD_LOW_W-1:0] m_sync_period,
    input  wire [  `DGN_JOB_TYPE_W-1:0] sync_type,
    input  wire [                  1:0] sync_transition,

    output wire                        reacq_dump,
    output wire [  `DGN_CHANNEL_W-1:0] reacq_channel,
    output wire [     `DGN_DATA_W-1:0] reacq_epoch,
    output wire [`DGN_SEC_INDEX_W-1:0] reacq_pilot_index,

    output wire                      m_symbol_valid,
    input  wire                      m_symbol_ready,
    input  wire                      m_symbol_locked,
    output wire [`DGN_CHANNEL_W-1:0] m_symbol_channel,
    output wire [   `DGN_DATA_W-1:0] m_symbol_word,
    output wire [   `DGN_DATA_W-1:0] m_symbol_value,

    output wire m_track_valid,
    input  wire m_track_ready,
    input  wire m_track_locked,
    output wire m_corr_valid,
    input  wire m_corr_ready,
    input  wire m_corr_locked,

    output wire [      `DGN_CHANNEL_W-1:0] out_channel,
    output wire [    `DGN_JOB_FLAGS_W-1:0] out_flags,
    output wire [         `DGN_DATA_W-1:0] out_epoch,
    output wire [         `DGN_DATA_W-1:0] out_indices,
    output wire [`DGN_COHERENT_SUMS_W-1:0] out_sums,
    output wire [    `DGN_HALF_SUMS_W-1:0] out_half_sums
);

  localparam CHANNELS = LANES * LANE_CHANNELS;
  localparam SLOT_BITS = $clog2(LANE_CHANNELS);
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer SLOT_LIMIT = LANE_CHANNELS - 1;
  localparam [`DGN_SLOT_W-1:0] SLOT_MASK = SLOT_LIMIT[`DGN_SLOT_W-1:0];
  localparam FIFO_W = $clog2(CHANNELS);
  localparam ROW_W = `DGN_CHANNEL_W + 4;

  // words of a channel, two to a memory row: the twelve sums, the epoch and index words of
  // the interval, the soft symbol sum and count, and the first-half prompts of a pull-in
  // period
  localparam [4:0] WORD_EPOCH = 5'd12;
  localparam [4:0] WORD_INDICES = 5'd13;
  localparam [4:0] WORD_SYMBOL = 5'd14;
  localparam [4:0] WORD_SYMBOL_COUNT = 5'd15;
  localparam [4:0] WORD_HALF_FIRST = 5'd16;
  localparam [4:0] WORD_LAST = 5'd19;
  localparam [4:0] WORD_CONTEXT = 5'd20;
  localparam [4:0] WORD_DATA_FIRST = `DGN_SUM_DEI;

  // kinds of dump
  localparam [1:0] KIND_TRACK = 2'd0;
  localparam [1:0] KIND_HALF = 2'd1;
  localparam [1:0] KIND_PULLIN = 2'd2;
  localparam [1:0] KIND_SYNC = 2'd3;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_DROP = 4'd1;
  localparam [3:0] S_DUMP = 4'd2;
  localparam [3:0] S_DUMP_DRAIN = 4'd3;
  localparam [3:0] S_DUMP_DONE = 4'd4;
  localparam [3:0] S_READ = 4'd5;
  localparam [3:0] S_READ_DONE = 4'd6;
  localparam [3:0] S_SYNC = 4'd7;
  localparam [3:0] S_CONTEXT = 4'd8;
  localparam [3:0] S_DECIDE = 4'd9;
  localparam [3:0] S_DUMP_ADD = 4'd10;

  // per-channel views of the shared state
  wire [`DGN_TP_W-1:0] interval_of[0:CHANNELS-1];
  wire [`DGN_GEN_W-1:0] generation_of[0:CHANNELS-1];
  wire [`DGN_STATE_W-1:0] state_of[0:CHANNELS-1];

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_channel
      assign interval_of[g] = interval[g*`DGN_TP_W+:`DGN_TP_W];
      assign generation_of[g] = generation[g*`DGN_GEN_W+:`DGN_GEN_W];
      assign state_of[g] = state[g*`DGN_STATE_W+:`DGN_STATE_W];
    end
  endgenerate

  function [`DGN_CHANNEL_W-1:0] lane_channel;
    input [LANE_W-1:0] lane_number;
    input [`DGN_SLOT_W-1:0] slot;
    begin
      lane_channel = ({{(`DGN_CHANNEL_W - LANE_W) {1'b0}}, lane_number} << SLOT_BITS) |
          {{(`DGN_CHANNEL_W - `DGN_SLOT_W) {1'b0}}, slot & SLOT_MASK};
    end
  endfunction

  // first period of an interval: data index a multiple of min(TP, 10)
  function aligned_index;
    input [`DGN_SEC_INDEX_W-1:0] index;
    input [`DGN_TP_W-1:0] tp;
    begin
      if (tp >= 7'd10) begin
        aligned_index = (index == 5'd0) || (index == 5'd10) || (index == 5'd20) || (index == 5'd30);
      end else if (tp >= 7'd5) begin
        aligned_index = (index == 5'd0) || (index == 5'd5) || (index == 5'd10) ||
            (index == 5'd15) || (index == 5'd20) || (index == 5'd25) || (index == 5'd30);
      end else if (tp >= 7'd2) begin
        aligned_index = !index[0];
      end else begin
        aligned_index = 1'b1;
      end
    end
  endfunction

  // per-channel interval position
  reg [CHANNELS-1:0] aligned_reg;
  reg [CHANNELS-1:0] pending_reg;

  // per-channel pull-in half, skipped period and soft symbol progress
  reg [CHANNELS-1:0] half_seen_reg;
  reg [CHANNELS-1:0] skip_reg;
  reg [CHANNELS-1:0] symbol_open_reg;
  reg [CHANNELS-1:0] symbol_counted_reg;

  // interval queue, one entry per channel at most
  reg [`DGN_CHANNEL_W-1:0] fifo_channel_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] fifo_half_reg;
  reg read_half_reg;
  reg read_half_next;
  reg [FIFO_W-1:0] fifo_write_reg;
  reg [FIFO_W-1:0] fifo_read_reg;
  reg [FIFO_W:0] fifo_level_reg;

  reg [3:0] sums_state_reg;
  reg [3:0] sums_state_next;
  reg [LANE_W-1:0] lane_reg;
  reg [LANE_W-1:0] lane_next;
  reg [`DGN_CHANNEL_W-1:0] channel_reg;
  reg [`DGN_CHANNEL_W-1:0] channel_next;
  reg [4:0] step_reg;
  reg [4:0] step_next;
  reg [`DGN_TP_W-1:0] period_reg;
  reg [`DGN_TP_W-1:0] period_next;
  reg [`DGN_TP_W-1:0] data_first_reg;
  reg [`DGN_TP_W-1:0] data_first_next;
  reg last_reg;
  reg last_next;
  reg [1:0] kind_reg;
  reg [1:0] kind_next;
  reg track_sums_reg;
  reg track_sums_next;
  reg [`DGN_JOB_TYPE_W-1:0] job_type_reg;
  reg [1:0] transition_reg;

  // dump selection, lowest lane first
  reg found;
  reg found_drop;
  reg found_skip_end;
  reg [1:0] found_kind;
  reg found_track_sums;
  reg [LANE_W-1:0] found_lane;
  reg [`DGN_CHANNEL_W-1:0] found_channel;
  reg [`DGN_CHANNEL_W-1:0] candidate_channel;
  reg candidate_drop;
  reg candidate_aligned;
  reg [1:0] candidate_kind;
  reg [`DGN_STATE_W-1:0] candidate_state;
  reg [`DGN_TP_W-1:0] candidate_interval;
  wire symbol_busy;
  integer lane;

  always @(*) begin
    found = 1'b0;
    found_drop = 1'b0;
    found_skip_end = 1'b0;
    found_kind = KIND_TRACK;
    found_track_sums = 1'b0;
    found_lane = 0;
    found_channel = {`DGN_CHANNEL_W{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      candidate_channel =
          lane_channel(lane[LANE_W-1:0], s_dump_channel[lane*`DGN_SLOT_W+:`DGN_SLOT_W]);
      candidate_interval = interval_of[candidate_channel];
      candidate_state = state_of[candidate_channel];
      candidate_aligned = aligned_reg[candidate_channel] || aligned_index(
          s_dump_data_index[lane*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W], candidate_interval);
      candidate_kind = KIND_TRACK;
      candidate_drop = 1'b1;
      if (s_dump_half[lane]) begin
        candidate_kind = KIND_HALF;
        candidate_drop = candidate_state != `DGN_STATE_PULLIN;
      end else if (candidate_state == `DGN_STATE_PULLIN) begin
        candidate_kind = KIND_PULLIN;
        candidate_drop = !half_seen_reg[candidate_channel];
      end else if (candidate_state == `DGN_STATE_NH_SYNC) begin
        candidate_kind = KIND_SYNC;
        candidate_drop = 1'b0;
      end else if (candidate_state == `DGN_STATE_TRACK) begin
        candidate_drop = 1'b0;
      end
      if ((s_dump_generation[lane*`DGN_GEN_W+:`DGN_GEN_W] != generation_of[candidate_channel]) ||
          skip_reg[candidate_channel]) begin
        candidate_drop = 1'b1;
      end
      if (s_dump_valid[lane] && (candidate_drop ||
                                 (!pending_reg[candidate_channel] && !symbol_busy))) begin
        found = 1'b1;
        found_drop = candidate_drop;
        found_skip_end = skip_reg[candidate_channel] && !s_dump_half[lane] &&
            (s_dump_generation[lane*`DGN_GEN_W+:`DGN_GEN_W] == generation_of[candidate_channel]);
        found_kind = candidate_kind;
        found_track_sums = candidate_aligned;
        found_lane = lane[LANE_W-1:0];
        found_channel = candidate_channel;
      end
    end
  end

  wire dump_current = s_dump_generation[lane_reg*`DGN_GEN_W+:`DGN_GEN_W] == generation_of[channel_reg];
  wire [`DGN_TP_W-1:0] found_interval = interval_of[found_channel];
  wire out_busy;
  wire fifo_empty = fifo_level_reg == 0;
  wire [`DGN_CHANNEL_W-1:0] fifo_head = fifo_channel_reg[fifo_read_reg];

  // a Track dump ends with the symbol rows, a half dump skips the interval words, and only
  // a pull-in interval is read out with its first-half prompts
  wire [4:0] dump_last = (kind_reg == KIND_TRACK) ? WORD_SYMBOL_COUNT :
      (kind_reg == KIND_HALF) ? WORD_LAST : WORD_INDICES;
  wire [4:0] dump_following = ((kind_reg == KIND_HALF) && (step_reg == WORD_EPOCH - 1'b1)) ?
      WORD_HALF_FIRST : step_reg + 1'b1;
  wire [4:0] read_last = read_half_reg ? WORD_LAST : WORD_INDICES;
  wire [4:0] read_following = (read_half_reg && (step_reg == WORD_INDICES)) ? WORD_HALF_FIRST :
      step_reg + 1'b1;

  // context word of a channel: the period within the interval and the next symbol index,
  // valid while the channel is aligned and its symbol open
  reg aligned_found_reg;
  reg [`DGN_TP_W-1:0] interval_found_reg;
  reg [`DGN_SEC_INDEX_W-1:0] symbol_next_reg;
  reg [`DGN_TP_W-1:0] position_held_reg;
  wire track_done;
  wire [`DGN_DATA_W-1:0] context_word;
  wire [`DGN_DATA_W-1:0] ram_rdata;
  wire [`DGN_TP_W-1:0] context_position = ram_rdata[0+:`DGN_TP_W];
  wire [`DGN_SEC_INDEX_W-1:0] context_symbol = ram_rdata[8+:`DGN_SEC_INDEX_W];
  wire [`DGN_TP_W-1:0] found_period = aligned_found_reg ? context_position : {`DGN_TP_W{1'b0}};

  always @(*) begin
    sums_state_next = sums_state_reg;
    lane_next = lane_reg;
    channel_next = channel_reg;
    step_next = step_reg;
    period_next = period_reg;
    data_first_next = data_first_reg;
    last_next = last_reg;
    kind_next = kind_reg;
    track_sums_next = track_sums_reg;
    read_half_next = read_half_reg;

    case (sums_state_reg)
      S_IDLE: begin
        step_next = 5'd0;
        if (found) begin
          lane_next = found_lane;
          channel_next = found_channel;
          kind_next = found_kind;
          track_sums_next = found_track_sums;
          if (found_drop) begin
            sums_state_next = S_DROP;
          end else begin
            step_next = WORD_CONTEXT;
            sums_state_next = S_CONTEXT;
          end
        end else if (!fifo_empty && !out_busy) begin
          channel_next = fifo_head;
          read_half_next = fifo_half_reg[fifo_read_reg];
          sums_state_next = S_READ;
        end
      end

      S_DROP: sums_state_next = S_IDLE;

      S_CONTEXT: sums_state_next = S_DECIDE;

      S_DECIDE: begin
        step_next = 5'd0;
        period_next = (kind_reg != KIND_TRACK) ? {`DGN_TP_W{1'b0}} : found_period;
        last_next = (kind_reg != KIND_TRACK) || ((found_period + 1'b1) == interval_found_reg);
        data_first_next = (kind_reg != KIND_TRACK) ? {`DGN_TP_W{1'b0}} :
            (interval_found_reg > 7'd10) ? interval_found_reg - 7'd10 : 7'd0;
        // a handoff or fallback since the dump was taken leaves it to be dropped here, so
        // the synchronization engine never counts it for the new generation
        if (((kind_reg == KIND_PULLIN) || (kind_reg == KIND_SYNC)) && !dump_current)
          sums_state_next = S_DROP;
        else if ((kind_reg == KIND_PULLIN) || (kind_reg == KIND_SYNC)) sums_state_next = S_SYNC;
        else sums_state_next = S_DUMP;
      end

      S_SYNC: if (m_sync_done) sums_state_next = S_DUMP;

      S_DUMP: begin
        step_next = dump_following;
        if (step_reg == dump_last) sums_state_next = S_DUMP_DRAIN;
      end

      S_DUMP_DRAIN: sums_state_next = S_DUMP_ADD;

      S_DUMP_ADD: sums_state_next = S_DUMP_DONE;

      S_DUMP_DONE: sums_state_next = S_IDLE;

      S_READ: begin
        step_next = read_following;
        if (step_reg == read_last) sums_state_next = S_READ_DONE;
      end

      S_READ_DONE: sums_state_next = S_IDLE;

      default: sums_state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sums_state_reg <= S_IDLE;
      lane_reg <= 0;
      channel_reg <= {`DGN_CHANNEL_W{1'b0}};
      step_reg <= 5'd0;
      period_reg <= {`DGN_TP_W{1'b0}};
      data_first_reg <= {`DGN_TP_W{1'b0}};
      last_reg <= 1'b0;
      kind_reg <= KIND_TRACK;
      track_sums_reg <= 1'b0;
      read_half_reg <= 1'b0;
    end else begin
      sums_state_reg <= sums_state_next;
      lane_reg <= lane_next;
      channel_reg <= channel_next;
      step_reg <= step_next;
      period_reg <= period_next;
      data_first_reg <= data_first_next;
      last_reg <= last_next;
      kind_reg <= kind_next;
      track_sums_reg <= track_sums_next;
      read_half_reg <= read_half_next;
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_ready
      assign s_dump_ready[g] = ((sums_state_reg == S_DROP) || (sums_state_reg == S_DUMP_DONE)) &&
          (lane_reg == g[LANE_W-1:0]);
    end
  endgenerate

  // dump payload of the lane being served
  wire [`DGN_DUMP_SUMS_W-1:0] lane_sums = s_dump_sums[lane_reg*`DGN_DUMP_SUMS_W+:`DGN_DUMP_SUMS_W];
  wire [`DGN_SUM_W-1:0] sum_table[0:31];

  generate
    for (g = 0; g < 32; g = g + 1) begin : g_sum_table
      if (g < `DGN_SUMS) begin : g_sum
        assign sum_table[g] = lane_sums[g*`DGN_SUM_W+:`DGN_SUM_W];
      end else if (g == WORD_SYMBOL) begin : g_symbol
        assign sum_table[g] = lane_sums[`DGN_SUM_DPI*`DGN_SUM_W+:`DGN_SUM_W];
      end else if (g == WORD_HALF_FIRST + `DGN_HALF_PI) begin : g_half_pi
        assign sum_table[g] = lane_sums[`DGN_SUM_PPI*`DGN_SUM_W+:`DGN_SUM_W];
      end else if (g == WORD_HALF_FIRST + `DGN_HALF_PQ) begin : g_half_pq
        assign sum_table[g] = lane_sums[`DGN_SUM_PPQ*`DGN_SUM_W+:`DGN_SUM_W];
      end else if (g == WORD_HALF_FIRST + `DGN_HALF_DI) begin : g_half_di
        assign sum_table[g] = lane_sums[`DGN_SUM_DPI*`DGN_SUM_W+:`DGN_SUM_W];
      end else if (g == WORD_HALF_FIRST + `DGN_HALF_DQ) begin : g_half_dq
        assign sum_table[g] = lane_sums[`DGN_SUM_DPQ*`DGN_SUM_W+:`DGN_SUM_W];
      end else begin : g_meta
        assign sum_table[g] = {`DGN_SUM_W{1'b0}};
      end
    end
  endgenerate

  // an inverted channel has every pilot and data sum negated, and only Track wipes
  wire [`DGN_SUM_W-1:0] dump_sum = sum_table[step_reg];
  wire pilot_word = step_reg < WORD_DATA_FIRST;
  wire chip_negative = (kind_reg == KIND_TRACK) &&
      (pilot_word ? s_dump_pilot_chip[lane_reg] : s_dump_data_chip[lane_reg]);
  wire negate = chip_negative ^ inverted[channel_reg];
  wire [`DGN_COHERENT_W-1:0] dump_extended = {
    {(`DGN_COHERENT_W - `DGN_SUM_W) {dump_sum[`DGN_SUM_W-1]}}, dump_sum
  };
  wire [`DGN_PERIOD_LOW_W-1:0] lane_period =
      s_dump_period[lane_reg*`DGN_PERIOD_LOW_W+:`DGN_PERIOD_LOW_W];
  wire [`DGN_SEC_INDEX_W-1:0] lane_data_index =
      s_dump_data_index[lane_reg*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W];
  wire [`DGN_DATA_W-1:0] dump_epoch = {
    lane_period, s_dump_position[lane_reg*`DGN_POSITION_W+:`DGN_POSITION_W]
  };
  wire [`DGN_DATA_W-1:0] dump_indices = {
    job_type_reg,
    s_dump_pilot_index[lane_reg*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W],
    1'b0,
    transition_reg,
    lane_data_index,
    4'd0,
    generation_of[channel_reg],
    1'b0,
    interval_of[channel_reg]
  };

  // soft symbols: whole symbols, data index 0 to Ld - 1, in Track
  wire symbol_start = lane_data_index == {`DGN_SEC_INDEX_W{1'b0}};
  wire symbol_continue = !symbol_start && symbol_open_reg[channel_reg] &&
      (lane_data_index == symbol_next_reg);
  wire symbol_take = (kind_reg == KIND_TRACK) && (symbol_start || symbol_continue);
  wire [`DGN_SEC_INDEX_W-1:0] symbol_after = lane_data_index + 1'b1;
  wire symbol_complete = symbol_take && (symbol_after == sec_data_length);
  wire symbol_emit = symbol_complete && symbols_enable[channel_reg];

  // word modes: pilot over the whole interval, data over its last min(TP, 10) periods
  reg word_write;
  reg word_add;
  reg word_negate;
  reg [`DGN_DATA_W-1:0] word_value;

  // a sum is negated a stage after its selection, to keep the negation off the mux path
  always @(*) begin
    word_write  = 1'b0;
    word_add    = 1'b0;
    word_negate = negate;
    word_value  = dump_extended;
    if (step_reg < WORD_EPOCH) begin
      case (kind_reg)
        KIND_TRACK: begin
          if (pilot_word) begin
            word_write = track_sums_reg;
            word_add   = track_sums_reg && (period_reg != 0);
          end else begin
            word_write = track_sums_reg && (period_reg >= data_first_reg);
            word_add   = track_sums_reg && (period_reg > data_first_reg);
          end
        end
        KIND_PULLIN: begin
          word_write = 1'b1;
          word_add   = 1'b1;
        end
        default: word_write = 1'b1;
      endcase
    end else if (step_reg == WORD_EPOCH) begin
      word_negate = 1'b0;
      word_value  = dump_epoch;
      word_write  = (kind_reg != KIND_HALF) && ((kind_reg != KIND_TRACK) || track_sums_reg);
    end else if (step_reg == WORD_INDICES) begin
      word_negate = 1'b0;
      word_value  = dump_indices;
      word_write  = (kind_reg != KIND_HALF) && ((kind_reg != KIND_TRACK) || track_sums_reg);
    end else if (step_reg == WORD_SYMBOL) begin
      word_write = symbol_take;
      word_add   = symbol_continue;
    end else if (step_reg == WORD_SYMBOL_COUNT) begin
      word_negate = 1'b0;
      word_value = {{(`DGN_DATA_W - 1) {1'b0}}, 1'b1};
      word_write = symbol_emit;
      word_add = symbol_counted_reg[channel_reg];
    end else begin
      word_write = kind_reg == KIND_HALF;
    end
  end

  // read, add and write pipeline. The read data is registered ahead of the adder because
  // the memory's output select has a high fan-out.
  reg b_valid_reg;
  reg b_add_reg;
  reg b_negate_reg;
  reg [4:0] b_word_reg;
  reg [`DGN_DATA_W-1:0] b_value_reg;
  reg d_valid_reg;
  reg [4:0] d_word_reg;
  reg [`DGN_DATA_W-1:0] d_sum_reg;
  reg [`DGN_DATA_W-1:0] d_term_reg;
  reg c_valid_reg;
  reg [4:0] c_word_reg;
  reg [`DGN_DATA_W-1:0] c_value_reg;
  reg r_valid_reg;
  reg [4:0] r_word_reg;

  wire issue = sums_state_reg == S_DUMP;
  wire read_issue = sums_state_reg == S_READ;
  wire [2*`DGN_DATA_W-1:0] ram_row;
  reg read_enable_reg;
  assign ram_rdata = r_word_reg[0] ? ram_row[`DGN_DATA_W+:`DGN_DATA_W] : ram_row[0+:`DGN_DATA_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      read_enable_reg <= 1'b0;
    end else begin
      b_valid_reg <= issue && word_write;
      d_valid_reg <= b_valid_reg;
      c_valid_reg <= d_valid_reg || track_done;
      r_valid_reg <= read_issue;
      read_enable_reg <= (sums_state_next == S_DUMP) || (sums_state_next == S_READ) ||
          (sums_state_next == S_CONTEXT);
    end
  end

  always @(posedge clk) begin
    b_add_reg <= word_add;
    b_negate_reg <= word_negate;
    b_word_reg <= step_reg;
    b_value_reg <= word_value;
    d_word_reg <= b_word_reg;
    d_sum_reg <= b_add_reg ? ram_rdata : {`DGN_DATA_W{1'b0}};
    d_term_reg <= b_negate_reg ? -b_value_reg : b_value_reg;
    c_word_reg <= track_done ? WORD_CONTEXT : d_word_reg;
    c_value_reg <= track_done ? context_word : d_sum_reg + d_term_reg;
    r_word_reg <= step_reg;
  end

  // every word of a dump or read-out is read, so the read enable comes from a flop. A read
  // and a write of one dump are three words apart and never share a row.
  wire [2*`DGN_DATA_W-1:0] write_mask = c_word_reg[0] ? {{`DGN_DATA_W{1'b1}}, {`DGN_DATA_W{1'b0}}} :
      {{`DGN_DATA_W{1'b0}}, {`DGN_DATA_W{1'b1}}};

  dgn_ram_1r1w #(
      .DEPTH (CHANNELS * 16),
      .WIDTH (2 * `DGN_DATA_W),
      .ADDR_W(ROW_W)
  ) u_sums (
      .clk    (clk),
      .rd_en  (read_enable_reg),
      .rd_addr({channel_reg, step_reg[4:1]}),
      .rd_data(ram_row),
      .wr_en  (c_valid_reg),
      .wr_addr({channel_reg, c_word_reg[4:1]}),
      .wr_data({c_value_reg, c_value_reg}),
      .wr_mask(write_mask)
  );

  // pull-in and NH sync dumps visit the synchronization engine first
  wire [`DGN_SUM_W-1:0] lane_pilot_prompt = lane_sums[`DGN_SUM_PPI*`DGN_SUM_W+:`DGN_SUM_W];
  wire [`DGN_SUM_W-1:0] lane_data_prompt = lane_sums[`DGN_SUM_DPI*`DGN_SUM_W+:`DGN_SUM_W];

  assign m_sync_valid = sums_state_reg == S_SYNC;
  assign m_sync_channel = channel_reg;
  assign m_sync_pullin = kind_reg == KIND_PULLIN;
  assign m_sync_pilot = inverted[channel_reg] ? -lane_pilot_prompt : lane_pilot_prompt;
  assign m_sync_data = inverted[channel_reg] ? -lane_data_prompt : lane_data_prompt;
  assign m_sync_period = lane_period;

  always @(posedge clk) begin
    if (sums_state_reg == S_IDLE) begin
      job_type_reg   <= `DGN_JOB_TRACK;
      transition_reg <= 2'd0;
    end else if ((sums_state_reg == S_SYNC) && m_sync_done) begin
      job_type_reg   <= sync_type;
      transition_reg <= sync_transition;
    end
  end

  // interval end and queue
  wire dump_done = (sums_state_reg == S_DUMP_DONE) && dump_current &&
      !(s_clear_valid && (s_clear_channel == channel_reg));
  assign track_done = dump_done && (kind_reg == KIND_TRACK);
  wire interval_end = dump_done && (kind_reg != KIND_HALF) && last_reg &&
      ((kind_reg != KIND_TRACK) || track_sums_reg);
  wire end_push = interval_end && ((kind_reg != KIND_TRACK) || records_enable[channel_reg] ||
                                   loop_enable[channel_reg]);
  wire read_done = sums_state_reg == S_READ_DONE;

  // a full-period dump of a channel in Reacquire is dropped here and noted for its request
  assign reacq_dump = (sums_state_reg == S_DROP) && dump_current && !s_dump_half[lane_reg] &&
      (state_of[channel_reg] == `DGN_STATE_REACQUIRE);
  assign reacq_channel = channel_reg;
  assign reacq_epoch = dump_epoch;
  assign reacq_pilot_index = s_dump_pilot_index[lane_reg*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W];
  reg  skip_end_reg;
  wire drop_skip_end = (sums_state_reg == S_DROP) && skip_end_reg;

  always @(posedge clk) begin
    if (sums_state_reg == S_IDLE) skip_end_reg <= found_skip_end;
  end

  // context of the dump's channel, read before the dump and written back through the last
  // stage of the sums pipeline once it has drained
  assign context_word = {
    {(`DGN_DATA_W - 8 - `DGN_SEC_INDEX_W) {1'b0}},
    symbol_after,
    1'b0,
    track_sums_reg ? (last_reg ? {`DGN_TP_W{1'b0}} : period_reg + 1'b1) : position_held_reg
  };

  always @(posedge clk) begin
    if (sums_state_reg == S_IDLE) begin
      aligned_found_reg  <= aligned_reg[found_channel];
      interval_found_reg <= found_interval;
    end
    if (sums_state_reg == S_DECIDE) begin
      position_held_reg <= context_position;
      symbol_next_reg   <= context_symbol;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_reg <= {CHANNELS{1'b0}};
      pending_reg <= {CHANNELS{1'b0}};
      half_seen_reg <= {CHANNELS{1'b0}};
      skip_reg <= {CHANNELS{1'b0}};
      symbol_open_reg <= {CHANNELS{1'b0}};
      symbol_counted_reg <= {CHANNELS{1'b0}};
      fifo_write_reg <= {FIFO_W{1'b0}};
      fifo_read_reg <= {FIFO_W{1'b0}};
      fifo_level_reg <= {(FIFO_W + 1) {1'b0}};
    end else begin
      if (drop_skip_end) skip_reg[channel_reg] <= 1'b0;

      if (dump_done && track_sums_reg && (kind_reg == KIND_TRACK)) begin
        aligned_reg[channel_reg] <= 1'b1;
      end

      if (dump_done && (kind_reg == KIND_HALF)) half_seen_reg[channel_reg] <= 1'b1;
      if (dump_done && (kind_reg == KIND_PULLIN)) half_seen_reg[channel_reg] <= 1'b0;

      if (track_done) begin
        symbol_open_reg[channel_reg] <= symbol_take && !symbol_complete;
        if (symbol_emit) symbol_counted_reg[channel_reg] <= 1'b1;
      end

      if (s_clear_valid) begin
        aligned_reg[s_clear_channel] <= 1'b0;
        half_seen_reg[s_clear_channel] <= 1'b0;
        skip_reg[s_clear_channel] <= s_clear_skip;
        symbol_open_reg[s_clear_channel] <= 1'b0;
        symbol_counted_reg[s_clear_channel] <= 1'b0;
      end

      if (end_push) begin
        pending_reg[channel_reg] <= 1'b1;
        fifo_write_reg <= fifo_write_reg + 1'b1;
      end

      if (read_done) begin
        pending_reg[channel_reg] <= 1'b0;
        fifo_read_reg <= fifo_read_reg + 1'b1;
      end

      if (end_push && !read_done) fifo_level_reg <= fifo_level_reg + 1'b1;
      else if (read_done && !end_push) fifo_level_reg <= fifo_level_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (end_push) begin
      fifo_channel_reg[fifo_write_reg] <= channel_reg;
      fifo_half_reg[fifo_write_reg] <= kind_reg == KIND_PULLIN;
    end
  end

  // soft symbol record, held until the records unit takes it
  reg symbol_valid_reg;
  reg [`DGN_CHANNEL_W-1:0] symbol_channel_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] symbol_period_reg;
  reg [`DGN_DATA_W-1:0] symbol_value_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] symbol_count_reg;
  reg [`DGN_GEN_W-1:0] symbol_generation_reg;
  wire symbol_current = symbol_generation_reg == generation_of[symbol_channel_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_valid_reg <= 1'b0;
    end else if (track_done && symbol_emit) begin
      symbol_valid_reg <= 1'b1;
    end else if (m_symbol_ready || (!symbol_current && !m_symbol_locked)) begin
      symbol_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (c_valid_reg && (c_word_reg == WORD_SYMBOL)) symbol_value_reg <= c_value_reg;
    if (c_valid_reg && (c_word_reg == WORD_SYMBOL_COUNT))
      symbol_count_reg <= c_value_reg[`DGN_PERIOD_LOW_W-1:0] - 1'b1;
    if (track_done) begin
      symbol_channel_reg <= channel_reg;
      symbol_period_reg <= lane_period;
      symbol_generation_reg <= generation_of[channel_reg];
    end
  end

  // a symbol of an older generation is dropped unless it is already on its port
  assign symbol_busy = symbol_valid_reg;
  assign m_symbol_valid = symbol_valid_reg && (symbol_current || m_symbol_locked);
  assign m_symbol_channel = symbol_channel_reg;
  assign m_symbol_word = {symbol_period_reg, symbol_count_reg};
  assign m_symbol_value = symbol_value_reg;

  // finished interval, held until its loop job and record are out
  reg [`DGN_DATA_W-1:0] out_word_reg[0:WORD_LAST];
  reg [`DGN_CHANNEL_W-1:0] out_channel_reg;
  reg [`DGN_JOB_FLAGS_W-1:0] out_flags_reg;
  reg need_job_reg;
  reg need_record_reg;

  // the index word is the last read of a Track interval, still on the memory port
  wire read_landing = r_word_reg == WORD_INDICES;
  wire [`DGN_GEN_W-1:0] read_generation = read_landing ? ram_rdata[11:8] :
      out_word_reg[WORD_INDICES][11:8];
  wire [`DGN_JOB_TYPE_W-1:0] read_type = read_landing ? ram_rdata[31:29] :
      out_word_reg[WORD_INDICES][31:29];
  wire read_current = read_generation == generation_of[channel_reg];
  wire read_track = read_type == `DGN_JOB_TRACK;
  wire out_current = out_word_reg[WORD_INDICES][11:8] == generation_of[out_channel_reg];

  always @(posedge clk) begin
    if (r_valid_reg) out_word_reg[r_word_reg] <= ram_rdata;
    if (read_done) begin
      out_channel_reg <= channel_reg;
      out_flags_reg   <= job_flags[channel_reg*`DGN_JOB_FLAGS_W+:`DGN_JOB_FLAGS_W];
    end
  end

  // an interval of an older generation is dropped unless it is already on its port
  always @(posedge clk) begin
    if (!rst_n) begin
      need_job_reg <= 1'b0;
      need_record_reg <= 1'b0;
    end else if (read_done) begin
      need_job_reg <= read_current && (!read_track || loop_enable[channel_reg]);
      need_record_reg <= read_current && read_track && records_enable[channel_reg];
    end else begin
      if (m_track_ready || (!out_current && !m_track_locked)) need_job_reg <= 1'b0;
      if (m_corr_ready || (!out_current && !m_corr_locked)) need_record_reg <= 1'b0;
    end
  end

  assign out_busy = need_job_reg || need_record_reg;
  assign m_track_valid = need_job_reg && out_current;
  assign m_corr_valid = need_record_reg && out_current;
  assign out_channel = out_channel_reg;
  assign out_flags = out_flags_reg;
  assign out_epoch = out_word_reg[WORD_EPOCH];
  assign out_indices = out_word_reg[WORD_INDICES];

  generate
    for (g = 0; g < `DGN_SUMS; g = g + 1) begin : g_out
      assign out_sums[g*`DGN_COHERENT_W+:`DGN_COHERENT_W] = out_word_reg[g];
    end
    for (g = 0; g < 4; g = g + 1) begin : g_half
      assign out_half_sums[g*`DGN_COHERENT_W+:`DGN_COHERENT_W] = out_word_reg[WORD_HALF_FIRST+g];
    end
  endgenerate

endmodule
