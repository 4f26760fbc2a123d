`include "dgn_defs.vh"
`include "dgn_seq_context.vh"

// the three microsequence modules share one port list and one set of fields, so each
// leaves some of them unused
/* verilator lint_off UNUSEDSIGNAL */
module dgn_seq_result #(
    parameter SLOT_BITS = 3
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


  `include "dgn_seq_steps.vh"
  `include "dgn_seq_fields.vh"

  always @(*) begin
    `include "dgn_seq_hold.vh"

    case (step_reg)
      // loop result
      S_RESULT: begin
        rate_carrier_next = result_carrier_rate;
        rate_code_next = result_code_rate;
        period_next = result_period;
        write_pair(`SEQ_ROW_LATEST, result_code_rate, result_carrier_rate);
        flag_next = 1'b0;
        if (state == `DGN_STATE_REACQUIRE) begin
          step_next = S_FINISH;
        end else begin
          status_next[`SEQ_STATUS_NOTE] = result_cn0;
          // the periodic record of the job already shows the lock it changed
          if ((state == `DGN_STATE_TRACK) && result_lock_change &&
              (positions_reg[`SEQ_POS_MOVE] == `SEQ_MOVE_NONE)) begin
            status_next[`SEQ_STATUS_LOCK] = result_lock;
          end
          read_word(`SEQ_W_STATUS_INTERVAL);
          step_next = S_RESULT_COUNT;
        end
      end

      S_RESULT_COUNT: begin
        add_a = {16'd0, counts_reg[15:0]};
        add_b = {16'd0, row[15:0]};
        add_subtract = 1'b1;
        step_next = S_RESULT_MOVE;
        if (row[15:0] == 16'd0) begin
          counts_next[15:0] = 16'd0;
        end else if (add_sum[32] || (counts_reg[15:0] + 16'd1 == row[15:0])) begin
          counts_next[15:0] = 16'd0;
          status_record(event_channel, S_RESULT_MOVE, 1'b0);
        end else begin
          counts_next[15:0] = counts_reg[15:0] + 16'd1;
        end
      end

      S_RESULT_MOVE: begin
        positions_next[`SEQ_POS_MOVE] = `SEQ_MOVE_NONE;
        step_next = S_WRITE_BACK;
        case (positions_reg[`SEQ_POS_MOVE])
          `SEQ_MOVE_NH_SYNC: begin
            set_state(`DGN_STATE_NH_SYNC);
            step_next = S_NH_INIT;
            if (ctl_room) begin
              stream(`SEQ_STREAM_CTL_HEADER, ctl_header(
                     slot, spacing, `DGN_LANE_OP_HALF_DUMP, current_generation, 1'b0, 2'd0, 16'd0),
                     S_NH_INIT);
            end else begin
              positions_next[`SEQ_POS_HALF_PENDING] = 1'b1;
            end
          end
          `SEQ_MOVE_TRACK: begin
            set_state(`DGN_STATE_TRACK);
            active_next[`SEQ_ACTIVE_MODE] = active_reg[`DGN_CONFIG_TRACK_MODE];
            positions_next[`SEQ_POS_ALIGNED] = 1'b0;
            positions_next[`SEQ_POS_SYMBOL_OPEN] = 1'b0;
            counts_next[31:16] = 16'd0;
            status_record(event_channel, S_WRITE_BACK, 1'b1);
          end
          `SEQ_MOVE_FALLBACK: begin
            read_word(`SEQ_W_EPOCH);
            step_next = S_FALLBACK;
          end
          default: begin
            // a loss of lock is shown by the fallback's own record
            if ((state == `DGN_STATE_TRACK) && result_lock_change) begin
              lock_event_next = 1'b1;
              if (result_lock) begin
                status_record(event_channel, S_WRITE_BACK, 1'b0);
              end else begin
                read_word(`SEQ_W_EPOCH);
                step_next = S_FALLBACK;
              end
            end
          end
        endcase
      end

      // fallback on loss of lock or failed synchronization
      S_FALLBACK: begin
        positions_next[`SEQ_POS_SKIP] = period_begun;
        write_word(`SEQ_W_CHANGE, {frame_period, frame_position});
        read_word(`SEQ_W_PULLIN_CONFIG);
        step_next = S_FALLBACK_CONFIG;
      end

      S_FALLBACK_CONFIG: begin
        config_next = word;
        if ((word[17:16] == `DGN_FALLBACK_REACQUIRE) && (state == `DGN_STATE_NH_SYNC)) begin
          config_next[17:16] = `DGN_FALLBACK_PULLIN;
        end
        advance_generation(next_generation);
        drop_lock(status_reg[`SEQ_STATUS_LOCK]);
        positions_next = 32'd0;
        positions_next[`SEQ_POS_SKIP] = positions_reg[`SEQ_POS_SKIP];
        positions_next[`SEQ_POS_EPOCH_SEEN] = positions_reg[`SEQ_POS_EPOCH_SEEN];
        counts_next[31:16] = 16'd0;
        flag_next = 1'b0;
        step_next = S_FALLBACK_OP;
        if (config_next[17:16] == `DGN_FALLBACK_PULLIN) begin
          component_next = 1'b1;
          step_next = S_PULLIN_APPLY;
        end
      end

      S_FALLBACK_OP: begin
        step_next = S_FALLBACK_JOB;
        if (ctl_room) begin
          stream(`SEQ_STREAM_CTL_HEADER, ctl_header(
                 slot,
                 spacing,
                 (fallback_policy == `DGN_FALLBACK_STOP) ? `DGN_LANE_OP_STOP :
                            `DGN_LANE_OP_HALF_DUMP,
                 current_generation,
                 1'b0,
                 2'd0,
                 16'd0
                 ), S_FALLBACK_JOB);
        end else if (fallback_policy == `DGN_FALLBACK_STOP) begin
          positions_next[`SEQ_POS_STOP_PENDING] = 1'b1;
        end else begin
          positions_next[`SEQ_POS_HALF_PENDING] = 1'b1;
        end
      end

      S_FALLBACK_JOB: begin
        step_next = S_FALLBACK_RECORD;
        if (job_room) begin
          stream(`SEQ_STREAM_JOB_HEADER, job_header(
                 event_channel,
                 (fallback_policy == `DGN_FALLBACK_STOP) ? `DGN_JOB_STOP : `DGN_JOB_RESUME,
                 current_generation,
                 job_flags,
                 16'd0
                 ), S_FALLBACK_RECORD);
        end else begin
          positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
          positions_next[`SEQ_POS_JOB_TYPE] = (fallback_policy == `DGN_FALLBACK_STOP) ?
              `DGN_JOB_STOP : `DGN_JOB_RESUME;
        end
      end

      S_FALLBACK_RECORD: begin
        case (fallback_policy)
          `DGN_FALLBACK_STOP: begin
            set_state(`DGN_STATE_IDLE);
            read_word(`SEQ_W_RECORDED_CARRIER);
            step_next = S_FALLBACK_RATES;
          end
          `DGN_FALLBACK_CODE_ONLY: begin
            set_state(`DGN_STATE_TRACK);
            active_next[`SEQ_ACTIVE_MODE] = `DGN_TRACK_CODE_ONLY;
            status_record(event_channel, S_WRITE_BACK, 1'b1);
          end
          default: begin
            set_state(`DGN_STATE_REACQUIRE);
            status_record(event_channel, S_WRITE_BACK, 1'b1);
          end
        endcase
      end

      S_FALLBACK_RATES: begin
        rate_carrier_next = row[31:0];
        rate_code_next = row[63:32];
        status_record(event_channel, S_WRITE_BACK, 1'b1);
      end

      // entry to Pull-in, with the lane operation and RESUME job when component is set
      S_PULLIN_READ: begin
        read_word(`SEQ_W_PULLIN_CONFIG);
        step_next = S_PULLIN_LOAD;
      end

      S_PULLIN_LOAD: begin
        config_next = word;
        step_next   = S_PULLIN_APPLY;
      end

      S_PULLIN_APPLY: begin
        drop_lock(status_reg[`SEQ_STATUS_LOCK]);
        status_next[`SEQ_STATUS_INVERTED]   = 1'b0;
        status_next[`SEQ_STATUS_PILOT_SYNC] = 1'b0;
        status_next[`SEQ_STATUS_DATA_SYNC]  = 1'b0;
        set_state(`DGN_STATE_PULLIN);
        counts_next[31:16] = 16'd0;
        step_next = component_reg ? S_PULLIN_OP : S_PULLIN_RECORD;
      end

      S_PULLIN_OP: begin
        step_next = S_PULLIN_JOB;
        if (ctl_room) begin
          stream(
              `SEQ_STREAM_CTL_HEADER, ctl_header(
              slot, spacing, `DGN_LANE_OP_HALF_DUMP, current_generation, !pullin_empty, 2'd0, 16'd0
              ), S_PULLIN_JOB);
        end else begin
          positions_next[`SEQ_POS_HALF_PENDING] = 1'b1;
        end
      end

      S_PULLIN_JOB: begin
        step_next = S_PULLIN_RECORD;
        if (job_room) begin
          stream(`SEQ_STREAM_JOB_HEADER, job_header(
                 event_channel, `DGN_JOB_RESUME, current_generation, job_flags, 16'd0),
                 S_PULLIN_RECORD);
        end else begin
          positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
          positions_next[`SEQ_POS_JOB_TYPE] = `DGN_JOB_RESUME;
        end
      end

      S_PULLIN_RECORD: status_record(event_channel, S_PULLIN_EMPTY, 1'b1);

      S_PULLIN_EMPTY: begin
        step_next = S_WRITE_BACK;
        if (pullin_empty) begin
          set_state(`DGN_STATE_NH_SYNC);
          step_next = S_NH_INIT;
        end
      end

      // NH sync entry, progress and best energies cleared
      S_NH_INIT: begin
        write_pair(`SEQ_ROW_PROGRESS, 32'd0, 32'd0);
        step_next = S_NH_INIT_PILOT;
      end

      S_NH_INIT_PILOT: begin
        write_pair(`SEQ_ROW_PILOT_ENERGY, 32'd0, 32'd0);
        step_next = S_NH_INIT_DATA;
      end

      S_NH_INIT_DATA: begin
        write_pair(`SEQ_ROW_DATA_ENERGY, 32'd0, 32'd0);
        status_record(event_channel, S_WRITE_BACK, 1'b1);
      end

      S_DUMP_RESEND: begin
        case (positions_reg[`SEQ_POS_JOB_TYPE])
          `DGN_JOB_FLL:
          stream(`SEQ_STREAM_JOB_FLL, job_header(
                 event_channel, `DGN_JOB_FLL, current_generation, job_flags, dump_period - 16'd1),
                 S_DUMP);
          `DGN_JOB_TRACK, `DGN_JOB_COSTAS:
          stream(`SEQ_STREAM_JOB_SUMS, job_header(
                 event_channel,
                 positions_reg[`SEQ_POS_JOB_TYPE],
                 current_generation,
                 job_flags,
                 dump_period - 16'd1
                 ), S_DUMP);
          default:
          stream(
              `SEQ_STREAM_JOB_HEADER, job_header(
              event_channel, positions_reg[`SEQ_POS_JOB_TYPE], current_generation, job_flags, 16'd0
              ), S_DUMP);
        endcase
      end

      // end of a skipped period
      S_DUMP_CHANGE: begin
        read_word(`SEQ_W_CHANGE);
        step_next = S_DUMP_ORDER;
      end

      // The row read holds the change frame in its high word and this dump's epoch, written
      // by S_DUMP_CHECK, in its low word, so the compare takes no new adder input. An epoch
      // at or after the change frame closes the last period begun by the change.
      S_DUMP_ORDER: begin
        add_a = row[31:0];
        add_b = word;
        add_subtract = 1'b1;
        if (!add_sum[31]) positions_next[`SEQ_POS_SKIP] = 1'b0;
        step_next = S_WRITE_BACK;
      end

      // a pending loop job sent once the loop processor has room, before the next dump
      S_RETRY: begin
        step_next = S_FINISH;
        if (positions_reg[`SEQ_POS_JOB_PENDING]) begin
          // an INIT job takes its rates from the latest rates, which the handoff set
          read_word(
              (positions_reg[`SEQ_POS_JOB_TYPE] == `DGN_JOB_INIT) ? `SEQ_W_LATEST_CARRIER :
                    `SEQ_W_JOB_PERIOD);
          step_next = S_RETRY_SEND;
        end
      end

      S_RETRY_SEND: begin
        positions_next[`SEQ_POS_JOB_PENDING] = 1'b0;
        case (positions_reg[`SEQ_POS_JOB_TYPE])
          `DGN_JOB_TRACK, `DGN_JOB_COSTAS:
          if (state == `DGN_STATE_REACQUIRE) begin
            stream(`SEQ_STREAM_JOB_ZERO, job_header(
                   event_channel,
                   `DGN_JOB_COAST,
                   current_generation,
                   {
                     `DGN_TRACK_CODE_ONLY, job_flags[2:0]
                   },
                   word[15:0]
                   ), S_WRITE_BACK);
          end else begin
            stream(`SEQ_STREAM_JOB_SUMS, job_header(
                   event_channel,
                   positions_reg[`SEQ_POS_JOB_TYPE],
                   current_generation,
                   job_flags,
                   word[15:0]
                   ), S_WRITE_BACK);
          end
          `DGN_JOB_FLL:
          stream(`SEQ_STREAM_JOB_FLL, job_header(
                 event_channel, `DGN_JOB_FLL, current_generation, job_flags, word[15:0]),
                 S_WRITE_BACK);
          `DGN_JOB_INIT: begin
            rate_carrier_next = row[31:0];
            rate_code_next = row[63:32];
            stream(`SEQ_STREAM_JOB_INIT, job_header(
                   event_channel, `DGN_JOB_INIT, current_generation, job_flags, 16'd0),
                   S_WRITE_BACK);
          end
          default:
          stream(
              `SEQ_STREAM_JOB_HEADER, job_header(
              event_channel, positions_reg[`SEQ_POS_JOB_TYPE], current_generation, job_flags, 16'd0
              ), S_WRITE_BACK);
        endcase
      end

      default: ;
    endcase
  end

  `include "dgn_seq_pack.vh"

endmodule
