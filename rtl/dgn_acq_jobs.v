`include "dgn_defs.vh"

module dgn_acq_jobs #(
    parameter CHANNELS = `DGN_CHANNELS
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           s_cfg_valid,
    input  wire                           s_cfg_write,
    input  wire [        `DGN_ADDR_W-1:0] s_cfg_addr,
    input  wire [        `DGN_DATA_W-1:0] s_cfg_wdata,
    output reg                            s_cfg_ack,
    output reg                            s_cfg_error,
    output reg  [        `DGN_DATA_W-1:0] s_cfg_rdata,
    output reg  [                    4:0] capture_threshold,
    output reg                            cancel,
    input  wire [        `DGN_CHIP_W-1:0] code_length,
    input  wire                           busy,
    input  wire                           skip_seen,
    output reg                            refused_event,
    input  wire [CHANNELS*`DGN_GEN_W-1:0] channel_generation,
    output wire [           CHANNELS-1:0] channel_advanced,
    input  wire                           s_reacq_valid,
    output reg                            s_reacq_ready,
    input  wire [        `DGN_WORD_W-1:0] s_reacq_data,
    input  wire                           s_reacq_last,
    output wire                           job_load,
    output wire                           job_start,
    output wire                           job_reacq,
    output wire                           reacq_refused,
    output wire                           job_handoff,
    output wire [     `DGN_CHANNEL_W-1:0] job_channel,
    output wire [         `DGN_GEN_W-1:0] job_generation,
    output wire [        `DGN_RATE_W-1:0] job_rate,
    output wire [                   15:0] job_first_bin,
    output wire [                    7:0] job_bin_count,
    output wire [                   15:0] job_bin_step,
    output wire [                   10:0] job_first_block,
    output wire [                    9:0] job_block_count,
    output wire [                    4:0] job_pairs,
    output wire [                    7:0] job_terms,
    output wire [                    6:0] job_coherent,
    output wire [                   31:0] job_threshold,
    output wire [                    1:0] job_mode,
    output wire                           job_stop_enable,
    output wire [   `DGN_SEC_INDEX_W-1:0] job_nh_phase,
    output wire [                    3:0] job_scale,
    output wire [      2*`DGN_LFSR_W-1:0] job_data_states,
    output wire [      2*`DGN_LFSR_W-1:0] job_pilot_states,
    output wire [      `DGN_PERIOD_W-1:0] job_reference,
    output wire [                    3:0] job_number
);

  // register offsets within the search window
  localparam [7:0] OFFSET_BINS = 8'h00;
  localparam [7:0] OFFSET_STEP = 8'h04;
  localparam [7:0] OFFSET_BLOCKS = 8'h08;
  localparam [7:0] OFFSET_COUNTS = 8'h0C;
  localparam [7:0] OFFSET_THRESHOLD = 8'h10;
  localparam [7:0] OFFSET_CONTROL = 8'h14;
  localparam [7:0] OFFSET_DATA = 8'h18;
  localparam [7:0] OFFSET_PILOT = 8'h1C;
  localparam [7:0] OFFSET_REFERENCE = 8'h20;
  localparam [7:0] OFFSET_CAPTURE = 8'h24;
  localparam [7:0] OFFSET_PUSH = 8'h30;
  localparam [7:0] OFFSET_CANCEL = 8'h34;
  localparam [7:0] OFFSET_STATUS = 8'h38;
  localparam [7:0] OFFSET_REACQ_CONFIG = 8'h40;
  localparam [7:0] OFFSET_REACQ_THRESHOLD = 8'h44;
  localparam [4:0] CAPTURE_RESET = 5'd4;

  // packed job row
  localparam AT_BINS = 0;
  localparam AT_STEP = 24;
  localparam AT_BLOCKS = 40;
  localparam AT_COUNTS = 60;
  localparam AT_THRESHOLD = 80;
  localparam AT_CONTROL = 112;
  localparam AT_DATA = 129;
  localparam AT_PILOT = 155;
  localparam AT_REFERENCE = 181;
  localparam AT_NUMBER = 213;
  localparam AT_GENERATION = 217;
  localparam JOB_W = 221;

  // fields of a row, each written under its own mask
  localparam FIELDS = 10;
  localparam FIELD_BINS = 0;
  localparam FIELD_STEP = 1;
  localparam FIELD_BLOCKS = 2;
  localparam FIELD_COUNTS = 3;
  localparam FIELD_THRESHOLD = 4;
  localparam FIELD_CONTROL = 5;
  localparam FIELD_DATA = 6;
  localparam FIELD_PILOT = 7;
  localparam FIELD_REFERENCE = 8;
  localparam FIELD_LAST = 9;
  localparam [FIELDS-1:0] SELECT_LAST = {1'b1, {(FIELDS - 1) {1'b0}}};

  // the mask selects are registered once per register file column, so the
  // mask pins are driven from flops and never from the offset decode
  localparam COLUMN_BITS = 46;
  localparam COLUMNS = (JOB_W + COLUMN_BITS - 1) / COLUMN_BITS;

  // rows 0 to 15 hold the queue, row 16 the staging registers, row 17 the
  // reacquisition settings in the fields of the job they form, and row 18
  // the channel request as it streams in
  localparam ROW_W = 5;
  localparam [ROW_W-1:0] ROW_STAGING = 5'd16;
  localparam [ROW_W-1:0] ROW_REACQ = 5'd17;
  localparam [ROW_W-1:0] ROW_REQUEST = 5'd18;
  localparam [3:0] LEVEL_FULL = 4'd15;
  localparam [6:0] MAX_COHERENT = 7'd100;
  localparam [3:0] MAX_REACQ_BLOCKS = 4'd9;
  localparam [31:0] REACQ_CONFIG_RESET = `DGN_REACQ_CONFIG_RESET;
  localparam [3:0] REACQ_BLOCKS_RESET = REACQ_CONFIG_RESET[3:0];
  localparam [3:0] REACQ_SCALE_RESET = REACQ_CONFIG_RESET[27:24];

  // request words
  localparam [2:0] WORD_HEADER = 3'd0;
  localparam [2:0] WORD_RATE = 3'd1;
  localparam [2:0] WORD_POSITION = 3'd2;
  localparam [2:0] WORD_DATA = 3'd3;
  localparam [2:0] WORD_PILOT = 3'd4;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_READ_WAIT = 4'd1;
  localparam [3:0] STATE_READ = 4'd2;
  localparam [3:0] STATE_PUSH_WAIT = 4'd3;
  localparam [3:0] STATE_PUSH_CHECK = 4'd4;
  localparam [3:0] STATE_PUSH = 4'd5;
  localparam [3:0] STATE_START_WAIT = 4'd6;
  localparam [3:0] STATE_START = 4'd7;
  localparam [3:0] STATE_COPY = 4'd8;
  localparam [3:0] STATE_INIT = 4'd9;
  localparam [3:0] STATE_REACQ_WAIT = 4'd10;
  localparam [3:0] STATE_REACQ_LOAD = 4'd11;
  localparam [3:0] STATE_SETTINGS_WAIT = 4'd12;
  localparam [3:0] STATE_REACQ = 4'd13;
  localparam [3:0] STATE_CLEAR = 4'd14;

  // one-hot field select of a register offset
  function [FIELDS-1:0] field_select;
    input [7:0] register_offset;
    begin
      field_select = {FIELDS{1'b0}};
      case (register_offset)
        OFFSET_BINS: field_select[FIELD_BINS] = 1'b1;
        OFFSET_STEP: field_select[FIELD_STEP] = 1'b1;
        OFFSET_BLOCKS: field_select[FIELD_BLOCKS] = 1'b1;
        OFFSET_COUNTS: field_select[FIELD_COUNTS] = 1'b1;
        OFFSET_THRESHOLD: field_select[FIELD_THRESHOLD] = 1'b1;
        OFFSET_CONTROL: field_select[FIELD_CONTROL] = 1'b1;
        OFFSET_DATA: field_select[FIELD_DATA] = 1'b1;
        OFFSET_PILOT: field_select[FIELD_PILOT] = 1'b1;
        default: field_select[FIELD_REFERENCE] = 1'b1;
      endcase
    end
  endfunction

  // field that holds bit index of a row
  function integer field_at;
    input integer index;
    begin
      if (index >= AT_NUMBER) field_at = FIELD_LAST;
      else if (index >= AT_REFERENCE) field_at = FIELD_REFERENCE;
      else if (index >= AT_PILOT) field_at = FIELD_PILOT;
      else if (index >= AT_DATA) field_at = FIELD_DATA;
      else if (index >= AT_CONTROL) field_at = FIELD_CONTROL;
      else if (index >= AT_THRESHOLD) field_at = FIELD_THRESHOLD;
      else if (index >= AT_COUNTS) field_at = FIELD_COUNTS;
      else if (index >= AT_BLOCKS) field_at = FIELD_BLOCKS;
      else if (index >= AT_STEP) field_at = FIELD_STEP;
      else field_at = FIELD_BINS;
    end
  endfunction

  reg  [               3:0] state_reg;
  reg  [               3:0] head_reg;
  reg  [               3:0] tail_reg;
  reg  [               3:0] level_reg;
  reg  [               3:0] number_reg;
  reg                       skip_seen_reg;
  reg                       refused_seen_reg;
  reg  [               7:0] offset_reg;
  reg                       reacq_current_reg;
  reg                       copy_reg;

  // register file controls, all from flops to keep the macro pins off the decode
  reg                       read_enable_reg;
  reg  [         ROW_W-1:0] read_row_reg;
  reg                       write_enable_reg;
  reg  [         ROW_W-1:0] write_row_reg;
  reg  [   `DGN_DATA_W-1:0] write_word_reg;
  reg  [COLUMNS*FIELDS-1:0] select_reg;

  wire [         JOB_W-1:0] row_data;
  wire [         JOB_W-1:0] write_data;
  wire [         JOB_W-1:0] write_mask;

  dgn_ram_1r1w #(
      .DEPTH (32),
      .WIDTH (JOB_W),
      .ADDR_W(ROW_W)
  ) u_rows (
      .clk    (clk),
      .rd_en  (read_enable_reg),
      .rd_addr(read_row_reg),
      .rd_data(row_data),
      .wr_en  (write_enable_reg),
      .wr_addr(write_row_reg),
      .wr_data(write_data),
      .wr_mask(write_mask)
  );

  // channel request stream
  //
  // ready promises room for all five words, which are written into row 18
  // as they arrive; the request is acted on only after its last word
  reg [2:0] word_reg;
  reg request_full_reg;
  reg [`DGN_CHANNEL_W-1:0] request_channel_reg;
  reg [`DGN_GEN_W-1:0] request_generation_reg;

  wire request_word = s_reacq_valid && s_reacq_ready;
  wire request_header = request_word && (word_reg == WORD_HEADER);
  wire request_done = request_word && s_reacq_last;
  wire request_release = (state_reg == STATE_REACQ);

  // the LFSR words take the layout of the staging registers
  wire [`DGN_DATA_W-1:0] request_states = {
    3'd0, s_reacq_data[`DGN_LFSR_W+:`DGN_LFSR_W], 3'd0, s_reacq_data[0+:`DGN_LFSR_W]
  };
  reg [`DGN_DATA_W-1:0] request_value;
  reg [FIELDS-1:0] request_select;

  always @(*) begin
    request_value  = s_reacq_data;
    request_select = {FIELDS{1'b0}};
    case (word_reg)
      WORD_HEADER: request_select[FIELD_THRESHOLD] = 1'b1;
      WORD_RATE: request_select[FIELD_REFERENCE] = 1'b1;
      WORD_POSITION: request_select[FIELD_STEP] = 1'b1;
      WORD_DATA: begin
        request_value = request_states;
        request_select[FIELD_DATA] = 1'b1;
      end
      WORD_PILOT: begin
        request_value = request_states;
        request_select[FIELD_PILOT] = 1'b1;
      end
      default: request_select = {FIELDS{1'b0}};
    endcase
  end

  // decode
  wire window = (s_cfg_addr[`DGN_ADDR_W-1:8] == 4'h2);
  wire [7:0] offset = s_cfg_addr[7:0];
  wire staged = window && (offset <= OFFSET_REFERENCE) && (offset[1:0] == 2'b00);
  wire take = s_cfg_valid && !s_cfg_ack && (state_reg == STATE_IDLE) && !request_word;
  wire hit_capture = window && (offset == OFFSET_CAPTURE);
  wire hit_push = window && (offset == OFFSET_PUSH);
  wire hit_cancel = window && (offset == OFFSET_CANCEL);
  wire hit_status = window && (offset == OFFSET_STATUS);
  wire hit_reacq = window && ((offset == OFFSET_REACQ_CONFIG) || (offset == OFFSET_REACQ_THRESHOLD));

  // row 17 keeps REACQ_CONFIG in the JOB_COUNTS field and REACQ_THRESHOLD in
  // the JOB_THRESHOLD field, so their accesses take those offsets and keep
  // the decode of the row fields as it is; the scale shift is a flop
  wire [7:0] reacq_offset = (offset == OFFSET_REACQ_CONFIG) ? OFFSET_COUNTS :
      (offset == OFFSET_REACQ_THRESHOLD) ? OFFSET_THRESHOLD : offset;
  wire full = (level_reg == LEVEL_FULL);

  // a channel's request goes ahead of the queue, but a host job waiting at
  // its head goes after at most one channel job
  reg host_turn_reg;

  // R = min(c, B) is fixed by c and L as the header arrives, from a copy of
  // c kept beside row 17
  reg [3:0] reacq_blocks_reg;
  reg [3:0] reacq_scale_reg;
  reg reacq_config_read_reg;
  reg [3:0] reacq_pairs_reg;

  wire [`DGN_CHIP_W:0] blocks_sum = {1'b0, code_length} + 15'd31;
  wire [9:0] code_blocks = blocks_sum[`DGN_CHIP_W:5];
  wire [4:0] unused_blocks_sum = blocks_sum[4:0];
  wire [3:0] arriving_pairs = ({6'd0, reacq_blocks_reg} > code_blocks) ? code_blocks[3:0] :
      reacq_blocks_reg;

  wire idle = !take && (state_reg == STATE_IDLE) && !busy && !cancel;
  wire host_waits = (level_reg != 4'd0);
  wire reacq_launch = idle && request_full_reg && !(host_turn_reg && host_waits);
  wire launch = idle && host_waits && (!request_full_reg || host_turn_reg);

  // reacquisition settings in range
  wire [3:0] written_blocks = s_cfg_wdata[3:0];
  wire [7:0] written_terms = s_cfg_wdata[15:8];
  wire [6:0] written_coherent = s_cfg_wdata[22:16];
  wire reacq_legal = (offset == OFFSET_REACQ_THRESHOLD) ||
      ((written_blocks != 4'd0) && (written_blocks <= MAX_REACQ_BLOCKS) &&
      (written_terms != 8'd0) && (written_coherent != 7'd0) &&
      (written_coherent <= MAX_COHERENT));

  // handoff flags of the queue, kept per channel
  //
  // a compare of the 4-bit generation at the start misses 16 advances, so a
  // queued job also loses its handoff to any advance of its channel while it
  // waits. The queue is in push order, so the jobs that an advance reaches
  // are those from the head up to the tail at that advance, and each channel
  // keeps that tail until the head reaches it.
  reg [CHANNELS*`DGN_GEN_W-1:0] generation_seen_reg;
  reg [CHANNELS-1:0] moved_reg;
  reg [CHANNELS*4-1:0] moved_tail_reg;
  wire [CHANNELS-1:0] advanced;
  wire [CHANNELS-1:0] moved_ahead;

  genvar channel_index;
  generate
    for (
        channel_index = 0; channel_index < CHANNELS; channel_index = channel_index + 1
    ) begin : g_advanced
      assign advanced[channel_index] =
          (channel_generation[channel_index*`DGN_GEN_W+:`DGN_GEN_W] !=
           generation_seen_reg[channel_index*`DGN_GEN_W+:`DGN_GEN_W]);
      assign moved_ahead[channel_index] = moved_reg[channel_index] &&
          (moved_tail_reg[channel_index*4+:4] != head_reg);
    end
  endgenerate

  assign channel_advanced = advanced;

  // a job takes its generation in STATE_PUSH and the tail moves past it at
  // the end of that clock, so an advance from the next clock on reaches it
  integer channel;

  always @(posedge clk) begin
    generation_seen_reg <= channel_generation;
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      if (advanced[channel]) begin
        moved_reg[channel]            <= 1'b1;
        moved_tail_reg[channel*4+:4] <= tail_reg;
      end else if (!moved_ahead[channel]) begin
        moved_reg[channel] <= 1'b0;
      end
    end
    if (!rst_n || cancel) moved_reg <= {CHANNELS{1'b0}};
  end

  // staging register as read back
  reg [`DGN_DATA_W-1:0] staged_value;

  always @(*) begin
    case (offset_reg)
      OFFSET_BINS: staged_value = {8'd0, row_data[AT_BINS+:24]};
      OFFSET_STEP: staged_value = {16'd0, row_data[AT_STEP+:16]};
      OFFSET_BLOCKS:
      staged_value = {6'd0, row_data[AT_BLOCKS+10+:10], 6'd0, row_data[AT_BLOCKS+:10]};
      OFFSET_COUNTS:
      staged_value = {
        9'd0, row_data[AT_COUNTS+13+:7], row_data[AT_COUNTS+5+:8], 3'd0, row_data[AT_COUNTS+:5]
      };
      OFFSET_THRESHOLD: staged_value = row_data[AT_THRESHOLD+:32];
      OFFSET_CONTROL:
      staged_value = {
        4'd0,
        row_data[AT_CONTROL+13+:4],
        3'd0,
        row_data[AT_CONTROL+8+:5],
        4'd0,
        row_data[AT_CONTROL+4+:4],
        2'd0,
        row_data[AT_CONTROL+3],
        row_data[AT_CONTROL+2],
        2'd0,
        row_data[AT_CONTROL+:2]
      };
      OFFSET_DATA: staged_value = {3'd0, row_data[AT_DATA+13+:13], 3'd0, row_data[AT_DATA+:13]};
      OFFSET_PILOT: staged_value = {3'd0, row_data[AT_PILOT+13+:13], 3'd0, row_data[AT_PILOT+:13]};
      default: staged_value = row_data[AT_REFERENCE+:32];
    endcase
  end

  // REACQ_CONFIG reads as the JOB_COUNTS field of row 17 with the scale flop
  // and without the top bit of R, which c does not use
  wire [`DGN_DATA_W-1:0] read_value = {
    staged_value[31:28],
    reacq_config_read_reg ? reacq_scale_reg : staged_value[27:24],
    staged_value[23:5],
    staged_value[4] && !reacq_config_read_reg,
    staged_value[3:0]
  };

  // a write places its word in every field of the row, and the mask picks
  // the fields it belongs to; a push copies the staging row one register a
  // clock through the same path, the job number and the channel's
  // generation with the last
  wire [`DGN_DATA_W-1:0] w = write_word_reg;
  // one generation lookup serves the push, which writes it in STATE_PUSH,
  // the compare of a host job's at its start and that of a channel's request
  // in STATE_REACQ_LOAD
  wire [`DGN_CHANNEL_W-1:0] staged_channel = row_data[AT_CONTROL+4+:4];
  wire [`DGN_CHANNEL_W-1:0] lookup_channel =
      ((state_reg == STATE_PUSH) || (state_reg == STATE_START)) ? staged_channel :
      request_channel_reg;
  wire [`DGN_GEN_W-1:0] lookup_generation = channel_generation[lookup_channel*`DGN_GEN_W+:`DGN_GEN_W];

  assign write_data = {
    lookup_generation,
    number_reg,
    w,
    w[28:16],
    w[12:0],
    w[28:16],
    w[12:0],
    w[27:24],
    w[20:16],
    w[11:8],
    w[5],
    w[4],
    w[1:0],
    w,
    w[22:16],
    w[15:8],
    w[4:0],
    w[25:16],
    w[9:0],
    w[15:0],
    w[23:0]
  };

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < JOB_W; bit_index = bit_index + 1) begin : g_mask
      assign write_mask[bit_index] = select_reg[(bit_index/COLUMN_BITS)*FIELDS+field_at(bit_index)];
    end
  endgenerate

  // checks of the staged job at its push, and of a channel's job at its take
  // with R = c from row 17
  wire reacq_take = (state_reg == STATE_REACQ);
  wire reacq_loading = (state_reg == STATE_REACQ_LOAD);
  wire reacq_taken = reacq_take && reacq_current_reg;
  wire [4:0] staged_pairs = (reacq_take || reacq_loading) ? {1'b0, reacq_pairs_reg} :
      row_data[AT_COUNTS+:5];
  wire [7:0] staged_terms = row_data[AT_COUNTS+5+:8];
  wire [6:0] staged_coherent = row_data[AT_COUNTS+13+:7];
  wire [7:0] staged_bins = row_data[AT_BINS+16+:8];
  wire [9:0] staged_blocks = row_data[AT_BLOCKS+10+:10];
  wire [1:0] staged_mode = row_data[AT_CONTROL+:2];
  wire staged_pilot = reacq_take || staged_mode[0];

  wire fits;
  wire staged_legal;

  dgn_acq_job_check u_check (
      .code_length(code_length),
      .pilot_only (staged_pilot),
      .pairs      (staged_pairs),
      .terms      (staged_terms),
      .coherent   (staged_coherent),
      .bin_count  (staged_bins),
      .block_count(staged_blocks),
      .mode       (staged_mode),
      .fits       (fits),
      .legal      (staged_legal)
  );

  wire error = s_cfg_write ?
      !(staged || hit_capture || (hit_push && !full) || hit_cancel || (hit_reacq && reacq_legal)) :
      !(staged || hit_capture || hit_status || hit_reacq);
  wire [`DGN_DATA_W-1:0] status = {21'd0, refused_seen_reg, skip_seen_reg, busy, 4'd0, level_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      // rows 17 and 16 take their reset values through the write port,
      // REACQ_CONFIG while reset lasts, REACQ_THRESHOLD in the clock after and
      // the staging registers in the clock after that
      state_reg             <= STATE_INIT;
      head_reg              <= 4'd0;
      tail_reg              <= 4'd0;
      level_reg             <= 4'd0;
      number_reg            <= 4'd0;
      skip_seen_reg         <= 1'b0;
      refused_seen_reg      <= 1'b0;
      refused_event         <= 1'b0;
      capture_threshold     <= CAPTURE_RESET;
      cancel                <= 1'b0;
      s_cfg_ack             <= 1'b0;
      s_cfg_error           <= 1'b0;
      s_cfg_rdata           <= {`DGN_DATA_W{1'b0}};
      offset_reg            <= OFFSET_COUNTS;
      read_enable_reg       <= 1'b0;
      read_row_reg          <= ROW_STAGING;
      write_enable_reg      <= 1'b1;
      write_row_reg         <= ROW_REACQ;
      write_word_reg        <= `DGN_REACQ_CONFIG_RESET;
      select_reg            <= {COLUMNS{field_select(OFFSET_COUNTS)}};
      copy_reg              <= 1'b0;
      reacq_current_reg     <= 1'b0;
      host_turn_reg         <= 1'b0;
      reacq_blocks_reg      <= REACQ_BLOCKS_RESET;
      reacq_scale_reg       <= REACQ_SCALE_RESET;
      reacq_config_read_reg <= 1'b0;
      s_reacq_ready         <= 1'b0;
      word_reg              <= WORD_HEADER;
      request_full_reg      <= 1'b0;
    end else begin
      s_cfg_ack        <= 1'b0;
      s_cfg_error      <= 1'b0;
      s_cfg_rdata      <= {`DGN_DATA_W{1'b0}};
      cancel           <= 1'b0;
      refused_event    <= 1'b0;
      read_enable_reg  <= 1'b0;
      write_enable_reg <= 1'b0;
      if (skip_seen) skip_seen_reg <= 1'b1;

      // the row, word and selects of a write count only in the clock after it
      // is decided, so between writes they follow the bus and hold nothing
      write_row_reg  <= hit_reacq ? ROW_REACQ : ROW_STAGING;
      write_word_reg <= s_cfg_wdata;
      select_reg     <= {COLUMNS{field_select(reacq_offset)}};

      // request words have the write port, and a host access or a copy
      // step waits for the clock after
      if (request_word) begin
        write_enable_reg <= 1'b1;
        write_row_reg    <= ROW_REQUEST;
        write_word_reg   <= request_value;
        select_reg       <= {COLUMNS{request_select}};
        word_reg         <= s_reacq_last ? WORD_HEADER : word_reg + 1'b1;
      end
      if (request_header) begin
        request_channel_reg    <= s_reacq_data[`DGN_REACQ_HDR_CHANNEL];
        request_generation_reg <= s_reacq_data[`DGN_REACQ_HDR_GENERATION];
        reacq_pairs_reg        <= arriving_pairs;
      end
      if (request_done) request_full_reg <= 1'b1;
      if (request_release) request_full_reg <= 1'b0;
      s_reacq_ready <= (state_reg != STATE_INIT) && !request_done &&
          (!request_full_reg || request_release);

      case (state_reg)
        STATE_INIT: begin
          write_row_reg    <= ROW_REACQ;
          write_word_reg   <= 32'd0;
          select_reg       <= {COLUMNS{field_select(OFFSET_THRESHOLD)}};
          write_enable_reg <= 1'b1;
          state_reg        <= STATE_CLEAR;
        end

        STATE_CLEAR: begin
          write_row_reg    <= ROW_STAGING;
          write_word_reg   <= 32'd0;
          select_reg       <= {(COLUMNS * FIELDS) {1'b1}};
          write_enable_reg <= 1'b1;
          state_reg        <= STATE_IDLE;
        end

        STATE_IDLE: begin
          copy_reg <= 1'b0;
          if (take) begin
            offset_reg <= reacq_offset;
            reacq_config_read_reg <= (offset == OFFSET_REACQ_CONFIG);
            if ((staged || hit_reacq) && !s_cfg_write) begin
              read_enable_reg <= 1'b1;
              read_row_reg    <= hit_reacq ? ROW_REACQ : ROW_STAGING;
              state_reg       <= STATE_READ_WAIT;
            end else if (hit_push && s_cfg_write && !full) begin
              read_enable_reg <= 1'b1;
              read_row_reg    <= ROW_STAGING;
              state_reg       <= STATE_PUSH_WAIT;
            end else begin
              s_cfg_ack   <= 1'b1;
              s_cfg_error <= error;
              if (hit_reacq && reacq_legal && s_cfg_write && (offset == OFFSET_REACQ_CONFIG)) begin
                reacq_blocks_reg <= s_cfg_wdata[3:0];
                reacq_scale_reg  <= s_cfg_wdata[27:24];
              end
              if ((staged || (hit_reacq && reacq_legal)) && s_cfg_write) write_enable_reg <= 1'b1;
              if (!s_cfg_write && hit_capture) s_cfg_rdata <= {27'd0, capture_threshold};
              if (!s_cfg_write && hit_status) s_cfg_rdata <= status;
              if (s_cfg_write && hit_capture) capture_threshold <= s_cfg_wdata[4:0];
              if (s_cfg_write && hit_cancel) begin
                cancel           <= 1'b1;
                head_reg         <= tail_reg;
                level_reg        <= 4'd0;
                skip_seen_reg    <= skip_seen;
                refused_seen_reg <= 1'b0;
              end
            end
          end else if (reacq_launch) begin
            read_enable_reg <= 1'b1;
            read_row_reg    <= ROW_REQUEST;
            state_reg       <= STATE_REACQ_WAIT;
          end else if (launch) begin
            read_enable_reg <= 1'b1;
            read_row_reg    <= {1'b0, head_reg};
            state_reg       <= STATE_START_WAIT;
          end
        end

        STATE_REACQ_WAIT: state_reg <= STATE_REACQ_LOAD;

        // the scheduler loads the request from row 18 here, and row 17 is read next
        STATE_REACQ_LOAD: begin
          reacq_current_reg <= (request_generation_reg == lookup_generation);
          read_enable_reg   <= 1'b1;
          read_row_reg      <= ROW_REACQ;
          state_reg         <= STATE_SETTINGS_WAIT;
        end

        STATE_SETTINGS_WAIT: state_reg <= STATE_REACQ;

        // the request is taken here, with the settings of row 17 on the read port
        STATE_REACQ: begin
          if (reacq_taken) host_turn_reg <= 1'b1;
          if (reacq_refused) refused_event <= 1'b1;
          state_reg <= STATE_IDLE;
        end

        STATE_READ_WAIT: state_reg <= STATE_READ;

        STATE_READ: begin
          s_cfg_ack   <= 1'b1;
          s_cfg_rdata <= read_value;
          state_reg   <= STATE_IDLE;
        end

        STATE_PUSH_WAIT: state_reg <= STATE_PUSH_CHECK;

        // a job that passes is copied while the row stays on the read port
        STATE_PUSH_CHECK: begin
          copy_reg   <= staged_legal;
          offset_reg <= OFFSET_BINS;
          state_reg  <= staged_legal ? STATE_COPY : STATE_PUSH;
        end

        STATE_COPY: begin
          if (!request_word) begin
            write_enable_reg <= 1'b1;
            write_row_reg    <= {1'b0, tail_reg};
            write_word_reg   <= staged_value;
            select_reg       <= {COLUMNS{field_select(offset_reg)}};
            if (offset_reg == OFFSET_REFERENCE) begin
              select_reg <= {COLUMNS{field_select(offset_reg) | SELECT_LAST}};
              state_reg  <= STATE_PUSH;
            end else begin
              offset_reg <= offset_reg + 8'd4;
            end
          end
        end

        // the last register, the job number and the generation are written here
        STATE_PUSH: begin
          s_cfg_ack  <= 1'b1;
          number_reg <= number_reg + 1'b1;
          if (copy_reg) begin
            tail_reg  <= tail_reg + 1'b1;
            level_reg <= level_reg + 1'b1;
          end else begin
            refused_event    <= 1'b1;
            refused_seen_reg <= 1'b1;
          end
          state_reg <= STATE_IDLE;
        end

        STATE_START_WAIT: state_reg <= STATE_START;

        STATE_START: begin
          host_turn_reg <= 1'b0;
          head_reg <= head_reg + 1'b1;
          level_reg <= level_reg - 1'b1;
          state_reg <= STATE_IDLE;
        end

        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // channel request: dropped when its generation is old, refused by the
  // period budget for R = c, and otherwise started at once
  assign reacq_refused = reacq_taken && !fits;

  // row 18 holds the header in the JOB_THRESHOLD field, the carrier rate in
  // JOB_REFERENCE, the position in JOB_BIN_STEP and the LFSR states in their
  // own fields
  wire [`DGN_DATA_W-1:0] request_header_word = row_data[AT_THRESHOLD+:32];
  wire [`DGN_POSITION_W-1:0] request_position = row_data[AT_STEP+:16];
  wire [`DGN_PERIOD_LOW_W-1:0] request_period = request_header_word[`DGN_REACQ_HDR_PERIOD];
  wire [`DGN_SEC_INDEX_W-1:0] request_index = request_header_word[`DGN_REACQ_HDR_PILOT_INDEX];
  wire [10:0] unused_header = {request_header_word[15:13], request_header_word[7:0]};
  wire [`DGN_RATE_W-1:0] request_rate = row_data[AT_REFERENCE+:32];

  // first of R blocks centred on the replica, floor((o + 32 - 32 R) / 64)
  // with o = floor(q / 2), q = p + 1, and q = 0 in the next period when
  // p + 1 = N
  wire [`DGN_POSITION_W-1:0] last_position = {code_length, 2'b00} - 1'b1;
  wire reacq_next = (request_position == last_position);
  wire [`DGN_POSITION_W:0] following = reacq_next ? 17'd0 : {1'b0, request_position} + 1'b1;
  wire [17:0] centred = {1'b0, following} + 18'd64 - {8'd0, reacq_pairs_reg, 6'd0};
  wire [10:0] reacq_first_block = centred[17:7];
  wire [6:0] unused_centred = centred[6:0];

  // a host job leaves the queue as it is read; a channel's job is loaded
  // from row 18 two clocks before its start with row 17
  assign job_load = (state_reg == STATE_START) || reacq_loading;
  assign job_start = (state_reg == STATE_START) || (reacq_taken && fits);
  assign job_reacq = reacq_take || reacq_loading;
  assign job_handoff = reacq_loading || (row_data[AT_CONTROL+3] && !moved_ahead[staged_channel] &&
      (row_data[AT_GENERATION+:4] == lookup_generation));
  assign job_channel = reacq_loading ? request_channel_reg : row_data[AT_CONTROL+4+:4];
  assign job_generation = reacq_loading ? request_generation_reg : row_data[AT_GENERATION+:4];
  assign job_rate = {request_rate[`DGN_RATE_W-2:0], 1'b0};
  wire unused_rate_top = request_rate[`DGN_RATE_W-1];
  assign job_first_bin = row_data[AT_BINS+:16];
  assign job_bin_count = reacq_loading ? 8'd1 : row_data[AT_BINS+16+:8];
  assign job_bin_step = row_data[AT_STEP+:16];
  assign job_first_block = reacq_loading ? reacq_first_block : {1'b0, row_data[AT_BLOCKS+:10]};
  assign job_block_count = reacq_loading ? {6'd0, reacq_pairs_reg} : row_data[AT_BLOCKS+10+:10];
  assign job_pairs = staged_pairs;
  assign job_terms = row_data[AT_COUNTS+5+:8];
  assign job_coherent = row_data[AT_COUNTS+13+:7];
  assign job_threshold = row_data[AT_THRESHOLD+:32];
  assign job_mode = reacq_take ? 2'd1 : row_data[AT_CONTROL+:2];
  assign job_stop_enable = reacq_take || row_data[AT_CONTROL+2];
  assign job_nh_phase = reacq_loading ? request_index + 1'b1 : row_data[AT_CONTROL+8+:5];
  assign job_scale = reacq_take ? reacq_scale_reg : row_data[AT_CONTROL+13+:4];
  assign job_data_states = row_data[AT_DATA+:26];
  assign job_pilot_states = row_data[AT_PILOT+:26];
  assign job_reference = reacq_loading ? {16'd0, request_period + reacq_next} :
      row_data[AT_REFERENCE+:32];
  assign job_number = reacq_take ? request_generation_reg : row_data[AT_NUMBER+:4];

endmodule
