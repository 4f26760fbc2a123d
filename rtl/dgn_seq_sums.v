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

    input wire                      s_clear_valid,
    input wire [`DGN_CHANNEL_W-1:0] s_clear_channel,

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
    output wire [`DGN_COHERENT_SUMS_W-1:0] out_sums

);

  localparam CHANNELS = LANES * LANE_CHANNELS;
  localparam SLOT_BITS = $clog2(LANE_CHANNELS);
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer SLOT_LIMIT = LANE_CHANNELS - 1;
  localparam [`DGN_SLOT_W-1:0] SLOT_MASK = SLOT_LIMIT[`DGN_SLOT_W-1:0];
  localparam FIFO_W = $clog2(CHANNELS);
  localparam ROW_W = `DGN_CHANNEL_W + 4;

  // rows of a channel: the twelve sums, then the epoch and index words of the record
  localparam [3:0] WORD_EPOCH = 4'd12;
  localparam [3:0] WORD_INDICES = 4'd13;
  localparam [3:0] WORD_DATA_FIRST = `DGN_SUM_DEI;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_DROP = 3'd1;
  localparam [2:0] S_DUMP = 3'd2;
  localparam [2:0] S_DUMP_DRAIN = 3'd3;
  localparam [2:0] S_DUMP_DONE = 3'd4;
  localparam [2:0] S_READ = 3'd5;
  localparam [2:0] S_READ_DONE = 3'd6;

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
  reg [`DGN_TP_W-1:0] position_reg[0:CHANNELS-1];

  // interval queue, one entry per channel at most
  reg [`DGN_CHANNEL_W-1:0] fifo_channel_reg[0:CHANNELS-1];
  reg [FIFO_W-1:0] fifo_write_reg;
  reg [FIFO_W-1:0] fifo_read_reg;
  reg [FIFO_W:0] fifo_level_reg;

  reg [2:0] sums_state_reg;
  reg [2:0] sums_state_next;
  reg [LANE_W-1:0] lane_reg;
  reg [LANE_W-1:0] lane_next;
  reg [`DGN_CHANNEL_W-1:0] channel_reg;
  reg [`DGN_CHANNEL_W-1:0] channel_next;
  reg [3:0] step_reg;
  reg [3:0] step_next;
  reg [`DGN_TP_W-1:0] period_reg;
  reg [`DGN_TP_W-1:0] period_next;
  reg [`DGN_TP_W-1:0] data_first_reg;
  reg [`DGN_TP_W-1:0] data_first_next;
  reg last_reg;
  reg last_next;

  // dump selection, lowest lane first
  reg found;
  reg found_drop;
  reg [LANE_W-1:0] found_lane;
  reg [`DGN_CHANNEL_W-1:0] found_channel;
  reg [`DGN_CHANNEL_W-1:0] candidate_channel;
  reg candidate_drop;
  reg [`DGN_TP_W-1:0] candidate_interval;
  integer lane;

  always @(*) begin
    found = 1'b0;
    found_drop = 1'b0;
    found_lane = 0;
    found_channel = {`DGN_CHANNEL_W{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      candidate_channel =
          lane_channel(lane[LANE_W-1:0], s_dump_channel[lane*`DGN_SLOT_W+:`DGN_SLOT_W]);
      candidate_interval = interval_of[candidate_channel];
      candidate_drop = s_dump_half[lane] ||
          (s_dump_generation[lane*`DGN_GEN_W+:`DGN_GEN_W] !=
           generation_of[candidate_channel]) ||
          (state_of[candidate_channel] != `DGN_STATE_TRACK) ||
          (!aligned_reg[candidate_channel] && !aligned_index(
          s_dump_data_index[lane*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W], candidate_interval));
      if (s_dump_valid[lane] && (candidate_drop || !pending_reg[candidate_channel])) begin
        found = 1'b1;
        found_drop = candidate_drop;
        found_lane = lane[LANE_W-1:0];
        found_channel = candidate_channel;
      end
    end
  end

  wire [`DGN_TP_W-1:0] found_interval = interval_of[found_channel];
  wire out_busy;
  wire fifo_empty = fifo_level_reg == 0;
  wire [`DGN_CHANNEL_W-1:0] fifo_head = fifo_channel_reg[fifo_read_reg];

  always @(*) begin
    sums_state_next = sums_state_reg;
    lane_next = lane_reg;
    channel_next = channel_reg;
    step_next = step_reg;
    period_next = period_reg;
    data_first_next = data_first_reg;
    last_next = last_reg;

    case (sums_state_reg)
      S_IDLE: begin
        step_next = 4'd0;
        if (found) begin
          lane_next = found_lane;
          channel_next = found_channel;
          period_next = aligned_reg[found_channel] ? position_reg[found_channel] : 7'd0;
          data_first_next = (found_interval > 7'd10) ? found_interval - 7'd10 : 7'd0;
          last_next = (period_next + 1'b1) == found_interval;
          sums_state_next = found_drop ? S_DROP : S_DUMP;
        end else if (!fifo_empty && !out_busy) begin
          channel_next = fifo_head;
          sums_state_next = S_READ;
        end
      end

      S_DROP: sums_state_next = S_IDLE;

      S_DUMP: begin
        step_next = step_reg + 1'b1;
        if (step_reg == WORD_INDICES) sums_state_next = S_DUMP_DRAIN;
      end

      S_DUMP_DRAIN: sums_state_next = S_DUMP_DONE;

      S_DUMP_DONE: sums_state_next = S_IDLE;

      S_READ: begin
        step_next = step_reg + 1'b1;
        if (step_reg == WORD_INDICES) sums_state_next = S_READ_DONE;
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
      step_reg <= 4'd0;
      period_reg <= {`DGN_TP_W{1'b0}};
      data_first_reg <= {`DGN_TP_W{1'b0}};
      last_reg <= 1'b0;
    end else begin
      sums_state_reg <= sums_state_next;
      lane_reg <= lane_next;
      channel_reg <= channel_next;
      step_reg <= step_next;
      period_reg <= period_next;
      data_first_reg <= data_first_next;
      last_reg <= last_next;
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
  wire [`DGN_SUM_W-1:0] sum_table[0:15];

  generate
    for (g = 0; g < 16; g = g + 1) begin : g_sum_table
      if (g < `DGN_SUMS) begin : g_sum
        assign sum_table[g] = lane_sums[g*`DGN_SUM_W+:`DGN_SUM_W];
      end else begin : g_meta
        assign sum_table[g] = {`DGN_SUM_W{1'b0}};
      end
    end
  endgenerate

  wire [`DGN_SUM_W-1:0] dump_sum = sum_table[step_reg];
  wire pilot_word = step_reg < WORD_DATA_FIRST;
  wire chip_negative = pilot_word ? s_dump_pilot_chip[lane_reg] : s_dump_data_chip[lane_reg];
  wire [`DGN_COHERENT_W-1:0] dump_extended = {
    {(`DGN_COHERENT_W - `DGN_SUM_W) {dump_sum[`DGN_SUM_W-1]}}, dump_sum
  };
  wire [`DGN_COHERENT_W-1:0] dump_product = chip_negative ? -dump_extended : dump_extended;
  wire [`DGN_DATA_W-1:0] dump_epoch = {
    s_dump_period[lane_reg*`DGN_PERIOD_LOW_W+:`DGN_PERIOD_LOW_W],
    s_dump_position[lane_reg*`DGN_POSITION_W+:`DGN_POSITION_W]
  };
  wire [`DGN_DATA_W-1:0] dump_indices = {
    3'd0,
    s_dump_pilot_index[lane_reg*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W],
    3'd0,
    s_dump_data_index[lane_reg*`DGN_SEC_INDEX_W+:`DGN_SEC_INDEX_W],
    4'd0,
    generation_of[channel_reg],
    1'b0,
    interval_of[channel_reg]
  };

  // word modes: pilot over the whole interval, data over its last min(TP, 10) periods
  reg word_write;
  reg word_add;
  reg [`DGN_DATA_W-1:0] word_value;

  always @(*) begin
    word_write = 1'b1;
    word_add   = 1'b0;
    word_value = dump_product;
    if (step_reg == WORD_EPOCH) begin
      word_value = dump_epoch;
    end else if (step_reg == WORD_INDICES) begin
      word_value = dump_indices;
    end else if (pilot_word) begin
      word_add = period_reg != 0;
    end else begin
      word_write = period_reg >= data_first_reg;
      word_add   = period_reg > data_first_reg;
    end
  end

  // read, add, write pipeline
  reg b_valid_reg;
  reg b_add_reg;
  reg [3:0] b_word_reg;
  reg [`DGN_DATA_W-1:0] b_value_reg;
  reg c_valid_reg;
  reg [3:0] c_word_reg;
  reg [`DGN_DATA_W-1:0] c_value_reg;
  reg r_valid_reg;
  reg [3:0] r_word_reg;

  wire issue = sums_state_reg == S_DUMP;
  wire read_issue = sums_state_reg == S_READ;
  wire [`DGN_DATA_W-1:0] ram_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= issue && word_write;
      c_valid_reg <= b_valid_reg;
      r_valid_reg <= read_issue;
    end
  end

  always @(posedge clk) begin
    b_add_reg   <= word_add;
    b_word_reg  <= step_reg;
    b_value_reg <= word_value;
    c_word_reg  <= b_word_reg;
    c_value_reg <= (b_add_reg ? ram_rdata : {`DGN_DATA_W{1'b0}}) + b_value_reg;
    r_word_reg  <= step_reg;
  end

  wire ram_read = (issue && word_add) || read_issue;

  dgn_ram_1r1w #(
      .DEPTH (CHANNELS * 16),
      .WIDTH (`DGN_DATA_W),
      .ADDR_W(ROW_W)
  ) u_sums (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr({channel_reg, step_reg}),
      .rd_data(ram_rdata),
      .wr_en  (c_valid_reg),
      .wr_addr({channel_reg, c_word_reg}),
      .wr_data(c_value_reg),
      .wr_mask({`DGN_DATA_W{1'b1}})
  );

  // interval end and queue
  wire dump_current = s_dump_generation[lane_reg*`DGN_GEN_W+:`DGN_GEN_W] == generation_of[channel_reg];
  wire dump_done = (sums_state_reg == S_DUMP_DONE) && dump_current &&
      !(s_clear_valid && (s_clear_channel == channel_reg));
  wire interval_end = dump_done && last_reg;
  wire end_push = interval_end && (records_enable[channel_reg] || loop_enable[channel_reg]);
  wire read_done = sums_state_reg == S_READ_DONE;
  integer channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_reg <= {CHANNELS{1'b0}};
      pending_reg <= {CHANNELS{1'b0}};
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        position_reg[channel] <= {`DGN_TP_W{1'b0}};
      end
      fifo_write_reg <= {FIFO_W{1'b0}};
      fifo_read_reg  <= {FIFO_W{1'b0}};
      fifo_level_reg <= {(FIFO_W + 1) {1'b0}};
    end else begin
      if (s_clear_valid) begin
        aligned_reg[s_clear_channel]  <= 1'b0;
        position_reg[s_clear_channel] <= {`DGN_TP_W{1'b0}};
      end

      if (dump_done) begin
        aligned_reg[channel_reg]  <= 1'b1;
        position_reg[channel_reg] <= last_reg ? {`DGN_TP_W{1'b0}} : period_reg + 1'b1;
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
    if (end_push) fifo_channel_reg[fifo_write_reg] <= channel_reg;
  end

  // finished interval, held until its loop job and record are out
  reg [`DGN_DATA_W-1:0] out_word_reg[0:WORD_INDICES];
  reg [`DGN_CHANNEL_W-1:0] out_channel_reg;
  reg [`DGN_JOB_FLAGS_W-1:0] out_flags_reg;
  reg need_job_reg;
  reg need_record_reg;

  wire read_current = ram_rdata[11:8] == generation_of[channel_reg];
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
      need_job_reg <= read_current && loop_enable[channel_reg];
      need_record_reg <= read_current && records_enable[channel_reg];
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
  endgenerate

endmodule
