`include "dgn_defs.vh"
`include "dgn_seq_context.vh"

// the three microsequence modules share one port list and one set of fields, so each
// leaves some of them unused
/* verilator lint_off UNUSEDSIGNAL */
module dgn_seq_flow #(
    parameter SLOT_BITS = 3,
    parameter CHANNELS  = 16
) (
    input  wire [   `SEQ_CONTEXT_W-1:0] work,
    output wire [   `SEQ_CONTEXT_W-1:0] work_next,
    output wire [   `SEQ_CONTROL_W-1:0] control,
    input  wire [`DGN_PERIOD_LOW_W-1:0] frame_period,
    input  wire [  `DGN_POSITION_W-1:0] frame_position,
    input  wire [       `DGN_SEC_W-1:0] sec_data,
    input  wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input  wire [       `DGN_SEC_W-1:0] sec_pilot,
    input  wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,
    input  wire [                  2:0] event_kind,
    input  wire [                  1:0] event_lane_kind,
    input  wire [   `DGN_CHANNEL_W-1:0] event_channel,
    input  wire                         event_take,
    input  wire [       `DGN_GEN_W-1:0] event_generation,
    input  wire                         dump_half,
    input  wire [                 31:0] dump_sum,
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
    input  wire [       `DGN_GEN_W-1:0] generation,
    input  wire                         command_parity,
    input  wire                         ctl_room,
    input  wire                         job_room,
    input  wire                         reacq_room,
    input  wire [                 63:0] row,
    input  wire [                 31:0] word,
    input  wire [                 32:0] add_sum,
    input  wire [                 47:0] product,
    input  wire                         multiply_busy,
    input  wire                         stream_move,
    input  wire                         stream_end,
    input  wire                         next_from_memory,
    input  wire [                  6:0] next_word
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [2:0] KIND_EVENT = 3'd0;
  localparam [2:0] KIND_COMMAND = 3'd1;
  localparam [2:0] KIND_RATE = 3'd2;
  localparam [2:0] KIND_RESULT = 3'd3;
  localparam [2:0] KIND_JOB = 3'd5;
  localparam [4:0] SPACING_WAIT = 5'd31;

  `include "dgn_seq_steps.vh"
  `include "dgn_seq_fields.vh"

  always @(*) begin
    `include "dgn_seq_hold.vh"

    case (step_reg)
      // control rows cleared after reset, index[0] picks the row
      S_SWEEP: begin
        write_pair(index_reg[0] ? `SEQ_ROW_POSITIONS : `SEQ_ROW_STATUS, 32'd0, 32'd0);
        index_next = index_reg + 5'd1;
        if ({27'd0, index_reg} == 2 * CHANNELS - 1) step_next = S_IDLE;
      end

      S_IDLE: begin
        index_next = 5'd0;
        if (event_take) step_next = S_LOAD;
      end

      // prologue
      S_LOAD: begin
        read_word(`SEQ_W_STATUS);
        step_next = S_LOAD_STATUS;
      end

      S_LOAD_STATUS: begin
        status_next = row[31:0];
        active_next = row[63:32];
        read_word(`SEQ_W_POSITIONS);
        step_next = S_LOAD_POSITIONS;
      end

      S_LOAD_POSITIONS: begin
        positions_next = row[31:0];
        counts_next = row[63:32];
        if (event_kind == KIND_COMMAND) read_word(`SEQ_W_COMMAND);
        step_next = S_DISPATCH;
      end

      S_DISPATCH: begin
        step_next   = S_FINISH;
        flag_next   = 1'b0;
        period_next = frame_period;
        case (event_kind)
          KIND_EVENT: begin
            if (event_generation == generation) begin
              if (event_lane_kind == `DGN_LANE_EVENT_LATE) begin
                status_next[`SEQ_STATUS_LATE] = 1'b1;
                step_next = S_WRITE_BACK;
              end else if (state == `DGN_STATE_ARMED) begin
                step_next = (event_lane_kind == `DGN_LANE_EVENT_START) ? S_START : S_MISSED;
              end
            end
          end
          KIND_COMMAND: step_next = S_COMMAND_SLOT;
          KIND_RATE: step_next = S_RATE;
          KIND_JOB: step_next = S_RETRY;
          KIND_RESULT: begin
            if ((event_generation == generation) && running) step_next = S_RESULT;
          end
          default: step_next = S_DUMP;
        endcase
      end

      S_WRITE_BACK: begin
        write_pair(`SEQ_ROW_STATUS, active_reg, status_reg);
        step_next = S_WRITE_POSITIONS;
      end

      S_WRITE_POSITIONS: begin
        write_pair(`SEQ_ROW_POSITIONS, counts_reg, positions_reg);
        step_next = S_FINISH;
      end

      S_FINISH: begin
        finish = 1'b1;
        take_command = event_kind == KIND_COMMAND;
        step_next = S_IDLE;
      end

      // output stream, one word a clock from the memory or the temporaries
      S_STREAM: begin
        if (stream_move) begin
          if (stream_end) begin
            step_next = stream_return_reg;
          end else begin
            index_next = index_reg + 5'd1;
            if (next_from_memory) read_word(next_word);
          end
        end
      end

      // status record, then its rates kept for a later Idle record
      S_RECORD_SAVE: begin
        write_pair(`SEQ_ROW_RECORDED, rate_code_reg, rate_carrier_reg);
        step_next = record_return_reg;
      end

      // lane events
      S_START: begin
        read_word(`SEQ_W_RECORDED_CARRIER);
        step_next = S_START_RATES;
      end

      S_START_RATES: begin
        rate_carrier_next = row[31:0];
        rate_code_next = row[63:32];
        period_next = status_reg[`SEQ_STATUS_NOTE];
        status_next[`SEQ_STATUS_NOTE] = 16'd0;
        positions_next = 32'd0;
        if (active_reg[`DGN_CONFIG_START_PULLIN]) begin
          step_next = S_PULLIN_READ;
          component_next = 1'b0;
        end else begin
          set_state(`DGN_STATE_TRACK);
          counts_next[31:16] = 16'd0;
          status_record(event_channel, S_WRITE_BACK, 1'b1);
        end
      end

      S_MISSED: begin
        read_word(`SEQ_W_RECORDED_CARRIER);
        step_next = S_MISSED_RATES;
      end

      S_MISSED_RATES: begin
        rate_carrier_next = row[31:0];
        rate_code_next = row[63:32];
        set_state(`DGN_STATE_IDLE);
        status_next[`SEQ_STATUS_MISSED] = 1'b1;
        status_next[`SEQ_STATUS_NOTE] = 16'd0;
        flag_next = 1'b0;
        missed_event_next = 1'b1;
        status_record(event_channel, S_WRITE_BACK, 1'b1);
      end

      // commands
      S_COMMAND_SLOT: begin
        command_next = command_parity ? row[15:8] : row[7:0];
        step_next = S_FINISH;
        if (!(command_next[2] && (command_next[7:4] != generation))) begin
          case (command_next[1:0])
            `DGN_COMMAND_HANDOFF: begin
              read_word(`SEQ_W_CONFIG);
              step_next = S_ARM_CONFIG;
            end
            `DGN_COMMAND_STOP: step_next = S_STOP;
            `DGN_COMMAND_MODE: begin
              if (running) begin
                read_word(`SEQ_W_EPOCH);
                step_next = S_MODE;
              end
            end
            default: step_next = S_FINISH;
          endcase
        end
      end

      S_ARM_CONFIG: begin
        active_next = row[63:32];
        read_word(`SEQ_W_PULLIN_CONFIG);
        step_next = S_ARM_PULLIN;
      end

      S_ARM_PULLIN: begin
        config_next = word;
        active_next[`DGN_CONFIG_START_PULLIN] = active_reg[`DGN_CONFIG_START_PULLIN] ||
            command_reg[2];
        active_next[`SEQ_ACTIVE_MODE] = active_reg[`DGN_CONFIG_TRACK_MODE];
        read_word(`SEQ_W_ARM_TIME);
        step_next = S_ARM_TIME;
      end

      S_ARM_TIME: begin
        status_next[`SEQ_STATUS_NOTE] = row[63:48];
        read_word(`SEQ_W_INIT_CARRIER);
        step_next = S_ARM_RATES;
      end

      S_ARM_RATES: begin
        rate_carrier_next = row[31:0];
        rate_code_next = row[63:32];
        if (state != `DGN_STATE_ARMED) state_event_next = 1'b1;
        status_next = {status_reg[`SEQ_STATUS_NOTE], 8'd0, next_generation, 1'b0, `DGN_STATE_ARMED};
        advance_generation(next_generation);
        positions_next = 32'd0;
        counts_next = 32'd0;
        stream(`SEQ_STREAM_CTL_ARM, ctl_header(
               slot,
               spacing,
               `DGN_LANE_OP_ARM,
               next_generation,
               active_reg[`DGN_CONFIG_START_PULLIN] && !pullin_empty,
               2'd0,
               16'd0
               ), S_ARM_JOB);
      end

      // a command does not wait for the loop processor, whose INIT or STOP job can go later
      S_ARM_JOB: begin
        step_next = S_ARM_LATEST;
        if (job_room) begin
          stream(`SEQ_STREAM_JOB_INIT, job_header(
                 event_channel, `DGN_JOB_INIT, current_generation, job_flags, 16'd0), S_ARM_LATEST);
        end else begin
          positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
          positions_next[`SEQ_POS_JOB_TYPE] = `DGN_JOB_INIT;
        end
      end

      S_ARM_LATEST: begin
        write_pair(`SEQ_ROW_LATEST, rate_code_reg, rate_carrier_reg);
        flag_next = 1'b0;
        status_record(event_channel, S_WRITE_BACK, 1'b0);
      end

      S_STOP: begin
        advance_generation(next_generation);
        stream(`SEQ_STREAM_CTL_HEADER, ctl_header(
               slot, spacing, `DGN_LANE_OP_STOP, next_generation, 1'b0, 2'd0, 16'd0), S_STOP_JOB);
      end

      S_STOP_JOB: begin
        step_next = S_STOP_IDLE;
        if (job_room) begin
          stream(`SEQ_STREAM_JOB_HEADER, job_header(
                 event_channel, `DGN_JOB_STOP, current_generation, job_flags, 16'd0), S_STOP_IDLE);
        end else begin
          positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
          positions_next[`SEQ_POS_JOB_TYPE] = `DGN_JOB_STOP;
        end
      end

      S_STOP_IDLE: begin
        status_next[`SEQ_STATUS_LOCK] = 1'b0;
        if (state == `DGN_STATE_IDLE) begin
          step_next = S_WRITE_BACK;
        end else begin
          read_word(`SEQ_W_RECORDED_CARRIER);
          step_next = S_STOP_RATES;
        end
      end

      S_STOP_RATES: begin
        rate_carrier_next = row[31:0];
        rate_code_next = row[63:32];
        if (state == `DGN_STATE_ARMED) status_next[`SEQ_STATUS_NOTE] = 16'd0;
        set_state(`DGN_STATE_IDLE);
        positions_next = 32'd0;
        flag_next = 1'b0;
        status_record(event_channel, S_WRITE_BACK, 1'b1);
      end

      S_MODE: begin
        positions_next[`SEQ_POS_SKIP] = period_begun;
        write_word(`SEQ_W_CHANGE, {frame_period, frame_position});
        read_word(`SEQ_W_CONFIG);
        step_next = S_MODE_CONFIG;
      end

      S_MODE_CONFIG: begin
        active_next = row[63:32];
        active_next[`SEQ_ACTIVE_MODE] = row[49:48];
        advance_generation(next_generation);
        drop_lock(status_reg[`SEQ_STATUS_LOCK]);
        positions_next = 32'd0;
        positions_next[`SEQ_POS_SKIP] = positions_reg[`SEQ_POS_SKIP];
        positions_next[`SEQ_POS_EPOCH_SEEN] = positions_reg[`SEQ_POS_EPOCH_SEEN];
        counts_next[31:16] = 16'd0;
        read_word(`SEQ_W_LATEST_CARRIER);
        step_next = S_MODE_RATES;
      end

      S_MODE_RATES: begin
        rate_carrier_next = row[31:0];
        rate_code_next = row[63:32];
        flag_next = 1'b0;
        read_word(`SEQ_W_PULLIN_CONFIG);
        step_next = S_MODE_OP;
      end

      S_MODE_OP: begin
        config_next = word;
        step_next   = S_MODE_SPACING;
        index_next  = 5'd0;
        if (ctl_room) begin
          stream(`SEQ_STREAM_CTL_HEADER, ctl_header(
                 slot,
                 spacing,
                 `DGN_LANE_OP_HALF_DUMP,
                 current_generation,
                 active_reg[`DGN_CONFIG_START_PULLIN] && !(word[7:0] == 8'd0 && word[15:8] == 8'd0),
                 2'd0,
                 16'd0
                 ), S_MODE_SPACING);
        end else begin
          positions_next[`SEQ_POS_HALF_PENDING] = 1'b1;
        end
      end

      // the lane is busy for a few clocks after the half dump operation, and a spacing left
      // to the next dump would reach the lane after the first period at the new spacing began
      S_MODE_SPACING: begin
        step_next = S_MODE_JOB;
        if (ctl_room) begin
          stream(`SEQ_STREAM_CTL_HEADER, ctl_header(
                 slot, spacing, `DGN_LANE_OP_SPACING, current_generation, 1'b0, 2'd0, 16'd0),
                 S_MODE_JOB);
        end else if (index_reg != SPACING_WAIT) begin
          index_next = index_reg + 5'd1;
          step_next  = S_MODE_SPACING;
        end else begin
          positions_next[`SEQ_POS_SPACING_PENDING] = 1'b1;
        end
      end

      S_MODE_JOB: begin
        step_next = S_MODE_ENTER;
        if (job_room) begin
          stream(`SEQ_STREAM_JOB_HEADER, job_header(
                 event_channel, `DGN_JOB_RESUME, current_generation, job_flags, 16'd0),
                 S_MODE_ENTER);
        end else begin
          positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
          positions_next[`SEQ_POS_JOB_TYPE] = `DGN_JOB_RESUME;
        end
      end

      S_MODE_ENTER: begin
        if (active_reg[`DGN_CONFIG_START_PULLIN]) begin
          component_next = 1'b0;
          step_next = S_PULLIN_APPLY;
        end else begin
          set_state(`DGN_STATE_TRACK);
          status_record(event_channel, S_WRITE_BACK, 1'b1);
        end
      end

      // host rate write
      S_RATE: begin
        take_rate = 1'b1;
        read_word(`SEQ_W_RATE_CARRIER);
        step_next = S_RATE_DATA;
      end

      S_RATE_DATA: begin
        rate_carrier_next = row[31:0];
        rate_code_next = row[63:32];
        step_next = S_FINISH;
        if (state != `DGN_STATE_IDLE) begin
          write_pair(`SEQ_ROW_LATEST, row[63:32], row[31:0]);
          step_next = S_RATE_OP;
        end
      end

      S_RATE_OP: begin
        // an Idle record after a RATE_CODE write carries its rates
        if (state != `DGN_STATE_REACQUIRE)
          write_pair(`SEQ_ROW_RECORDED, rate_code_reg, rate_carrier_reg);
        stream(`SEQ_STREAM_CTL_RATE, ctl_header(
               slot, spacing, `DGN_LANE_OP_RATE, current_generation, 1'b0, 2'd0, 16'd0), S_FINISH);
      end

      default: ;
    endcase
  end

  `include "dgn_seq_pack.vh"

endmodule
