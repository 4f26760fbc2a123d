`include "dgn_defs.vh"
`include "dgn_loop_steps.vh"

module dgn_loop_control #(
    parameter CHANNELS = `DGN_CHANNELS,
    parameter LANES    = `DGN_LANES,
    parameter ADDR_W   = `DGN_CHANNEL_W + 5
) (
    input wire clk,
    input wire rst_n,

    input  wire                           job_queued,
    input  wire                           job_slot,
    output wire                           job_done,
    input  wire [CHANNELS*`DGN_GEN_W-1:0] channel_generation,
    input  wire                           command_held,
    input  wire [     `DGN_CHANNEL_W-1:0] command_channel,
    output wire                           commit_valid,
    output wire [     `DGN_CHANNEL_W-1:0] commit_channel,

    output wire              ram_request,
    output wire              ram_priority,
    output wire              ram_write,
    output wire              ram_fill_check,
    output reg  [ADDR_W-1:0] ram_addr,
    input  wire              ram_grant,

    output reg  [`DGN_LOOP_STEP_W-1:0] step_reg,
    output wire                        proceed,
    output wire                        fold_pilot,
    output reg                         read_valid_reg,
    output reg                         read_zero_reg,
    output reg                         h_reg,
    output wire [     `DGN_DATA_W-1:0] lock_word,
    output wire [      `DGN_GEN_W-1:0] generation,
    output reg  [                 4:0] loop_reg,

    input wire [`DGN_DATA_W-1:0] data,
    input wire                   acc_negative,
    input wire [           31:0] acc_low,
    input wire [`DGN_RATE_W-1:0] acc_clamped,
    input wire [            7:0] h_count,
    input wire [`DGN_RATE_W-1:0] e_value,
    input wire                   cordic_busy,
    input wire                   drained,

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

    output wire running
);

  localparam PC_W = `DGN_LOOP_PC_W;
  localparam DATA_W = `DGN_DATA_W;
  localparam GEN_W = `DGN_GEN_W;
  localparam CN0_W = `DGN_CN0_W;
  localparam ROW_W = 5;
  localparam RUN_W = 6;
  localparam COUNT_W = 8;
  localparam [ROW_W-1:0] FIRST_FILLED_ROW = 5'd9;
  localparam [ROW_W-1:0] CARRIER_COEF0_ROW = 5'd16;
  localparam [ROW_W-1:0] CARRIER_COEF1_ROW = 5'd17;
  localparam [ROW_W-1:0] FLL_COEF_ROW = 5'd28;
  localparam [ROW_W-1:0] PULLIN_COEF0_ROW = 5'd29;
  localparam [ROW_W-1:0] PULLIN_COEF1_ROW = 5'd30;
  localparam [CN0_W-1:0] CN0_MAX = 16'hFFFF;

  // step fields
  wire [2:0] flow = step_reg[`DGN_LOOP_FLOW];
  wire [4:0] cond_code = step_reg[`DGN_LOOP_COND];
  wire [PC_W-1:0] target = step_reg[`DGN_LOOP_TARGET];
  wire [1:0] mem = step_reg[`DGN_LOOP_MEM];
  wire [1:0] kind = step_reg[`DGN_LOOP_KIND];
  wire [ROW_W-1:0] index = step_reg[`DGN_LOOP_INDEX];
  wire [4:0] misc = step_reg[`DGN_LOOP_MISC];

  // job header
  reg [`DGN_JOB_TYPE_W-1:0] type_reg;
  reg [`DGN_CHANNEL_W-1:0] channel_reg;
  reg [GEN_W-1:0] generation_reg;
  reg [`DGN_JOB_FLAGS_W-1:0] flags_reg;
  wire is_track = type_reg == `DGN_JOB_TRACK;
  wire is_fll = type_reg == `DGN_JOB_FLL;
  wire is_costas = type_reg == `DGN_JOB_COSTAS;
  wire is_coast = type_reg == `DGN_JOB_COAST;
  wire is_loop = is_track || is_fll || is_costas || is_coast;
  wire [1:0] track_mode = flags_reg[`DGN_JOB_TRACK_MODE];

  // channel state in flops
  reg [CHANNELS-1:0] started_reg;
  reg locked_reg;
  reg [RUN_W-1:0] run_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [CN0_W-1:0] cn0_reg;
  reg hit_reg;
  reg test_reg;
  reg sent_reg;
  reg change_reg;
  reg moved_reg;
  reg committed_reg;
  reg command_clear_reg;

  // memory address of the step
  reg [ROW_W-1:0] row;
  always @(*) begin
    row = index;
    if (kind == `DGN_LOOP_KIND_COEF) begin
      if (index[0]) row = is_costas ? PULLIN_COEF0_ROW : CARRIER_COEF0_ROW;
      else row = is_fll ? FLL_COEF_ROW : is_costas ? PULLIN_COEF1_ROW : CARRIER_COEF1_ROW;
    end
  end

  // job-area words sit in rows 12 to 15 of every channel
  wire [5:0] area_word = (kind == `DGN_LOOP_KIND_JOB) ? {job_slot, index} : {2'b01, index[3:0]};

  always @(*) begin
    if (kind == `DGN_LOOP_KIND_JOB || kind == `DGN_LOOP_KIND_TEMP)
      ram_addr = {area_word[5:2], 3'b011, area_word[1:0]};
    else ram_addr = {channel_reg, row};
  end

  wire channel_row = (kind == `DGN_LOOP_KIND_ROW) || (kind == `DGN_LOOP_KIND_COEF);

  // A loop job whose channel has moved to a newer generation writes no state row from then on.
  // The commit step fixes the outcome, so the integrators, the lock row, the rate write and the
  // result that follow it all go out or none does. It waits while the sequencer holds a command
  // of the channel, and from then on to the job's end the sequencer takes none, so only the
  // fallback of the job's own result moves the generation after a commit. The job still runs
  // to its end, so no product or CORDIC step is cut short.
  wire [GEN_W-1:0] channel_now = channel_generation[channel_reg*GEN_W+:GEN_W];
  wire moved = is_loop && (moved_reg || (!committed_reg && (channel_now != generation_reg)));
  wire step_write = mem == `DGN_LOOP_MEM_WRITE;

  // conditions
  wire dd_small = (~|acc_low[31:21]) || ((&acc_low[31:21]) && (|acc_low[20:0]));
  reg cond;
  always @(*) begin
    case (cond_code)
      `DGN_LOOP_COND_QUEUED: cond = job_queued;
      `DGN_LOOP_COND_TEST: cond = test_reg;
      `DGN_LOOP_COND_FLL: cond = is_fll;
      `DGN_LOOP_COND_TRACK: cond = is_track;
      `DGN_LOOP_COND_DUAL: cond = is_track && track_mode == `DGN_TRACK_DUAL_CUSUM;
      `DGN_LOOP_COND_CODE_ONLY: cond = is_coast || (is_track && track_mode == `DGN_TRACK_CODE_ONLY);
      `DGN_LOOP_COND_ORDER3: cond = is_track && flags_reg[`DGN_JOB_CARRIER_ORDER3];
      `DGN_LOOP_COND_CODE_ORDER2: cond = flags_reg[`DGN_JOB_CODE_ORDER2];
      `DGN_LOOP_COND_AIDED: cond = flags_reg[`DGN_JOB_CARRIER_AIDED];
      `DGN_LOOP_COND_ACC_NEGATIVE: cond = acc_negative;
      `DGN_LOOP_COND_ACC_TOP: cond = acc_low[31];
      `DGN_LOOP_COND_CORDIC_IDLE: cond = !cordic_busy;
      `DGN_LOOP_COND_SENT: cond = sent_reg;
      `DGN_LOOP_COND_COMMAND_CLEAR: cond = command_clear_reg;
      default: cond = loop_reg == 5'd0;
    endcase
  end

  // A step waits for its condition, for the multiplier to drain, and for the memory port. A
  // waiting step never asks for the port, so the port request does not depend on the
  // conditions.
  wire mem_used = mem != `DGN_LOOP_MEM_NONE;
  wire drain_ok = !step_reg[`DGN_LOOP_DRAIN] || drained;
  wire wait_ok = (flow != `DGN_LOOP_FLOW_WAIT) || cond;
  assign ram_request = mem_used && drain_ok;
  assign proceed = drain_ok && wait_ok && (!mem_used || ram_grant);

  // next step
  reg  [PC_W-1:0] pc_reg;
  reg  [PC_W-1:0] pc_next;
  reg  [PC_W-1:0] entry;
  wire [PC_W-1:0] pc_step = pc_reg + 1'b1;

  always @(*) begin
    case (type_reg)
      `DGN_JOB_TRACK, `DGN_JOB_FLL, `DGN_JOB_COSTAS, `DGN_JOB_COAST: entry = `DGN_LOOP_PC_LOOP;
      `DGN_JOB_INIT: entry = `DGN_LOOP_PC_INIT;
      `DGN_JOB_STOP: entry = `DGN_LOOP_PC_STOP;
      `DGN_JOB_RESUME: entry = `DGN_LOOP_PC_RESUME;
      default: entry = `DGN_LOOP_PC_END;
    endcase
  end

  always @(*) begin
    case (flow)
      `DGN_LOOP_FLOW_JUMP: pc_next = target;
      `DGN_LOOP_FLOW_IF: pc_next = cond ? target : pc_step;
      `DGN_LOOP_FLOW_UNLESS: pc_next = cond ? pc_step : target;
      `DGN_LOOP_FLOW_DISPATCH: pc_next = entry;
      `DGN_LOOP_FLOW_END: pc_next = `DGN_LOOP_PC_IDLE;
      default: pc_next = pc_step;
    endcase
  end

  // the step register loads every clock from the table, so it needs no hold multiplexer. The
  // grant picks the step number in front of the table instead.
  wire [PC_W-1:0] pc_fetch = !rst_n ? `DGN_LOOP_PC_IDLE : proceed ? pc_next : pc_reg;
  wire [`DGN_LOOP_STEP_W-1:0] step_next;

  dgn_loop_steps u_steps (
      .pc  (pc_fetch),
      .step(step_next)
  );

  always @(posedge clk) begin
    pc_reg   <= pc_fetch;
    step_reg <= step_next;
  end

  // reads of the processor, and state rows that read as zero before the channel's first INIT
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_zero_reg  <= 1'b0;
    end else begin
      read_valid_reg <= ram_grant && !step_write;
      read_zero_reg  <= (kind == `DGN_LOOP_KIND_ROW) && (index < FIRST_FILLED_ROW) &&
          !started_reg[channel_reg];
    end
  end

  // lock runs, where a count of 0 turns its change off
  wire [RUN_W-1:0] lock_hits = data[12+:RUN_W];
  wire [RUN_W-1:0] lock_misses = data[18+:RUN_W];
  wire [7:0] lock_minimum = data[24+:8];
  wire lock_hit = hit_reg && (cn0_reg[CN0_W-1:4] >= {4'd0, lock_minimum});
  wire [RUN_W-1:0] run_up = (&run_reg) ? run_reg : run_reg + 1'b1;
  wire [RUN_W-1:0] run_needed = locked_reg ? lock_misses : lock_hits;

  // every field below is loaded by a job before it is used
  always @(posedge clk) begin
    if (proceed) begin
      if (step_reg[`DGN_LOOP_LOOP_SET]) loop_reg <= 5'd31;
      if (step_reg[`DGN_LOOP_LOOP_STEP]) loop_reg <= loop_reg - 1'b1;
      case (misc)
        `DGN_LOOP_MISC_HEADER: begin
          type_reg       <= data[`DGN_JOB_HDR_TYPE];
          channel_reg    <= data[`DGN_JOB_HDR_CHANNEL];
          generation_reg <= data[`DGN_JOB_HDR_GENERATION];
          flags_reg      <= data[`DGN_JOB_HDR_FLAGS];
          change_reg     <= 1'b0;
        end
        `DGN_LOOP_MISC_TEST_STALE: test_reg <= data[GEN_W-1:0] != generation_reg;
        `DGN_LOOP_MISC_TEST_CN0_OFF: test_reg <= data[7:0] == 8'd0;
        `DGN_LOOP_MISC_TEST_POSITIVE: test_reg <= !acc_negative && (|acc_low);
        `DGN_LOOP_MISC_TEST_DD_SMALL: test_reg <= dd_small;
        `DGN_LOOP_MISC_LOCK_READ: begin
          cn0_reg    <= data[CN0_W-1:0];
          count_reg  <= data[CN0_W+:COUNT_W];
          run_reg    <= data[CN0_W+COUNT_W+:RUN_W];
          locked_reg <= data[CN0_W+COUNT_W+RUN_W];
        end
        `DGN_LOOP_MISC_LOCK_RESUME: begin
          locked_reg <= 1'b0;
          run_reg    <= {RUN_W{1'b0}};
          count_reg  <= {COUNT_W{1'b0}};
        end
        `DGN_LOOP_MISC_LOCK_INIT: begin
          locked_reg <= 1'b0;
          run_reg    <= {RUN_W{1'b0}};
          count_reg  <= {COUNT_W{1'b0}};
          cn0_reg    <= {CN0_W{1'b0}};
        end
        `DGN_LOOP_MISC_H_READ: h_reg <= data[DATA_W-1];
        `DGN_LOOP_MISC_H_TOGGLE: h_reg <= !h_reg;
        `DGN_LOOP_MISC_HIT: hit_reg <= !acc_negative;
        `DGN_LOOP_MISC_COUNT_UP: begin
          count_reg <= count_reg + 1'b1;
          test_reg  <= {1'b0, count_reg} + 9'd1 >= {1'b0, h_count};
        end
        `DGN_LOOP_MISC_COUNT_CLEAR: count_reg <= {COUNT_W{1'b0}};
        `DGN_LOOP_MISC_CN0_ZERO: cn0_reg <= {CN0_W{1'b0}};
        `DGN_LOOP_MISC_CN0_MAX: cn0_reg <= CN0_MAX;
        `DGN_LOOP_MISC_CN0_ACC: cn0_reg <= acc_low[CN0_W-1:0];
        `DGN_LOOP_MISC_LOCK_UPDATE: begin
          if (locked_reg == lock_hit) begin
            run_reg <= {RUN_W{1'b0}};
          end else if (run_needed != {RUN_W{1'b0}} && run_up >= run_needed) begin
            locked_reg <= lock_hit;
            run_reg    <= {RUN_W{1'b0}};
            change_reg <= 1'b1;
          end else begin
            run_reg <= run_up;
          end
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      moved_reg     <= 1'b0;
      committed_reg <= 1'b0;
    end else if (proceed && misc == `DGN_LOOP_MISC_HEADER) begin
      moved_reg     <= 1'b0;
      committed_reg <= 1'b0;
    end else begin
      moved_reg <= moved;
      if (proceed && misc == `DGN_LOOP_MISC_COMMIT) committed_reg <= 1'b1;
      if (job_done) committed_reg <= 1'b0;
    end
  end

  // The commit step reads the sequencer's held command through a flop, off the path through
  // the table. The flop is set only by a clock already spent at the commit step, so the step
  // waits at least two clocks and so sees a command taken in the clock before it began. The
  // window blocks every later command of the channel.
  always @(posedge clk) begin
    if (!rst_n) command_clear_reg <= 1'b0;
    else command_clear_reg <= (misc == `DGN_LOOP_MISC_COMMIT) &&
        !(command_held && (command_channel == channel_reg));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {CHANNELS{1'b0}};
    end else if (proceed && misc == `DGN_LOOP_MISC_STARTED) begin
      started_reg[channel_reg] <= 1'b1;
    end
  end

  // A send step ends the clock after its transfer, so the ready inputs only set a flop and stay
  // off the path through the step table.
  wire rate_send = (misc == `DGN_LOOP_MISC_RATE_SEND) && !sent_reg;
  wire result_send = (misc == `DGN_LOOP_MISC_RESULT_SEND) && !sent_reg;
  wire sent_now = |(m_rate_ready & m_rate_valid) || (m_result_valid && m_result_ready) ||
      ((rate_send || result_send) && moved_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= 1'b0;
    end else if (proceed) begin
      sent_reg <= 1'b0;
    end else if (sent_now) begin
      sent_reg <= 1'b1;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rate
      assign m_rate_valid[lane] = rate_send && !moved_reg &&
          (channel_reg[`DGN_CHANNEL_W-1:`DGN_SLOT_W] == lane);
    end
  endgenerate

  assign ram_priority          = step_reg[`DGN_LOOP_PRIORITY];
  assign ram_write             = step_write && !(channel_row && moved);
  assign ram_fill_check        = channel_row && (row >= FIRST_FILLED_ROW);
  assign fold_pilot            = is_costas;
  assign lock_word             = {1'b0, locked_reg, run_reg, count_reg, cn0_reg};
  assign generation            = generation_reg;
  assign job_done              = proceed && (flow == `DGN_LOOP_FLOW_END);
  assign running               = pc_reg != `DGN_LOOP_PC_IDLE;

  // Only loop jobs have a commit step and a moved flag, so the window needs no job type.
  assign commit_valid          = !moved_reg && (committed_reg || misc == `DGN_LOOP_MISC_COMMIT);
  assign commit_channel        = channel_reg;

  assign m_rate_slot           = channel_reg[`DGN_SLOT_W-1:0];
  assign m_rate_generation     = generation_reg;
  assign m_rate_carrier        = e_value;
  assign m_rate_code           = acc_clamped;
  assign m_rate_period         = data[`DGN_JOB_HDR_PERIOD];

  assign m_result_valid        = result_send && !moved_reg;
  assign m_result_channel      = channel_reg;
  assign m_result_generation   = generation_reg;
  assign m_result_carrier_rate = e_value;
  assign m_result_code_rate    = acc_clamped;
  assign m_result_period       = data[`DGN_JOB_HDR_PERIOD];
  assign m_result_lock         = is_track && locked_reg;
  assign m_result_lock_change  = is_track && change_reg;
  assign m_result_cn0          = cn0_reg;

endmodule
