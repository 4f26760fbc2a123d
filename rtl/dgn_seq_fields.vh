// the microsequence modules use only some of these fields each
/* verilator lint_off UNUSEDSIGNAL */
// temporaries of the processor, unpacked
wire [6:0] step_reg = work[`SEQ_C_STEP];
wire [6:0] stream_return_reg = work[`SEQ_C_STREAM_RETURN];
wire [6:0] record_return_reg = work[`SEQ_C_RECORD_RETURN];
wire [4:0] index_reg = work[`SEQ_C_INDEX];
wire [4:0] stream_kind_reg = work[`SEQ_C_STREAM_KIND];
wire [31:0] header_reg = work[`SEQ_C_HEADER];
wire [31:0] status_reg = work[`SEQ_C_STATUS];
wire [31:0] active_reg = work[`SEQ_C_ACTIVE];
wire [31:0] positions_reg = work[`SEQ_C_POSITIONS];
wire [31:0] counts_reg = work[`SEQ_C_COUNTS];
wire [31:0] rate_carrier_reg = work[`SEQ_C_RATE_CARRIER];
wire [31:0] rate_code_reg = work[`SEQ_C_RATE_CODE];
wire [31:0] config_reg = work[`SEQ_C_CONFIG];
wire [31:0] sync_reg = work[`SEQ_C_SYNC];
wire [31:0] pilot_progress_reg = work[`SEQ_C_PILOT_PROGRESS];
wire [31:0] data_progress_reg = work[`SEQ_C_DATA_PROGRESS];
wire [31:0] close_sum_reg = work[`SEQ_C_CLOSE_SUM];
wire [4:0] close_index_reg = work[`SEQ_C_CLOSE_INDEX];
wire [7:0] command_reg = work[`SEQ_C_COMMAND];
wire component_reg = work[`SEQ_C_COMPONENT];
wire flag_reg = work[`SEQ_C_FLAG];
wire [15:0] period_reg = work[`SEQ_C_PERIOD];
wire [4:0] phase_reg = work[`SEQ_C_PHASE];
wire sweep_write_reg = work[`SEQ_C_SWEEP_WRITE];
wire sweep_close_reg = work[`SEQ_C_SWEEP_CLOSE];
wire sweep_chip_reg = work[`SEQ_C_SWEEP_CHIP];
wire [4:0] sweep_row_reg = work[`SEQ_C_SWEEP_ROW];
reg [6:0] step_next;
reg [6:0] stream_return_next;
reg [6:0] record_return_next;
reg [4:0] index_next;
reg [4:0] stream_kind_next;
reg [31:0] header_next;
reg [31:0] status_next;
reg [31:0] active_next;
reg [31:0] positions_next;
reg [31:0] counts_next;
reg [31:0] rate_carrier_next;
reg [31:0] rate_code_next;
reg [31:0] config_next;
reg [31:0] sync_next;
reg [31:0] pilot_progress_next;
reg [31:0] data_progress_next;
reg [31:0] close_sum_next;
reg [4:0] close_index_next;
reg [7:0] command_next;
reg component_next;
reg flag_next;
reg [15:0] period_next;
reg [4:0] phase_next;
reg sweep_write_next;
reg sweep_close_next;
reg sweep_chip_next;
reg [4:0] sweep_row_next;
reg [31:0] add_a;
reg [31:0] add_b;
reg add_subtract;
reg multiply_start;
reg [31:0] multiply_a;
reg [15:0] multiply_b;
reg state_event_next;
reg lock_event_next;
reg missed_event_next;

// fields
wire [`DGN_STATE_W-1:0] state = status_reg[`SEQ_STATUS_STATE];
wire running = (state == `DGN_STATE_PULLIN) || (state == `DGN_STATE_NH_SYNC) ||
    (state == `DGN_STATE_TRACK) || (state == `DGN_STATE_REACQUIRE);
wire inverted = status_reg[`SEQ_STATUS_INVERTED];
wire [`DGN_GEN_W-1:0] current_generation = status_reg[`SEQ_STATUS_GENERATION];
wire [`DGN_GEN_W-1:0] next_generation = generation + 1'b1;
wire [`DGN_TP_W-1:0] interval = active_reg[`DGN_CONFIG_TP];
wire [`DGN_TP_W-1:0] data_periods = (interval > 7'd10) ? 7'd10 : interval;
wire [7:0] fll_periods = config_reg[7:0];
wire [7:0] costas_periods = config_reg[15:8];
wire pullin_empty = (fll_periods == 8'd0) && (costas_periods == 8'd0);
wire [1:0] fallback_policy = config_reg[17:16];
wire [3:0] tries_limit = config_reg[23:20];
wire [7:0] windows = sync_reg[7:0];
wire [7:0] margin = sync_reg[15:8];
wire [3:0] sync_shift = sync_reg[19:16];
wire [`DGN_JOB_FLAGS_W-1:0] job_flags = {
  active_reg[`SEQ_ACTIVE_MODE],
  active_reg[`DGN_CONFIG_CODE_ORDER2],
  active_reg[`DGN_CONFIG_CARRIER_ORDER3],
  active_reg[`DGN_CONFIG_CARRIER_AIDED]
};
wire [`DGN_SLOT_W-1:0] slot = event_channel[`DGN_SLOT_W-1:0] & ((1 << SLOT_BITS) - 1);
wire [`DGN_SPACING_W-1:0] spacing = active_reg[`DGN_CONFIG_SPACING];

// headers
function [31:0] job_header;
  input [`DGN_CHANNEL_W-1:0] channel;
  input [2:0] kind;
  input [`DGN_GEN_W-1:0] gen;
  input [`DGN_JOB_FLAGS_W-1:0] flags;
  input [15:0] period;
  begin
    job_header = {period, flags, gen, channel, kind};
  end
endfunction

function [31:0] ctl_header;
  input [`DGN_SLOT_W-1:0] slot_of;
  input [`DGN_SPACING_W-1:0] spacing_of;
  input [2:0] op;
  input [`DGN_GEN_W-1:0] gen;
  input half;
  input [1:0] mask;
  input [15:0] period;
  begin
    ctl_header = 32'd0;
    ctl_header[`DGN_CTL_OP] = op;
    ctl_header[`DGN_CTL_SLOT] = slot_of;
    ctl_header[`DGN_CTL_GENERATION] = gen;
    ctl_header[`DGN_CTL_HALF_DUMP] = half;
    ctl_header[`DGN_CTL_SECONDARY_MASK] = mask;
    // the period and SPACING share bits, and only SECONDARY carries a period
    if (op == `DGN_LANE_OP_SECONDARY) ctl_header[`DGN_CTL_PERIOD] = period;
    else ctl_header[`DGN_CTL_SPACING] = spacing_of;
  end
endfunction

function [31:0] record_header;
  input [`DGN_CHANNEL_W-1:0] channel;
  input [3:0] kind;
  input [6:0] length;
  begin
    record_header = {kind, 1'b0, channel, length, 16'd0};
  end
endfunction

// secondary code of the component in work
wire [`DGN_SEC_W-1:0] code = component_reg ? sec_data : sec_pilot;
wire [4:0] code_length = component_reg ? sec_data_length : sec_pilot_length;
wire [31:0] progress = component_reg ? data_progress_reg : pilot_progress_reg;
wire [5:0] hypothesis_first = component_reg ? `SEQ_ROW_DATA_FIRST : `SEQ_ROW_PILOT_FIRST;
wire [31:0] prompt = dump_sum;
wire [4:0] phase_wrapped = (phase_reg == code_length - 5'd1) ? 5'd0 : phase_reg + 5'd1;

// the period after the latest epoch has begun once the frame has moved past that epoch,
// whose word was read in the step before
wire period_begun = !positions_reg[`SEQ_POS_EPOCH_SEEN] ||
    (word != {frame_period, frame_position});

// shift and clamp of a closed window
wire signed [31:0] close_shifted = $signed(close_sum_reg) >>> sync_shift;
wire close_high = (close_shifted > 32'sd32767);
wire close_low = (close_shifted < -32'sd32768);
wire [15:0] close_clamped = close_high ? 16'h7FFF : (close_low ? 16'h8000 : close_shifted[15:0]);
wire [15:0] close_magnitude = close_clamped[15] ? (~close_clamped + 16'd1) : close_clamped;

// symbol arithmetic
wire [4:0] data_index = dump_data_index;
reg data_aligned;

always @(*) begin
  case (data_periods)
    7'd1: data_aligned = 1'b1;
    7'd2: data_aligned = !data_index[0];
    7'd5:
    data_aligned = (data_index == 5'd0) || (data_index == 5'd5) ||
        (data_index == 5'd10) || (data_index == 5'd15);
    default: data_aligned = (data_index == 5'd0) || (data_index == 5'd10);
  endcase
end

// memory access of this step
reg                  read_enable;
reg [           5:0] read_row;
reg                  read_half;
reg                  write_enable;
reg [           5:0] write_row;
reg [          63:0] write_data;
reg [          63:0] write_mask;
reg                  finish;
reg                  take_command;
reg                  take_rate;
reg                  write_generation;
reg [`DGN_GEN_W-1:0] generation_value;

task read_word;
  input [6:0] w;
  begin
    read_enable = 1'b1;
    read_row = w[6:1];
    read_half = w[0];
  end
endtask

task write_word;
  input [6:0] w;
  input [31:0] value;
  begin
    write_enable = 1'b1;
    write_row = w[6:1];
    write_data = {value, value};
    write_mask = w[0] ? {32'hFFFF_FFFF, 32'd0} : {32'd0, 32'hFFFF_FFFF};
  end
endtask

task write_pair;
  input [5:0] r;
  input [31:0] high;
  input [31:0] low;
  begin
    write_enable = 1'b1;
    write_row = r;
    write_data = {high, low};
    write_mask = {64{1'b1}};
  end
endtask

task stream;
  input [4:0] kind;
  input [31:0] header;
  input [6:0] after;
  begin
    stream_kind_next = kind;
    header_next = header;
    stream_return_next = after;
    index_next = 5'd0;
    step_next = S_STREAM;
  end
endtask

// status record of the current state with the rate temporaries
task status_record;
  input [`DGN_CHANNEL_W-1:0] channel;
  input [6:0] after;
  input changed;
  begin
    record_return_next = after;
    stream_kind_next = `SEQ_STREAM_REC_STATUS;
    header_next = record_header(channel, `DGN_RECORD_STATUS, `DGN_LENGTH_STATUS);
    stream_return_next = S_RECORD_SAVE;
    index_next = 5'd0;
    step_next = S_STREAM;
    if (changed) state_event_next = 1'b1;
  end
endtask

task set_state;
  input [`DGN_STATE_W-1:0] value;
  begin
    status_next[`SEQ_STATUS_STATE] = value;
  end
endtask

task advance_generation;
  input [`DGN_GEN_W-1:0] value;
  begin
    write_generation = 1'b1;
    generation_value = value;
    status_next[`SEQ_STATUS_GENERATION] = value;
  end
endtask

task drop_lock;
  input locked;
  begin
    if (locked) lock_event_next = 1'b1;
    status_next[`SEQ_STATUS_LOCK] = 1'b0;
  end
endtask


// progress fields of the component in work
task set_progress;
  input which;
  input [31:0] value;
  begin
    if (which) data_progress_next = value;
    else pilot_progress_next = value;
  end
endtask

task set_phase;
  input which;
  input [4:0] value;
  reg [31:0] p;
  begin
    p = which ? data_progress_next : pilot_progress_next;
    p[`SEQ_PROG_PHASE] = value;
    set_progress(which, p);
  end
endtask

task set_laps;
  input which;
  input [8:0] value;
  reg [31:0] p;
  begin
    p = which ? data_progress_next : pilot_progress_next;
    p[`SEQ_PROG_LAPS] = value;
    set_progress(which, p);
  end
endtask

task set_best;
  input which;
  input [4:0] value;
  reg [31:0] p;
  begin
    p = which ? data_progress_next : pilot_progress_next;
    p[`SEQ_PROG_BEST] = value;
    set_progress(which, p);
  end
endtask

task set_negative;
  input which;
  input value;
  reg [31:0] p;
  begin
    p = which ? data_progress_next : pilot_progress_next;
    p[`SEQ_PROG_NEGATIVE] = value;
    set_progress(which, p);
  end
endtask

task set_accepted;
  input which;
  input [4:0] index;
  reg [31:0] p;
  begin
    p = which ? data_progress_next : pilot_progress_next;
    p[`SEQ_PROG_ACCEPTED] = 1'b1;
    p[`SEQ_PROG_INDEX] = index;
    set_progress(which, p);
  end
endtask

task set_pending;
  input which;
  reg [31:0] p;
  begin
    p = which ? data_progress_next : pilot_progress_next;
    p[`SEQ_PROG_PENDING] = 1'b1;
    set_progress(which, p);
  end
endtask

// a failed window count restarts the search and counts a try
task restart_component;
  input which;
  input [3:0] tries;
  reg [31:0] p;
  begin
    p = 32'd0;
    p[`SEQ_PROG_TRIES] = tries + 4'd1;
    set_progress(which, p);
  end
endtask

wire [4:0] best_plus_one = progress[`SEQ_PROG_BEST] + 5'd1;
wire [4:0] best_index_next_epoch = (best_plus_one == code_length) ? 5'd0 : best_plus_one;
wire [15:0] record_cn0 = (state == `DGN_STATE_ARMED) ? 16'd0 : status_reg[`SEQ_STATUS_NOTE];
wire [31:0] energy = add_sum[32] ? 32'hFFFF_FFFF : add_sum[31:0];

wire [3:0] sum_before = index_reg[3:0] - 4'd1;
// the sweeps read a row for its even word and take the odd word from the same read
wire [31:0] word_before = sum_before[0] ? row[63:32] : row[31:0];
wire [4:0] sweep_index = (phase_reg + index_reg >= {1'b0, code_length}) ?
    phase_reg + index_reg - code_length : phase_reg + index_reg;
wire [8:0] pullin_total = {1'b0, fll_periods} + {1'b0, costas_periods};
wire [15:0] pullin_count = counts_reg[31:16];



/* verilator lint_on UNUSEDSIGNAL */
