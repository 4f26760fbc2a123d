`include "dgn_defs.vh"

module dgn_seq_background #(
    parameter LANES         = `DGN_LANES,
    parameter LANE_CHANNELS = `DGN_LANE_CHANNELS
) (
    input wire clk,
    input wire rst_n,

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
    input  wire [                  1:0] result_transition,

    output wire                        m_job_valid,
    input  wire                        m_job_ready,
    output wire [ `DGN_JOB_TYPE_W-1:0] m_job_type,
    output wire [  `DGN_CHANNEL_W-1:0] m_job_channel,
    output wire [      `DGN_GEN_W-1:0] m_job_generation,
    output wire [`DGN_JOB_FLAGS_W-1:0] m_job_flags,
    output wire [     `DGN_RATE_W-1:0] m_job_init_carrier,
    output wire [     `DGN_RATE_W-1:0] m_job_init_code,

    output reg                    m_ram_request,
    output reg                    m_ram_write,
    output reg  [            4:0] m_ram_word,
    output reg  [`DGN_DATA_W-1:0] m_ram_wdata,
    input  wire                   m_ram_grant,
    input  wire                   capture_valid,
    input  wire                   capture_command,
    input  wire [            4:0] capture_word,
    input  wire [`DGN_DATA_W-1:0] ram_rdata,

    output wire                     m_push_valid,
    input  wire                     m_push_ready,
    output reg  [  `DGN_DATA_W-1:0] m_push_word,
    output reg  [  `DGN_RATE_W-1:0] m_push_carrier,
    output reg  [  `DGN_RATE_W-1:0] m_push_code,
    output reg  [   `DGN_CN0_W-1:0] m_push_cn0,
    input  wire                     rates_read,
    output wire                     fallback_read,
    input  wire [2*`DGN_RATE_W-1:0] latest_rates,

    output wire op_request,
    output wire op_stale,
    output wire op_stop,
    output wire op_half,
    input  wire op_accept,
    input  wire ctl_done,

    input wire                      command_start,
    input wire [`DGN_CHANNEL_W-1:0] start_channel,
    input wire                      executor_active,
    input wire [`DGN_CHANNEL_W-1:0] executor_channel,

    input wire [    LANES*LANE_CHANNELS*`DGN_STATE_W-1:0] state,
    input wire [      LANES*LANE_CHANNELS*`DGN_GEN_W-1:0] generation,
    input wire [LANES*LANE_CHANNELS*`DGN_JOB_FLAGS_W-1:0] job_flags,
    input wire [                 LANES*LANE_CHANNELS-1:0] missed_arm,
    input wire [                 LANES*LANE_CHANNELS-1:0] loop_late,
    input wire [                 LANES*LANE_CHANNELS-1:0] locked,
    input wire [                 LANES*LANE_CHANNELS-1:0] track_pending,
    input wire [                 LANES*LANE_CHANNELS-1:0] job_pending,
    input wire [               2*LANES*LANE_CHANNELS-1:0] job_kind,

    output wire [`DGN_CHANNEL_W-1:0] work_channel,
    output wire                      track_done,
    output wire                      job_load,
    output wire                      lock_write,
    output wire                      move_apply,
    output wire                      move_track,
    output wire                      fallback_apply,
    output wire [               1:0] fallback
);

  localparam CHANNELS = LANES * LANE_CHANNELS;
  localparam RATES_W = 2 * `DGN_RATE_W;

  // staging rows of a channel: host registers at their offset over four, then rows of
  // the sequencer's own from 16 on
  localparam [4:0] WORD_COUNT = 5'd0;
  localparam [6:0] WORD_STATUS_INTERVAL_OFFSET = `DGN_CH_STATUS_INTERVAL;
  localparam [4:0] WORD_STATUS_INTERVAL = {1'b0, WORD_STATUS_INTERVAL_OFFSET[5:2]};
  localparam [6:0] WORD_PULLIN_OFFSET = `DGN_CH_PULLIN_CONFIG;
  localparam [4:0] WORD_PULLIN = {1'b0, WORD_PULLIN_OFFSET[5:2]};
  localparam [4:0] WORD_START_CARRIER = 5'd16;
  localparam [4:0] WORD_START_CODE = 5'd17;
  localparam [4:0] WORD_ARMED_TIME = 5'd18;
  localparam [4:0] WORD_PENDING_CARRIER = 5'd19;
  localparam [4:0] WORD_PENDING_CODE = 5'd20;
  localparam [4:0] WORD_CN0 = 5'd21;

  localparam [4:0] B_IDLE = 5'd0;
  localparam [4:0] B_RESULT_READ = 5'd1;
  localparam [4:0] B_RESULT_WAIT = 5'd2;
  localparam [4:0] B_RESULT_COUNT = 5'd3;
  localparam [4:0] B_RESULT_PUSH = 5'd4;
  localparam [4:0] B_RESULT_DONE = 5'd5;
  localparam [4:0] B_TRACK_READ = 5'd6;
  localparam [4:0] B_TRACK_WAIT = 5'd7;
  localparam [4:0] B_TRACK_PUSH = 5'd8;
  localparam [4:0] B_JOB_READ = 5'd9;
  localparam [4:0] B_JOB_WAIT = 5'd10;
  localparam [4:0] B_JOB_LOAD = 5'd11;
  localparam [4:0] B_RESULT_SAVE = 5'd12;
  localparam [4:0] B_LOCK_PUSH = 5'd13;
  localparam [4:0] B_MOVE = 5'd14;
  localparam [4:0] B_MOVE_PUSH = 5'd15;
  localparam [4:0] B_FALLBACK = 5'd16;
  localparam [4:0] B_FALLBACK_RATES = 5'd17;
  localparam [4:0] B_FALLBACK_PUSH = 5'd18;
  localparam [4:0] B_OP = 5'd19;
  localparam [4:0] B_OP_WAIT = 5'd20;

  // transitions carried by a loop job of pull-in or NH sync
  localparam [1:0] MOVE_NH_SYNC = 2'd1;
  localparam [1:0] MOVE_TRACK = 2'd2;
  localparam [1:0] MOVE_FALLBACK = 2'd3;

  // loop jobs of the executor
  localparam [1:0] EXEC_INIT = 2'd0;
  localparam [1:0] EXEC_RESUME = 2'd2;

  // per-channel state of the channels unit
  wire [`DGN_STATE_W-1:0] state_of[0:CHANNELS-1];
  wire [`DGN_GEN_W-1:0] generation_of[0:CHANNELS-1];
  wire [`DGN_JOB_FLAGS_W-1:0] flags_of[0:CHANNELS-1];
  wire [1:0] job_kind_of[0:CHANNELS-1];

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_view
      assign state_of[g] = state[g*`DGN_STATE_W+:`DGN_STATE_W];
      assign generation_of[g] = generation[g*`DGN_GEN_W+:`DGN_GEN_W];
      assign flags_of[g] = job_flags[g*`DGN_JOB_FLAGS_W+:`DGN_JOB_FLAGS_W];
      assign job_kind_of[g] = job_kind[g*2+:2];
    end
  endgenerate

  `include "dgn_seq_status.vh"

  // lowest set bit of a channel mask
  function [`DGN_CHANNEL_W-1:0] first_channel;
    input [CHANNELS-1:0] mask;
    integer index;
    begin
      first_channel = {`DGN_CHANNEL_W{1'b0}};
      for (index = CHANNELS - 1; index >= 0; index = index - 1) begin
        if (mask[index]) first_channel = index[`DGN_CHANNEL_W-1:0];
      end
    end
  endfunction

  // background work: results, Track records, loop job loads, fallbacks
  reg [4:0] bg_state_reg;
  reg [4:0] bg_state_next;
  reg [`DGN_CHANNEL_W-1:0] bg_channel_reg;
  reg [`DGN_CHANNEL_W-1:0] bg_channel_next;
  reg [`DGN_GEN_W-1:0] bg_generation_reg;
  reg [1:0] bg_step_reg;
  reg [1:0] bg_step_next;
  reg [`DGN_PERIOD_LOW_W-1:0] count_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] status_interval_reg;
  reg [1:0] fallback_reg;
  reg [`DGN_RATE_W-1:0] start_carrier_reg;
  reg [`DGN_RATE_W-1:0] start_code_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] armed_period_reg;
  reg [RATES_W-1:0] fallback_rates_reg;
  reg bg_op_half_reg;
  reg bg_op_stop_reg;

  // loop job payload
  reg exec_valid_reg;
  reg [`DGN_JOB_TYPE_W-1:0] exec_type_reg;
  reg [`DGN_CHANNEL_W-1:0] exec_channel_reg;
  reg [`DGN_GEN_W-1:0] exec_generation_reg;
  reg [`DGN_JOB_FLAGS_W-1:0] exec_flags_reg;
  reg [`DGN_RATE_W-1:0] exec_carrier_reg;
  reg [`DGN_RATE_W-1:0] exec_code_reg;

  reg fallback_read_reg;
  wire bg_ram_grant = m_ram_request && m_ram_grant;
  wire bg_push_done = m_push_valid && m_push_ready;
  wire cmd_start = command_start;
  wire cmd_active = executor_active;
  wire [`DGN_CHANNEL_W-1:0] cmd_channel_reg = executor_channel;
  wire bg_op_load = op_accept;
  wire [`DGN_STATE_W-1:0] bg_state_now = state_of[bg_channel_reg];
  wire [`DGN_GEN_W-1:0] bg_generation_now = generation_of[bg_channel_reg];
  wire bg_current;
  wire bg_stale;
  wire result_current;

  // status pushes
  assign m_push_valid = (((bg_state_reg == B_RESULT_PUSH) || (bg_state_reg == B_LOCK_PUSH) ||
                          (bg_state_reg == B_MOVE_PUSH)) && result_current) ||
      ((bg_state_reg == B_FALLBACK_PUSH) && !bg_stale) ||
      ((bg_state_reg == B_TRACK_PUSH) && bg_current);

  always @(*) begin
    m_push_carrier = s_result_carrier_rate;
    m_push_code = s_result_code_rate;
    m_push_cn0 = s_result_cn0;
    m_push_word = status_word(
      s_result_period,
      bg_state_now,
      bg_generation_now,
      locked[bg_channel_reg],
      missed_arm[bg_channel_reg],
      loop_late[bg_channel_reg]
    );
    if (bg_state_reg == B_FALLBACK_PUSH) begin
      m_push_carrier = fallback_rates_reg[0+:`DGN_RATE_W];
      m_push_code = fallback_rates_reg[`DGN_RATE_W+:`DGN_RATE_W];
    end else if (bg_state_reg == B_TRACK_PUSH) begin
      m_push_carrier = start_carrier_reg;
      m_push_code = start_code_reg;
      m_push_cn0 = {`DGN_CN0_W{1'b0}};
      m_push_word = status_word(
        armed_period_reg,
        bg_state_now,
        bg_generation_reg,
        locked[bg_channel_reg],
        missed_arm[bg_channel_reg],
        loop_late[bg_channel_reg]
      );
    end
  end

  // a stop fallback reads the latest rates when the executor does not
  assign fallback_read = (bg_state_reg == B_FALLBACK) && !rates_read;

  // staging reads
  always @(posedge clk) begin
    if (capture_valid && !capture_command) begin
      case (capture_word)
        WORD_COUNT: count_reg <= ram_rdata[`DGN_PERIOD_LOW_W-1:0];
        WORD_STATUS_INTERVAL: status_interval_reg <= ram_rdata[`DGN_PERIOD_LOW_W-1:0];
        WORD_PULLIN: fallback_reg <= ram_rdata[17:16];
        WORD_START_CARRIER: start_carrier_reg <= ram_rdata;
        WORD_START_CODE: start_code_reg <= ram_rdata;
        WORD_ARMED_TIME: armed_period_reg <= ram_rdata[31:16];
        default: ;
      endcase
    end
  end

  // background work
  assign result_current = (s_result_generation == generation_of[s_result_channel]) && running_state(
      state_of[s_result_channel]
  );
  wire bg_touched = (cmd_start && (start_channel == bg_channel_reg)) ||
      (cmd_active && (cmd_channel_reg == bg_channel_reg));
  wire [`DGN_PERIOD_LOW_W-1:0] count_plus = count_reg + 1'b1;
  wire status_due = (status_interval_reg != 0) && (count_plus >= status_interval_reg);
  wire [`DGN_CHANNEL_W-1:0] track_pick = first_channel(track_pending);
  wire [`DGN_CHANNEL_W-1:0] job_pick = first_channel(job_pending);
  wire lock_lost = s_result_lock_change && !s_result_lock;
  wire fall_now = lock_lost || (result_transition == MOVE_FALLBACK);

  // a failed NH sync has no pilot index to reacquire from, so it pulls in again
  wire [1:0] fallback_taken = ((fallback_reg == `DGN_FALLBACK_REACQUIRE) &&
                               (bg_state_now == `DGN_STATE_NH_SYNC)) ?
      `DGN_FALLBACK_PULLIN : fallback_reg;

  assign bg_current = track_pending[bg_channel_reg] &&
      (generation_of[bg_channel_reg] == bg_generation_reg);

  // a command to the channel overrides its fallback or move in progress
  reg [`DGN_GEN_W-1:0] move_generation_reg;
  assign bg_stale = bg_touched || (generation_of[bg_channel_reg] != move_generation_reg);

  always @(*) begin
    bg_state_next = bg_state_reg;
    bg_channel_next = bg_channel_reg;
    bg_step_next = bg_step_reg;
    m_ram_request = 1'b0;
    m_ram_write = 1'b0;
    m_ram_word = WORD_COUNT;
    m_ram_wdata = {`DGN_DATA_W{1'b0}};

    case (bg_state_reg)
      B_IDLE: begin
        bg_step_next = 2'd0;
        if (track_pending != 0) begin
          bg_channel_next = track_pick;
          bg_state_next   = B_TRACK_READ;
        end else if (s_result_valid) begin
          bg_channel_next = s_result_channel;
          bg_state_next   = result_current ? B_RESULT_READ : B_RESULT_DONE;
        end else if ((job_pending != 0) && !exec_valid_reg) begin
          bg_channel_next = job_pick;
          bg_state_next   = (job_kind_of[job_pick] == EXEC_INIT) ? B_JOB_READ : B_JOB_LOAD;
        end
      end

      // count of loop jobs since the last periodic record, and the fallback policy
      B_RESULT_READ: begin
        m_ram_request = 1'b1;
        case (bg_step_reg)
          2'd0: m_ram_word = WORD_COUNT;
          2'd1: m_ram_word = WORD_STATUS_INTERVAL;
          default: m_ram_word = WORD_PULLIN;
        endcase
        if (bg_ram_grant) begin
          bg_step_next = bg_step_reg + 1'b1;
          if (bg_step_reg == 2'd2) bg_state_next = B_RESULT_WAIT;
        end
      end
      B_RESULT_WAIT: bg_state_next = B_RESULT_COUNT;
      B_RESULT_COUNT: begin
        bg_step_next = 2'd0;
        if (!result_current) begin
          bg_state_next = B_RESULT_DONE;
        end else begin
          m_ram_request = 1'b1;
          m_ram_write = 1'b1;
          m_ram_word = WORD_COUNT;
          m_ram_wdata = ((status_interval_reg == 0) || status_due) ? {`DGN_DATA_W{1'b0}} :
              {{(`DGN_DATA_W - `DGN_PERIOD_LOW_W) {1'b0}}, count_plus};
          if (bg_ram_grant) bg_state_next = B_RESULT_SAVE;
        end
      end

      // latest rates and C/N0, for a mode change and a stop
      B_RESULT_SAVE: begin
        if (!result_current) begin
          bg_state_next = B_RESULT_DONE;
        end else begin
          m_ram_request = 1'b1;
          m_ram_write   = 1'b1;
          case (bg_step_reg)
            2'd0: begin
              m_ram_word  = WORD_PENDING_CARRIER;
              m_ram_wdata = s_result_carrier_rate;
            end
            2'd1: begin
              m_ram_word  = WORD_PENDING_CODE;
              m_ram_wdata = s_result_code_rate;
            end
            default: begin
              m_ram_word  = WORD_CN0;
              m_ram_wdata = {{(`DGN_DATA_W - `DGN_CN0_W) {1'b0}}, s_result_cn0};
            end
          endcase
          if (bg_ram_grant) begin
            bg_step_next = bg_step_reg + 1'b1;
            if (bg_step_reg == 2'd2) begin
              bg_state_next = status_due ? B_RESULT_PUSH :
                  s_result_lock_change ? B_LOCK_PUSH : B_MOVE;
            end
          end
        end
      end
      B_RESULT_PUSH: begin
        if (!result_current) bg_state_next = B_RESULT_DONE;
        else if (bg_push_done) bg_state_next = s_result_lock_change ? B_LOCK_PUSH : B_MOVE;
      end
      B_LOCK_PUSH: begin
        if (!result_current) bg_state_next = B_RESULT_DONE;
        else if (bg_push_done) bg_state_next = B_MOVE;
      end

      // state change carried by the job, or a fallback
      B_MOVE: begin
        if (!result_current) bg_state_next = B_RESULT_DONE;
        else if (bg_touched) bg_state_next = B_MOVE;
        else if (fall_now) bg_state_next = B_FALLBACK;
        else if ((result_transition == MOVE_NH_SYNC) && (bg_state_now == `DGN_STATE_PULLIN))
          bg_state_next = B_MOVE_PUSH;
        else if ((result_transition == MOVE_TRACK) && (bg_state_now == `DGN_STATE_NH_SYNC))
          bg_state_next = B_MOVE_PUSH;
        else bg_state_next = B_RESULT_DONE;
      end
      B_MOVE_PUSH: begin
        if (!result_current) bg_state_next = B_RESULT_DONE;
        else if (bg_push_done)
          bg_state_next = (bg_state_now == `DGN_STATE_NH_SYNC) ? B_OP : B_RESULT_DONE;
      end
      B_FALLBACK: begin
        if (bg_stale) bg_state_next = B_RESULT_DONE;
        else if (fallback_read) bg_state_next = B_FALLBACK_RATES;
      end
      B_FALLBACK_RATES: bg_state_next = bg_stale ? B_RESULT_DONE : B_FALLBACK_PUSH;
      B_FALLBACK_PUSH: begin
        if (bg_stale) bg_state_next = B_RESULT_DONE;
        else if (bg_push_done) bg_state_next = B_OP;
      end
      B_OP: begin
        if (bg_stale) bg_state_next = B_RESULT_DONE;
        else if (bg_op_load) bg_state_next = B_OP_WAIT;
      end
      B_OP_WAIT: if (ctl_done) bg_state_next = B_RESULT_DONE;
      B_RESULT_DONE: bg_state_next = B_IDLE;

      // Track or Pull-in record: arm period and start rates
      B_TRACK_READ: begin
        m_ram_request = 1'b1;
        case (bg_step_reg)
          2'd0: m_ram_word = WORD_ARMED_TIME;
          2'd1: m_ram_word = WORD_START_CARRIER;
          default: m_ram_word = WORD_START_CODE;
        endcase
        if (bg_ram_grant) begin
          bg_step_next = bg_step_reg + 1'b1;
          if (bg_step_reg == 2'd2) bg_state_next = B_TRACK_WAIT;
        end
      end
      B_TRACK_WAIT: bg_state_next = B_TRACK_PUSH;
      B_TRACK_PUSH: if (!bg_current || bg_push_done) bg_state_next = B_IDLE;

      // INIT job: start rates
      B_JOB_READ: begin
        m_ram_request = 1'b1;
        m_ram_word = bg_step_reg[0] ? WORD_START_CODE : WORD_START_CARRIER;
        if (bg_ram_grant) begin
          bg_step_next = bg_step_reg + 1'b1;
          if (bg_step_reg[0]) bg_state_next = B_JOB_WAIT;
        end
        if (bg_touched) bg_state_next = B_IDLE;
      end
      B_JOB_WAIT: bg_state_next = bg_touched ? B_IDLE : B_JOB_LOAD;
      B_JOB_LOAD: bg_state_next = B_IDLE;

      default: bg_state_next = B_IDLE;
    endcase
  end

  assign job_load = (bg_state_reg == B_JOB_LOAD) && !bg_touched;
  // the fallback takes effect once its record is out of the way of the executor
  assign fallback_apply = (bg_state_reg == B_MOVE) && result_current && fall_now && !bg_touched;
  assign move_apply = (bg_state_reg == B_MOVE) && result_current && !fall_now && !bg_touched &&
      (((result_transition == MOVE_NH_SYNC) && (bg_state_now == `DGN_STATE_PULLIN)) ||
       ((result_transition == MOVE_TRACK) && (bg_state_now == `DGN_STATE_NH_SYNC)));

  always @(posedge clk) begin
    if (!rst_n) begin
      bg_state_reg <= B_IDLE;
      bg_channel_reg <= {`DGN_CHANNEL_W{1'b0}};
      bg_step_reg <= 2'd0;
      fallback_read_reg <= 1'b0;
    end else begin
      bg_state_reg <= bg_state_next;
      bg_channel_reg <= bg_channel_next;
      bg_step_reg <= bg_step_next;
      fallback_read_reg <= fallback_read;
    end
  end

  always @(posedge clk) begin
    if (bg_state_reg == B_IDLE) begin
      bg_generation_reg <= generation_of[track_pick];
    end
    if (fallback_apply) move_generation_reg <= generation_of[bg_channel_reg] + 1'b1;
    else if (move_apply) move_generation_reg <= generation_of[bg_channel_reg];
    if (fallback_apply) begin
      bg_op_stop_reg <= fallback_taken == `DGN_FALLBACK_STOP;
      bg_op_half_reg <= fallback_taken == `DGN_FALLBACK_PULLIN;
    end else if (move_apply) begin
      bg_op_stop_reg <= 1'b0;
      bg_op_half_reg <= 1'b0;
    end
    // a stop reports the rates of the latest status record, the others the job's rates
    if (fallback_read_reg) begin
      fallback_rates_reg <= (fallback_reg == `DGN_FALLBACK_STOP) ? latest_rates :
          {s_result_code_rate, s_result_carrier_rate};
    end
  end

  assign s_result_ready = bg_state_reg == B_RESULT_DONE;

  // loop job payload, an INIT, STOP or RESUME of the channel's latest change
  always @(posedge clk) begin
    if (!rst_n) begin
      exec_valid_reg <= 1'b0;
    end else begin
      if (m_job_valid && m_job_ready) exec_valid_reg <= 1'b0;
      if (job_load) exec_valid_reg <= 1'b1;
    end
  end

  wire [1:0] load_kind = job_kind_of[bg_channel_reg];

  always @(posedge clk) begin
    if (job_load) begin
      exec_type_reg <= (load_kind == EXEC_INIT) ? `DGN_JOB_INIT :
          (load_kind == EXEC_RESUME) ? `DGN_JOB_RESUME : `DGN_JOB_STOP;
      exec_channel_reg <= bg_channel_reg;
      exec_generation_reg <= generation_of[bg_channel_reg];
      exec_flags_reg <= flags_of[bg_channel_reg];
      exec_carrier_reg <= (load_kind == EXEC_INIT) ? start_carrier_reg : {`DGN_RATE_W{1'b0}};
      exec_code_reg <= (load_kind == EXEC_INIT) ? start_code_reg : {`DGN_RATE_W{1'b0}};
    end
  end

  assign m_job_valid = exec_valid_reg;
  assign m_job_type = exec_type_reg;
  assign m_job_channel = exec_channel_reg;
  assign m_job_generation = exec_generation_reg;
  assign m_job_flags = exec_flags_reg;
  assign m_job_init_carrier = exec_carrier_reg;
  assign m_job_init_code = exec_code_reg;

  assign op_request = bg_state_reg == B_OP;
  assign op_stale = bg_stale;
  assign op_stop = bg_op_stop_reg;
  assign op_half = bg_op_half_reg;
  assign work_channel = bg_channel_reg;
  assign track_done = (bg_state_reg == B_TRACK_PUSH) && bg_push_done;
  assign lock_write = (bg_state_reg == B_RESULT_SAVE) && result_current && s_result_lock_change &&
      bg_ram_grant && (bg_step_reg == 2'd2);
  assign move_track = result_transition == MOVE_TRACK;
  assign fallback = fallback_taken;

endmodule
