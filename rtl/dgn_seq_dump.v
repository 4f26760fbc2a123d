`include "dgn_defs.vh"
`include "dgn_seq_context.vh"

// the three microsequence modules share one port list and one set of fields, so each
// leaves some of them unused
/* verilator lint_off UNUSEDSIGNAL */
module dgn_seq_dump #(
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
    input  wire [                  6:0] next_word,
    output reg  [                  3:0] sum_index
);
  /* verilator lint_on UNUSEDSIGNAL */


  `include "dgn_seq_steps.vh"
  `include "dgn_seq_fields.vh"

  // an NH sync dump keeps its best and second energies in the rate temporaries, because no
  // dump event uses the rates.
  wire [31:0] best_reg = rate_carrier_reg;
  wire [31:0] second_reg = rate_code_reg;

  task keep_energies;
    input [31:0] best;
    input [31:0] second;
    begin
      rate_carrier_next = best;
      rate_code_next = second;
    end
  endtask

  // secondary code bits past the longest code read as zero
  wire [31:0] code_padded = {{(32 - `DGN_SEC_W) {1'b0}}, code};

  // dump sum of this step
  always @(*) begin
    case (step_reg)
      S_HALF: begin
        case (index_reg)
          5'd12:   sum_index = `DGN_SUM_PPI;
          5'd13:   sum_index = `DGN_SUM_PPQ;
          5'd14:   sum_index = `DGN_SUM_DPI;
          5'd15:   sum_index = `DGN_SUM_DPQ;
          default: sum_index = index_reg[3:0];
        endcase
      end
      S_NH_SUMS: sum_index = index_reg[3:0];
      S_PULL_SWEEP, S_TRACK_SWEEP: sum_index = sum_before;
      S_TRACK_SYMBOL: sum_index = `DGN_SUM_DPI;
      default: sum_index = component_reg ? `DGN_SUM_DPI : `DGN_SUM_PPI;
    endcase
  end

  always @(*) begin
    `include "dgn_seq_hold.vh"

    case (step_reg)
      // dumps, pending work of the channel first
      S_DUMP: begin
        step_next = S_DUMP_CHECK;
        if (positions_reg[`SEQ_POS_STOP_PENDING]) begin
          if (ctl_room) begin
            positions_next[`SEQ_POS_STOP_PENDING] = 1'b0;
            stream(`SEQ_STREAM_CTL_HEADER, ctl_header(
                   slot, spacing, `DGN_LANE_OP_STOP, current_generation, 1'b0, 2'd0, 16'd0),
                   S_DUMP);
          end
        end else begin
          // work left by a fallback or mode change goes out whatever the dump's generation,
          // because the lane keeps the old generation until it takes that work
          if (positions_reg[`SEQ_POS_HALF_PENDING] && ctl_room) begin
            positions_next[`SEQ_POS_HALF_PENDING] = 1'b0;
            stream(`SEQ_STREAM_CTL_HEADER, ctl_header(
                   slot,
                   spacing,
                   `DGN_LANE_OP_HALF_DUMP,
                   current_generation,
                   state == `DGN_STATE_PULLIN,
                   2'd0,
                   16'd0
                   ), S_DUMP);
          end else if (positions_reg[`SEQ_POS_SPACING_PENDING] && ctl_room) begin
            positions_next[`SEQ_POS_SPACING_PENDING] = 1'b0;
            stream(`SEQ_STREAM_CTL_HEADER, ctl_header(
                   slot, spacing, `DGN_LANE_OP_SPACING, current_generation, 1'b0, 2'd0, 16'd0),
                   S_DUMP);
          end else if (positions_reg[`SEQ_POS_JOB_PENDING] && (state == `DGN_STATE_REACQUIRE) &&
                       (positions_reg[`SEQ_POS_JOB_TYPE] == `DGN_JOB_TRACK)) begin
            // a coast job still waiting gives way to the coast job of this dump
            positions_next[`SEQ_POS_JOB_PENDING] = 1'b0;
          end else if (positions_reg[`SEQ_POS_JOB_PENDING] &&
                       (positions_reg[`SEQ_POS_JOB_TYPE] != `DGN_JOB_INIT)) begin
            if (job_room) begin
              positions_next[`SEQ_POS_JOB_PENDING] = 1'b0;
              step_next = S_DUMP_RESEND;
            end else if ((positions_reg[`SEQ_POS_JOB_TYPE] != `DGN_JOB_RESUME) &&
                         (positions_reg[`SEQ_POS_JOB_TYPE] != `DGN_JOB_STOP) &&
                         (positions_reg[`SEQ_POS_MOVE] == `SEQ_MOVE_NONE)) begin
              positions_next[`SEQ_POS_JOB_PENDING] = 1'b0;
              status_next[`SEQ_STATUS_LATE] = 1'b1;
            end
          end else if ((event_generation == generation) && (state == `DGN_STATE_NH_SYNC) &&
                       (pilot_progress_reg[`SEQ_PROG_PENDING] ||
                        data_progress_reg[`SEQ_PROG_PENDING] || !flag_reg)) begin
            // the progress row is read once, then a pending index is sent
            if (!flag_reg) begin
              read_word(`SEQ_W_PROGRESS);
              step_next = S_DUMP_SECONDARY;
            end else if (ctl_room) begin
              component_next = !pilot_progress_reg[`SEQ_PROG_PENDING];
              if (pilot_progress_reg[`SEQ_PROG_PENDING]) begin
                pilot_progress_next[`SEQ_PROG_PENDING] = 1'b0;
              end else begin
                data_progress_next[`SEQ_PROG_PENDING] = 1'b0;
              end
              stream(`SEQ_STREAM_CTL_SECONDARY, ctl_header(
                     slot,
                     spacing,
                     `DGN_LANE_OP_SECONDARY,
                     current_generation,
                     1'b0,
                     pilot_progress_reg[`SEQ_PROG_PENDING] ? 2'b10 : 2'b01,
                     dump_period - 16'd1
                     ), S_DUMP_SAVE);
            end
          end
        end
      end

      S_DUMP_SECONDARY: begin
        flag_next = 1'b1;
        pilot_progress_next = row[31:0];
        data_progress_next = row[63:32];
        step_next = S_DUMP;
      end

      S_DUMP_SAVE: begin
        write_pair(`SEQ_ROW_PROGRESS, data_progress_reg, pilot_progress_reg);
        step_next = S_DUMP;
      end



      S_DUMP_CHECK: begin
        step_next  = S_WRITE_BACK;
        index_next = 5'd0;

        // epoch of the latest full dump
        if (!dump_half) begin
          positions_next[`SEQ_POS_HALF_SEEN] = 1'b0;
          positions_next[`SEQ_POS_EPOCH_SEEN] = 1'b1;
          write_word(`SEQ_W_EPOCH, {dump_period, dump_position});
        end

        // dumps of a skipped period are dropped whatever their generation, and a full one
        // goes on to compare its epoch with the change frame
        if (positions_reg[`SEQ_POS_SKIP]) begin
          if (!dump_half) step_next = S_DUMP_EPOCH;
        end else if ((event_generation == generation) && running &&
            ((positions_reg[`SEQ_POS_MOVE] == `SEQ_MOVE_NONE) || dump_half)) begin
          // the lane stops its half dumps only when the result of the last pull-in job
          // reaches it, so a half dump taken while that move is noted, or in NH sync, is kept
          // and added to the full dump of its period
          if (dump_half) begin
            if ((state == `DGN_STATE_PULLIN) || (state == `DGN_STATE_NH_SYNC)) step_next = S_HALF;
          end else begin
            case (state)
              `DGN_STATE_PULLIN: begin
                if (positions_reg[`SEQ_POS_HALF_SEEN]) step_next = S_PULL_SWEEP;
              end
              `DGN_STATE_NH_SYNC: begin
                step_next = positions_reg[`SEQ_POS_HALF_SEEN] ? S_PULL_SWEEP : S_NH_SUMS;
              end
              `DGN_STATE_TRACK: step_next = S_TRACK;
              default: step_next = S_REACQ;
            endcase
          end
        end
      end

      // the epoch reaches the memory a clock after its write, so its row is read a step later
      S_DUMP_EPOCH: step_next = S_DUMP_CHANGE;

      // first half of a period, the prompts kept apart
      S_HALF: begin
        index_next = index_reg + 5'd1;
        if (index_reg < 5'd12) write_word(`SEQ_W_SUMS + {2'd0, index_reg}, dump_sum);
        else write_word(`SEQ_W_HALF + {2'd0, index_reg} - 7'd12, dump_sum);
        if (index_reg == 5'd15) begin
          positions_next[`SEQ_POS_HALF_SEEN] = 1'b1;
          step_next = S_WRITE_BACK;
        end
      end

      // second half added to the first
      S_PULL_SWEEP: begin
        index_next = index_reg + 5'd1;
        if ((index_reg < 5'd12) && !index_reg[0]) read_word(`SEQ_W_SUMS + {2'd0, index_reg});
        if (index_reg != 5'd0) begin
          add_a = word_before;
          add_b = dump_sum;
          write_word(`SEQ_W_SUMS + {2'd0, index_reg} - 7'd1, add_sum[31:0]);
        end
        if (index_reg == 5'd12) begin
          if (state == `DGN_STATE_NH_SYNC) begin
            step_next = S_NH_JOB;
          end else begin
            read_word(`SEQ_W_PULLIN_CONFIG);
            step_next = S_PULL_CONFIG;
          end
        end
      end

      S_PULL_CONFIG: begin
        config_next = word;
        step_next   = S_PULL_JOB;
      end

      S_PULL_JOB: begin
        counts_next[31:16] = pullin_count + 16'd1;
        if (pullin_count + 16'd1 >= {7'd0, pullin_total}) begin
          positions_next[`SEQ_POS_MOVE] = `SEQ_MOVE_NH_SYNC;
        end
        step_next = S_WRITE_BACK;
        if (!job_room) begin
          if (!positions_reg[`SEQ_POS_JOB_PENDING]) begin
            positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
            write_word(`SEQ_W_JOB_PERIOD, {16'd0, dump_period});
            positions_next[`SEQ_POS_JOB_TYPE] = (pullin_count < {8'd0, fll_periods}) ?
              `DGN_JOB_FLL : `DGN_JOB_COSTAS;
          end
        end else if (pullin_count < {8'd0, fll_periods}) begin
          stream(`SEQ_STREAM_JOB_FLL, job_header(
                 event_channel, `DGN_JOB_FLL, current_generation, job_flags, dump_period),
                 S_WRITE_BACK);
        end else begin
          stream(`SEQ_STREAM_JOB_SUMS, job_header(
                 event_channel, `DGN_JOB_COSTAS, current_generation, job_flags, dump_period),
                 S_WRITE_BACK);
        end
      end

      // NH sync: full-period sums for the Costas job, then both searches
      S_NH_SUMS: begin
        index_next = index_reg + 5'd1;
        add_b = dump_sum;
        add_subtract = inverted;
        write_word(`SEQ_W_SUMS + {2'd0, index_reg}, add_sum[31:0]);
        if (index_reg == 5'd11) step_next = S_NH_JOB;
      end

      S_NH_JOB: begin
        step_next = S_NH_CONFIG;
        if (job_room) begin
          stream(`SEQ_STREAM_JOB_SUMS, job_header(
                 event_channel, `DGN_JOB_COSTAS, current_generation, job_flags, dump_period),
                 S_NH_CONFIG);
        end else begin
          if (!positions_reg[`SEQ_POS_JOB_PENDING]) begin
            positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
            write_word(`SEQ_W_JOB_PERIOD, {16'd0, dump_period});
            positions_next[`SEQ_POS_JOB_TYPE] = `DGN_JOB_COSTAS;
          end
        end
      end

      S_NH_CONFIG: begin
        read_word(`SEQ_W_SYNC_CONFIG);
        step_next = S_NH_PULLIN;
      end

      S_NH_PULLIN: begin
        sync_next = row[31:0];
        read_word(`SEQ_W_PULLIN_CONFIG);
        step_next = S_NH_PROGRESS;
      end

      S_NH_PROGRESS: begin
        config_next = word;
        read_word(`SEQ_W_PROGRESS);
        step_next = S_NH_TAKEN;
      end

      S_NH_TAKEN: begin
        pilot_progress_next = row[31:0];
        data_progress_next  = row[63:32];
        if (row[`SEQ_PROG_ACCEPTED]) pilot_progress_next[`SEQ_PROG_TAKEN] = 1'b1;
        if (row[32+`SEQ_PROG_ACCEPTED]) data_progress_next[`SEQ_PROG_TAKEN] = 1'b1;
        component_next = 1'b0;
        step_next = S_NH_COMPONENT;
      end

      S_NH_COMPONENT: begin
        if (progress[`SEQ_PROG_ACCEPTED]) begin
          step_next = S_NH_SKIP;
        end else begin
          read_word(component_reg ? `SEQ_W_ENERGIES + 7'd2 : `SEQ_W_ENERGIES);
          step_next = S_NH_BEST;
        end
      end

      S_NH_BEST: begin
        keep_energies(row[31:0], row[63:32]);
        phase_next  = progress[`SEQ_PROG_PHASE];
        index_next  = 5'd0;
        step_next   = S_NH_SWEEP;
      end

      // one hypothesis a clock: read row j, add and write row j - 1
      S_NH_SWEEP: begin
        index_next = index_reg + 5'd1;
        if (index_reg < code_length) begin
          read_enable = 1'b1;
          read_row = hypothesis_first + {1'b0, index_reg};
          sweep_write_next = 1'b1;
          sweep_row_next = index_reg;
          sweep_close_next = sweep_index == code_length - 5'd1;
          // a data try keeps the inversion it began with, because a pilot verdict inside the
          // try would otherwise mix plain and negated sums in its windows. The pilot search
          // ends at that verdict, so it never runs inverted.
          sweep_chip_next = code_padded[sweep_index] ^
              (component_reg && progress[`SEQ_PROG_TRY_INVERTED]);
        end
        if (sweep_write_reg) begin
          add_a = row[31:0];
          add_b = prompt;
          add_subtract = sweep_chip_reg;
          write_enable = 1'b1;
          write_row = hypothesis_first + {1'b0, sweep_row_reg};
          write_data = {32'd0, add_sum[31:0]};
          write_mask = {32'd0, 32'hFFFF_FFFF};
          if (sweep_close_reg) begin
            write_data = 64'd0;
            if (progress[`SEQ_PROG_LAPS] == 9'd0) write_mask = {64{1'b1}};
            close_sum_next   = add_sum[31:0];
            close_index_next = sweep_row_reg;
          end
        end
        if (index_reg == code_length) step_next = S_NH_CLOSE;
      end

      S_NH_CLOSE: begin
        step_next = S_NH_ADVANCE;
        if (progress[`SEQ_PROG_LAPS] != 9'd0) begin
          multiply_start = 1'b1;
          multiply_b = close_magnitude;
          step_next = S_NH_SQUARE;
        end
      end

      S_NH_SQUARE: begin
        multiply_a = {16'd0, close_magnitude};
        if (!multiply_busy) begin
          read_enable = 1'b1;
          read_row = hypothesis_first + {1'b0, close_index_reg};
          step_next = S_NH_ENERGY;
        end
      end

      // energy of the closed window, then the running best and second
      S_NH_ENERGY: begin
        add_a = row[63:32];
        add_b = product[31:0];
        write_enable = 1'b1;
        write_row = hypothesis_first + {1'b0, close_index_reg};
        write_data = {energy, 32'd0};
        write_mask = {32'hFFFF_FFFF, 32'd0};
        step_next = S_NH_ADVANCE;
        if (close_index_reg == progress[`SEQ_PROG_BEST]) begin
          keep_energies(energy, second_reg);
          if (!component_reg) set_negative(1'b0, close_sum_reg[31]);
        end else if ((energy > best_reg) ||
                     ((energy == best_reg) && (close_index_reg < progress[`SEQ_PROG_BEST]))) begin
          keep_energies(energy, best_reg);
          set_best(component_reg, close_index_reg);
          if (!component_reg) set_negative(1'b0, close_sum_reg[31]);
        end else if (energy > second_reg) begin
          keep_energies(best_reg, energy);
        end
      end

      S_NH_ADVANCE: begin
        set_phase(component_reg, phase_wrapped);
        step_next = S_NH_NEXT;
        if (phase_wrapped == 5'd0) begin
          set_laps(component_reg, progress[`SEQ_PROG_LAPS] + 9'd1);
          if (progress[`SEQ_PROG_LAPS] + 9'd1 == {1'b0, windows} + 9'd1) begin
            read_word(`SEQ_W_SYNC_THRESHOLD);
            step_next = S_NH_DECIDE;
          end
        end
      end

      S_NH_DECIDE: begin
        multiply_start = 1'b1;
        multiply_b = {8'd0, margin};
        add_a = best_reg;
        add_b = word;
        add_subtract = 1'b1;
        flag_next = add_sum[32];
        step_next = S_NH_MARGIN;
      end

      S_NH_MARGIN: begin
        multiply_a = second_reg;
        if (!multiply_busy) step_next = S_NH_VERDICT;
      end

      S_NH_VERDICT: begin
        step_next = S_NH_NEXT;
        flag_next = 1'b0;
        if (flag_reg && ({12'd0, best_reg, 4'd0} >= product)) begin
          set_accepted(component_reg, best_index_next_epoch);
          if (component_reg) begin
            status_next[`SEQ_STATUS_DATA_SYNC] = 1'b1;
          end else begin
            status_next[`SEQ_STATUS_PILOT_SYNC] = 1'b1;
            status_next[`SEQ_STATUS_INVERTED]   = progress[`SEQ_PROG_NEGATIVE];
          end
          if (ctl_room) begin
            stream(`SEQ_STREAM_CTL_SECONDARY, ctl_header(
                   slot,
                   spacing,
                   `DGN_LANE_OP_SECONDARY,
                   current_generation,
                   1'b0,
                   component_reg ? 2'b01 : 2'b10,
                   dump_period
                   ), S_NH_NEXT);
          end else begin
            set_pending(component_reg);
          end
        end else begin
          restart_component(component_reg, progress[`SEQ_PROG_TRIES]);
          if (component_reg) data_progress_next[`SEQ_PROG_TRY_INVERTED] = inverted;
          keep_energies(32'd0, 32'd0);
          if ((tries_limit != 4'd0) && (progress[`SEQ_PROG_TRIES] + 4'd1 >= tries_limit)) begin
            positions_next[`SEQ_POS_MOVE] = `SEQ_MOVE_FALLBACK;
            component_next = 1'b1;
          end
        end
      end

      S_NH_NEXT: begin
        write_pair(component_reg ? `SEQ_ROW_DATA_ENERGY : `SEQ_ROW_PILOT_ENERGY, second_reg,
                   best_reg);
        step_next = S_NH_SKIP;
      end

      S_NH_SKIP: begin
        if (component_reg || (positions_reg[`SEQ_POS_MOVE] == `SEQ_MOVE_FALLBACK)) begin
          step_next = S_NH_END;
        end else begin
          component_next = 1'b1;
          step_next = S_NH_COMPONENT;
        end
      end

      S_NH_END: begin
        write_pair(`SEQ_ROW_PROGRESS, data_progress_reg, pilot_progress_reg);
        if (pilot_progress_reg[`SEQ_PROG_TAKEN] && data_progress_reg[`SEQ_PROG_TAKEN]) begin
          positions_next[`SEQ_POS_MOVE] = `SEQ_MOVE_TRACK;
        end
        step_next = S_WRITE_BACK;
      end

      // Track: soft symbol, then the coherent sums of the interval
      S_TRACK: begin
        read_word(`SEQ_W_SYMBOL);
        step_next = S_TRACK_SYMBOL;
      end

      S_TRACK_SYMBOL: begin
        add_a = (data_index == 5'd0) ? 32'd0 : word;
        add_b = dump_sum;
        add_subtract = dump_data_chip ^ inverted;
        step_next = S_TRACK_ALIGN;
        if ((data_index == 5'd0) || (positions_reg[`SEQ_POS_SYMBOL_OPEN] &&
                                     (data_index == positions_reg[`SEQ_POS_SYMBOL_NEXT]))) begin
          write_word(`SEQ_W_SYMBOL, add_sum[31:0]);
          positions_next[`SEQ_POS_SYMBOL_OPEN] = 1'b1;
          positions_next[`SEQ_POS_SYMBOL_NEXT] = data_index + 5'd1;
          if (data_index + 5'd1 == sec_data_length) begin
            positions_next[`SEQ_POS_SYMBOL_OPEN] = 1'b0;
            if (active_reg[`DGN_CONFIG_SYMBOLS]) begin
              counts_next[31:16] = counts_reg[31:16] + 16'd1;
              stream(`SEQ_STREAM_REC_SYMBOL, record_header(
                     event_channel, `DGN_RECORD_SYMBOL, `DGN_LENGTH_SYMBOL), S_TRACK_ALIGN);
            end
          end
        end else begin
          positions_next[`SEQ_POS_SYMBOL_OPEN] = 1'b0;
        end
      end

      S_TRACK_ALIGN: begin
        index_next = 5'd0;
        step_next  = S_TRACK_SWEEP;
        if (!positions_reg[`SEQ_POS_ALIGNED]) begin
          if (data_aligned) begin
            positions_next[`SEQ_POS_ALIGNED] = 1'b1;
            positions_next[`SEQ_POS_COUNT]   = 7'd1;
          end else begin
            step_next = S_WRITE_BACK;
          end
        end else begin
          positions_next[`SEQ_POS_COUNT] = positions_reg[`SEQ_POS_COUNT] + 7'd1;
        end
      end

      S_TRACK_SWEEP: begin
        index_next = index_reg + 5'd1;
        if ((index_reg < 5'd12) && !index_reg[0]) read_word(`SEQ_W_SUMS + {2'd0, index_reg});
        if (index_reg != 5'd0) begin
          add_b = dump_sum;
          if (index_reg <= 5'd6) begin
            add_a = (positions_reg[`SEQ_POS_COUNT] == 7'd1) ? 32'd0 : word_before;
            add_subtract = dump_pilot_chip ^ inverted;
            write_word(`SEQ_W_SUMS + {2'd0, index_reg} - 7'd1, add_sum[31:0]);
          end else if (positions_reg[`SEQ_POS_COUNT] > interval - data_periods) begin
            add_a = (positions_reg[`SEQ_POS_COUNT] == interval - data_periods + 7'd1) ? 32'd0 :
                word_before;
            add_subtract = dump_data_chip ^ inverted;
            write_word(`SEQ_W_SUMS + {2'd0, index_reg} - 7'd1, add_sum[31:0]);
          end
        end
        if (index_reg == 5'd12) step_next = S_TRACK_END;
      end

      S_TRACK_END: begin
        step_next = S_WRITE_BACK;
        if (positions_reg[`SEQ_POS_COUNT] == interval) begin
          positions_next[`SEQ_POS_COUNT] = 7'd0;
          step_next = S_TRACK_JOB;
          if (active_reg[`DGN_CONFIG_RECORDS]) begin
            stream(`SEQ_STREAM_REC_CORR, record_header(
                   event_channel, `DGN_RECORD_CORRELATION, `DGN_LENGTH_CORRELATION), S_TRACK_JOB);
          end
        end
      end

      S_TRACK_JOB: begin
        step_next = S_WRITE_BACK;
        if (active_reg[`DGN_CONFIG_LOOP]) begin
          if (job_room) begin
            stream(`SEQ_STREAM_JOB_SUMS, job_header(
                   event_channel, `DGN_JOB_TRACK, current_generation, job_flags, dump_period),
                   S_WRITE_BACK);
          end else begin
            if (!positions_reg[`SEQ_POS_JOB_PENDING]) begin
              positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
              write_word(`SEQ_W_JOB_PERIOD, {16'd0, dump_period});
              positions_next[`SEQ_POS_JOB_TYPE] = `DGN_JOB_TRACK;
            end
          end
        end
      end

      // Reacquire: the request once, and a coast job every period
      S_REACQ: begin
        step_next = S_REACQ_JOB;
        if (!positions_reg[`SEQ_POS_REQUESTED] && reacq_room) begin
          positions_next[`SEQ_POS_REQUESTED] = 1'b1;
          stream(`SEQ_STREAM_REACQ, {
                 dump_period, 3'd0, dump_pilot_index, current_generation, event_channel},
                 S_REACQ_JOB);
        end
      end

      S_REACQ_JOB: begin
        step_next = S_WRITE_BACK;
        if (job_room) begin
          stream(`SEQ_STREAM_JOB_ZERO, job_header(
                 event_channel,
                 `DGN_JOB_COAST,
                 current_generation,
                 {
                   `DGN_TRACK_CODE_ONLY, job_flags[2:0]
                 },
                 dump_period
                 ), S_WRITE_BACK);
        end else if (!positions_reg[`SEQ_POS_JOB_PENDING]) begin
          positions_next[`SEQ_POS_JOB_PENDING] = 1'b1;
          positions_next[`SEQ_POS_JOB_TYPE] = `DGN_JOB_TRACK;
          write_word(`SEQ_W_JOB_PERIOD, {16'd0, dump_period});
        end
      end

      default: ;
    endcase
  end

  `include "dgn_seq_pack.vh"

endmodule
