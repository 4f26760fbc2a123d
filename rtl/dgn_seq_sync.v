`include "dgn_defs.vh"

module dgn_seq_sync #(
    parameter CHANNELS = `DGN_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input  wire                         s_start_valid,
    output wire                         s_start_done,
    input  wire [   `DGN_CHANNEL_W-1:0] s_start_channel,
    input  wire                         s_start_pullin,
    input  wire [       `DGN_SUM_W-1:0] s_start_pilot,
    input  wire [       `DGN_SUM_W-1:0] s_start_data,
    input  wire [`DGN_PERIOD_LOW_W-1:0] s_start_period,
    output wire [  `DGN_JOB_TYPE_W-1:0] done_type,
    output wire [                  1:0] done_transition,

    input wire [       `DGN_SEC_W-1:0] sec_data,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    input wire [       `DGN_SEC_W-1:0] sec_pilot,
    input wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,

    output wire                        m_ram_request,
    output wire [`DGN_CHANNEL_W+5-1:0] m_ram_row,
    input  wire                        m_ram_grant,
    input  wire [     `DGN_DATA_W-1:0] ram_rdata,

    input wire                      s_clear_valid,
    input wire [`DGN_CHANNEL_W-1:0] s_clear_channel,

    output wire                          m_op_valid,
    input  wire                          m_op_ready,
    output wire [    `DGN_CHANNEL_W-1:0] m_op_channel,
    output wire [                   1:0] m_op_mask,
    output wire [2*`DGN_SEC_INDEX_W-1:0] m_op_indices,
    output wire [ `DGN_PERIOD_LOW_W-1:0] m_op_period,

    output wire                      flag_valid,
    output wire [`DGN_CHANNEL_W-1:0] flag_channel,
    output wire                      flag_pilot,
    output wire                      flag_data,
    output wire                      flag_inverted
);

  // transitions handed back with the loop job
  localparam [1:0] MOVE_NONE = 2'd0;
  localparam [1:0] MOVE_NH_SYNC = 2'd1;
  localparam [1:0] MOVE_TRACK = 2'd2;
  localparam [1:0] MOVE_FALLBACK = 2'd3;

  // staging rows read per dump
  localparam [6:0] PULLIN_OFFSET = `DGN_CH_PULLIN_CONFIG;
  localparam [6:0] SYNC_OFFSET = `DGN_CH_SYNC_CONFIG;
  localparam [6:0] THRESHOLD_OFFSET = `DGN_CH_SYNC_THRESHOLD;
  localparam [4:0] WORD_PULLIN = {1'b0, PULLIN_OFFSET[5:2]};
  localparam [4:0] WORD_SYNC = {1'b0, SYNC_OFFSET[5:2]};
  localparam [4:0] WORD_THRESHOLD = {1'b0, THRESHOLD_OFFSET[5:2]};

  // hypothesis memory: per channel and component, rows 0 to 19 hold the hypotheses
  // ({energy, last window negative, sum}) and row 31 the component's progress
  localparam ADDR_W = `DGN_CHANNEL_W + 6;
  localparam [4:0] STATE_ROW = 5'd31;
  localparam SUM_W = 30;
  localparam [31:0] ENERGY_MAX = 32'hFFFF_FFFF;

  localparam [3:0] E_IDLE = 4'd0;
  localparam [3:0] E_CONFIG = 4'd1;
  localparam [3:0] E_CONFIG_WAIT = 4'd2;
  localparam [3:0] E_STATE_READ = 4'd3;
  localparam [3:0] E_STATE_WAIT = 4'd4;
  localparam [3:0] E_PULLIN = 4'd5;
  localparam [3:0] E_SWEEP = 4'd6;
  localparam [3:0] E_DRAIN = 4'd7;
  localparam [3:0] E_MARGIN = 4'd8;
  localparam [3:0] E_DECIDE = 4'd9;
  localparam [3:0] E_STATE_WRITE = 4'd10;
  localparam [3:0] E_OP = 4'd11;
  localparam [3:0] E_DONE = 4'd12;

  // clocks from the last read to the last ranking
  localparam [2:0] DRAIN_CLOCKS = 3'd4;

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // dump being handled
  reg [`DGN_CHANNEL_W-1:0] channel_reg;
  reg pullin_reg;
  reg [`DGN_SUM_W-1:0] pilot_reg;
  reg [`DGN_SUM_W-1:0] data_reg;
  reg [`DGN_PERIOD_LOW_W-1:0] period_reg;
  reg cancelled_reg;

  // configuration read for the dump
  reg [1:0] config_step_reg;
  reg config_capture_reg;
  reg [1:0] config_word_reg;
  reg [7:0] fll_periods_reg;
  reg [7:0] costas_periods_reg;
  reg [3:0] tries_limit_reg;
  reg [7:0] windows_reg;
  reg [7:0] margin_reg;
  reg [3:0] shift_reg;
  reg [31:0] threshold_reg;

  // per-channel progress rows written since the channel was last cleared
  reg [CHANNELS-1:0] pullin_valid_reg;
  reg [CHANNELS-1:0] sync_valid_reg;

  // component under work: 1 pilot, 0 data
  reg component_reg;
  reg [4:0] position_reg;  // k modulo the length
  reg [8:0] window_reg;  // whole lengths since the try began
  reg [3:0] tries_reg;
  reg accepted_reg;
  reg taken_reg;
  reg [8:0] count_reg;  // pull-in periods so far

  reg [`DGN_JOB_TYPE_W-1:0] type_reg;
  reg [1:0] move_reg;
  reg pilot_done_reg;
  reg data_done_reg;
  reg [1:0] mask_reg;
  reg [`DGN_SEC_INDEX_W-1:0] pilot_index_reg;
  reg [`DGN_SEC_INDEX_W-1:0] data_index_reg;
  reg negative_reg;
  reg flag_valid_reg;
  reg flag_pilot_reg;
  reg flag_data_reg;

  // decision
  reg [31:0] best_energy_reg;
  reg [31:0] second_energy_reg;
  reg [4:0] best_index_reg;
  reg best_negative_reg;
  reg [39:0] margin_product_reg;
  reg [3:0] margin_step_reg;

  // padded to 32 entries so that no index reads past the code
  wire [31:0] code = {{(32 - `DGN_SEC_W) {1'b0}}, component_reg ? sec_pilot : sec_data};
  wire [4:0] length = component_reg ? sec_pilot_length : sec_data_length;
  wire [4:0] length_last = length - 1'b1;
  wire [`DGN_SUM_W-1:0] prompt = component_reg ? pilot_reg : data_reg;
  wire channel_cleared = s_clear_valid && (s_clear_channel == channel_reg);
  wire fresh_try = (position_reg == 5'd0) && (window_reg == 9'd0);
  wire deciding = (position_reg == length_last) && (window_reg == {1'b0, windows_reg});

  // sweep issue
  reg [4:0] issue_j_reg;
  reg [4:0] issue_index_reg;
  reg issue_reg;
  wire sweep_issue = (state_reg == E_SWEEP);
  wire sweep_last = issue_j_reg == length_last;
  reg [2:0] drain_reg;

  // hypothesis memory
  wire ram_rd_en;
  wire [ADDR_W-1:0] ram_rd_addr;
  wire [63:0] ram_rd_data;
  wire ram_wr_en;
  wire [ADDR_W-1:0] ram_wr_addr;
  wire [63:0] ram_wr_data;

  // c: window shift and clamp
  reg c_valid_reg;
  reg [4:0] c_j_reg;
  reg c_close_reg;
  reg c_flag_reg;
  reg [SUM_W-1:0] c_sum_reg;
  reg [31:0] c_energy_reg;
  // d: square
  reg d_valid_reg;
  reg [4:0] d_j_reg;
  reg d_close_reg;
  reg d_flag_reg;
  reg [SUM_W-1:0] d_sum_reg;
  reg [31:0] d_energy_reg;
  reg signed [15:0] d_window_reg;
  // e: energy and write
  reg e_valid_reg;
  reg [4:0] e_j_reg;
  reg e_close_reg;
  reg e_flag_reg;
  reg [SUM_W-1:0] e_sum_reg;
  reg [31:0] e_energy_reg;
  reg [31:0] e_square_reg;
  // f: ranking
  reg f_valid_reg;
  reg [4:0] f_j_reg;
  reg f_flag_reg;
  reg [31:0] f_energy_reg;

  // progress row: [31:24] windows, [19:11] pull-in count, [10:7] tries, [6] accepted,
  // [5] taken, [4:0] position
  wire [7:0] read_windows = ram_rd_data[31:24];
  wire [19:0] read_state = ram_rd_data[19:0];

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      E_IDLE: if (s_start_valid) state_next = E_CONFIG;
      E_CONFIG:
      if (m_ram_grant && (config_step_reg == (pullin_reg ? 2'd0 : 2'd2)))
        state_next = E_CONFIG_WAIT;
      E_CONFIG_WAIT: state_next = E_STATE_READ;
      E_STATE_READ: state_next = E_STATE_WAIT;
      E_STATE_WAIT: state_next = pullin_reg ? E_PULLIN : E_SWEEP;
      E_PULLIN: state_next = E_DONE;
      E_SWEEP: begin
        if (accepted_reg || sweep_last) state_next = E_DRAIN;
      end
      E_DRAIN:
      if (drain_reg == 3'd0) state_next = (!accepted_reg && deciding) ? E_MARGIN : E_DECIDE;
      E_MARGIN: if (margin_step_reg == 4'd8) state_next = E_DECIDE;
      E_DECIDE: state_next = E_STATE_WRITE;
      E_STATE_WRITE: begin
        if (component_reg && (move_reg != MOVE_FALLBACK)) state_next = E_STATE_READ;
        else state_next = E_OP;
      end
      E_OP: if (!m_op_valid || m_op_ready) state_next = E_DONE;
      E_DONE: state_next = E_IDLE;
      default: state_next = E_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= E_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // configuration reads through the staging memory
  assign m_ram_request = state_reg == E_CONFIG;
  assign m_ram_row = {
    channel_reg,
    (config_step_reg == 2'd0) ? WORD_PULLIN : (config_step_reg == 2'd1) ? WORD_SYNC : WORD_THRESHOLD
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      config_capture_reg <= 1'b0;
    end else begin
      config_capture_reg <= m_ram_request && m_ram_grant;
    end
  end

  always @(posedge clk) begin
    if (state_reg == E_IDLE) config_step_reg <= 2'd0;
    else if (m_ram_request && m_ram_grant) config_step_reg <= config_step_reg + 1'b1;
    config_word_reg <= config_step_reg;
    if (config_capture_reg) begin
      case (config_word_reg)
        2'd0: begin
          fll_periods_reg <= ram_rdata[7:0];
          costas_periods_reg <= ram_rdata[15:8];
          tries_limit_reg <= ram_rdata[23:20];
        end
        2'd1: begin
          windows_reg <= ram_rdata[7:0];
          margin_reg  <= ram_rdata[15:8];
          shift_reg   <= ram_rdata[19:16];
        end
        default: threshold_reg <= ram_rdata;
      endcase
    end
  end

  // dump capture
  always @(posedge clk) begin
    if (state_reg == E_IDLE && s_start_valid) begin
      channel_reg <= s_start_channel;
      pullin_reg  <= s_start_pullin;
      pilot_reg   <= s_start_pilot;
      data_reg    <= s_start_data;
      period_reg  <= s_start_period;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cancelled_reg <= 1'b0;
    end else if (state_reg == E_IDLE) begin
      cancelled_reg <= s_clear_valid && (s_clear_channel == s_start_channel);
    end else if (channel_cleared) begin
      cancelled_reg <= 1'b1;
    end
  end

  // progress of the component
  wire pullin_known = pullin_valid_reg[channel_reg];
  wire sync_known = sync_valid_reg[channel_reg];
  wire [8:0] count_plus = count_reg + 1'b1;
  wire [8:0] pullin_total = {1'b0, fll_periods_reg} + {1'b0, costas_periods_reg};
  wire [4:0] position_plus = position_reg + 1'b1;
  wire [4:0] accepted_index = (best_index_reg == length_last) ? 5'd0 : best_index_reg + 1'b1;
  wire [35:0] best_scaled = {best_energy_reg, 4'd0};
  wire accept = (best_energy_reg >= threshold_reg) && ({4'd0, best_scaled} >= margin_product_reg);
  wire [3:0] tries_plus = tries_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      pullin_valid_reg <= {CHANNELS{1'b0}};
      sync_valid_reg   <= {CHANNELS{1'b0}};
    end else begin
      if ((state_reg == E_PULLIN) && !cancelled_reg && !channel_cleared) begin
        pullin_valid_reg[channel_reg] <= 1'b1;
      end
      if ((state_reg == E_DONE) && !pullin_reg && !cancelled_reg && !channel_cleared) begin
        sync_valid_reg[channel_reg] <= 1'b1;
      end
      if (s_clear_valid) begin
        pullin_valid_reg[s_clear_channel] <= 1'b0;
        sync_valid_reg[s_clear_channel]   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      E_IDLE: begin
        component_reg <= 1'b1;
        type_reg <= `DGN_JOB_COSTAS;
        move_reg <= MOVE_NONE;
        pilot_done_reg <= 1'b0;
        data_done_reg <= 1'b0;
        mask_reg <= 2'b00;
        negative_reg <= 1'b0;
      end

      E_STATE_WAIT: begin
        if (pullin_reg ? pullin_known : sync_known) begin
          count_reg <= read_state[19:11];
          tries_reg <= read_state[10:7];
          accepted_reg <= read_state[6];
          taken_reg <= read_state[5];
          window_reg <= {1'b0, read_windows};
          position_reg <= read_state[4:0];
        end else begin
          count_reg <= 9'd0;
          tries_reg <= 4'd0;
          accepted_reg <= 1'b0;
          taken_reg <= 1'b0;
          window_reg <= 9'd0;
          position_reg <= 5'd0;
        end
      end

      E_PULLIN: begin
        count_reg <= count_plus;
        type_reg  <= (count_reg < {1'b0, fll_periods_reg}) ? `DGN_JOB_FLL : `DGN_JOB_COSTAS;
        if (count_plus >= pullin_total) move_reg <= MOVE_NH_SYNC;
      end

      E_DECIDE: begin
        if (accepted_reg) begin
          taken_reg <= 1'b1;
        end else begin
          if (position_plus == length) begin
            position_reg <= 5'd0;
            window_reg   <= window_reg + 1'b1;
          end else begin
            position_reg <= position_plus;
          end
          if (deciding) begin
            if (accept) begin
              accepted_reg <= 1'b1;
              mask_reg[component_reg] <= 1'b1;
              if (component_reg) begin
                pilot_index_reg <= accepted_index;
                negative_reg <= best_negative_reg;
              end else begin
                data_index_reg <= accepted_index;
              end
            end else begin
              tries_reg <= tries_plus;
              position_reg <= 5'd0;
              window_reg <= 9'd0;
              if ((tries_limit_reg != 4'd0) && (tries_plus >= tries_limit_reg)) begin
                move_reg <= MOVE_FALLBACK;
              end
            end
          end
        end
      end

      E_STATE_WRITE: begin
        if (component_reg) pilot_done_reg <= accepted_reg && taken_reg;
        else data_done_reg <= accepted_reg && taken_reg;
        component_reg <= 1'b0;
      end

      E_OP: begin
        if ((move_reg != MOVE_FALLBACK) && pilot_done_reg && data_done_reg) move_reg <= MOVE_TRACK;
      end

      default: ;
    endcase
  end

  // sweep over the hypotheses, one per clock
  always @(posedge clk) begin
    if (state_reg == E_STATE_WAIT) begin
      issue_j_reg <= 5'd0;
    end else if (sweep_issue) begin
      issue_j_reg <= issue_j_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (state_reg == E_STATE_WAIT) begin
      issue_index_reg <= (pullin_reg ? pullin_known : sync_known) ? read_state[4:0] : 5'd0;
    end else if (sweep_issue) begin
      issue_index_reg <= (issue_index_reg == length_last) ? 5'd0 : issue_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg   <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
      f_valid_reg <= 1'b0;
      drain_reg   <= 3'd0;
    end else begin
      issue_reg   <= sweep_issue && !accepted_reg;
      c_valid_reg <= issue_reg;
      d_valid_reg <= c_valid_reg;
      e_valid_reg <= d_valid_reg;
      f_valid_reg <= e_valid_reg;
      if (state_reg != E_DRAIN) drain_reg <= DRAIN_CLOCKS;
      else if (drain_reg != 3'd0) drain_reg <= drain_reg - 1'b1;
    end
  end

  // a: the hypothesis read in the clock before, its row arrives now
  reg [4:0] a_j_reg;
  reg a_close_reg;
  reg a_fresh_reg;
  reg [SUM_W-1:0] a_term_reg;

  // the prompt's sign and component are chosen at issue, so only the add follows the read
  wire [SUM_W-1:0] prompt_wide = {{(SUM_W - `DGN_SUM_W) {prompt[`DGN_SUM_W-1]}}, prompt};

  always @(posedge clk) begin
    a_j_reg <= issue_j_reg;
    a_close_reg <= issue_index_reg == length_last;
    a_fresh_reg <= fresh_try;
    a_term_reg <= code[issue_index_reg] ? -prompt_wide : prompt_wide;
  end

  wire [SUM_W-1:0] sum_old = a_fresh_reg ? {SUM_W{1'b0}} : ram_rd_data[SUM_W-1:0];
  wire [SUM_W-1:0] sum_new = sum_old + a_term_reg;

  always @(posedge clk) begin
    c_j_reg <= a_j_reg;
    c_close_reg <= a_close_reg;
    c_flag_reg <= a_close_reg ? sum_new[SUM_W-1] : ram_rd_data[31];
    c_sum_reg <= sum_new;
    c_energy_reg <= ram_rd_data[63:32];
  end

  // window value: shifted right, clamped to 16 bits
  wire signed [SUM_W-1:0] shifted = $signed(c_sum_reg) >>> shift_reg;
  wire window_high = (shifted[SUM_W-1:15] != {(SUM_W - 15) {1'b0}}) &&
      (shifted[SUM_W-1:15] != {(SUM_W - 15) {1'b1}});
  wire signed [15:0] window_clamped = window_high ? (shifted[SUM_W-1] ? 16'sh8000 : 16'sh7FFF) :
      shifted[15:0];

  always @(posedge clk) begin
    d_j_reg <= c_j_reg;
    d_close_reg <= c_close_reg;
    d_flag_reg <= c_flag_reg;
    d_sum_reg <= c_sum_reg;
    d_energy_reg <= c_energy_reg;
    d_window_reg <= window_clamped;
  end

  wire signed [31:0] square = d_window_reg * d_window_reg;

  always @(posedge clk) begin
    e_j_reg <= d_j_reg;
    e_close_reg <= d_close_reg;
    e_flag_reg <= d_flag_reg;
    e_sum_reg <= d_sum_reg;
    e_energy_reg <= d_energy_reg;
    e_square_reg <= square;
  end

  // the first close of a try only clears the sum
  wire first_close = window_reg == 9'd0;
  wire [32:0] energy_sum = {1'b0, e_energy_reg} + {1'b0, e_square_reg};
  wire [31:0] energy_next = !e_close_reg ? e_energy_reg : first_close ? 32'd0 :
      energy_sum[32] ? ENERGY_MAX : energy_sum[31:0];

  always @(posedge clk) begin
    f_j_reg <= e_j_reg;
    f_flag_reg <= e_flag_reg;
    f_energy_reg <= energy_next;
  end

  // ranking: the lowest index wins among equal energies
  always @(posedge clk) begin
    if (state_reg == E_STATE_WAIT) begin
      best_energy_reg <= 32'd0;
      second_energy_reg <= 32'd0;
      best_index_reg <= 5'd0;
      best_negative_reg <= 1'b0;
    end else if (f_valid_reg) begin
      if (f_energy_reg > best_energy_reg || f_j_reg == 5'd0) begin
        best_energy_reg <= f_energy_reg;
        best_index_reg <= f_j_reg;
        best_negative_reg <= f_flag_reg;
        second_energy_reg <= (f_j_reg == 5'd0) ? 32'd0 : best_energy_reg;
      end else if (f_energy_reg > second_energy_reg) begin
        second_energy_reg <= f_energy_reg;
      end
    end
  end

  // margin times the second energy, shift and add over eight clocks
  always @(posedge clk) begin
    if (state_reg != E_MARGIN) begin
      margin_step_reg <= 4'd0;
      margin_product_reg <= 40'd0;
    end else if (margin_step_reg != 4'd8) begin
      margin_step_reg <= margin_step_reg + 1'b1;
      margin_product_reg <= {margin_product_reg[38:0], 1'b0} +
          (margin_reg[3'd7-margin_step_reg[2:0]] ? {8'd0, second_energy_reg} : 40'd0);
    end
  end

  // memory ports
  wire [8:0] count_write = (state_reg == E_PULLIN) ? count_plus : count_reg;
  wire state_read = state_reg == E_STATE_READ;
  wire state_write = (state_reg == E_STATE_WRITE) || ((state_reg == E_PULLIN));

  assign ram_rd_en = state_read || (sweep_issue && !accepted_reg);
  assign ram_rd_addr = {channel_reg, component_reg, state_read ? STATE_ROW : issue_j_reg};
  assign ram_wr_en = (e_valid_reg || state_write) && !cancelled_reg && !channel_cleared;
  assign ram_wr_addr = {channel_reg, component_reg, state_write ? STATE_ROW : e_j_reg};
  assign ram_wr_data = state_write ?
      {32'd0, window_reg[7:0], 4'd0, count_write, tries_reg, accepted_reg, taken_reg,
       position_reg} :
      {energy_next, e_flag_reg, 1'b0, e_close_reg ? {SUM_W{1'b0}} : e_sum_reg};

  dgn_ram_1r1w #(
      .DEPTH (CHANNELS * 64),
      .WIDTH (64),
      .ADDR_W(ADDR_W)
  ) u_hypotheses (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask({64{1'b1}})
  );

  // flags and the lane operation of an accepted component
  always @(posedge clk) begin
    if (!rst_n) begin
      flag_valid_reg <= 1'b0;
    end else begin
      flag_valid_reg <= (state_reg == E_OP) && (state_next == E_DONE) && (mask_reg != 2'b00) &&
          !cancelled_reg && !channel_cleared;
    end
  end

  always @(posedge clk) begin
    flag_pilot_reg <= mask_reg[1];
    flag_data_reg  <= mask_reg[0];
  end

  assign m_op_valid = (state_reg == E_OP) && (mask_reg != 2'b00) && !cancelled_reg;
  assign m_op_channel = channel_reg;
  assign m_op_mask = mask_reg;
  assign m_op_indices = {pilot_index_reg, data_index_reg};
  assign m_op_period = period_reg;

  assign flag_valid = flag_valid_reg;
  assign flag_channel = channel_reg;
  assign flag_pilot = flag_pilot_reg;
  assign flag_data = flag_data_reg;
  assign flag_inverted = negative_reg;

  assign s_start_done = state_reg == E_DONE;
  assign done_type = type_reg;
  assign done_transition = move_reg;

endmodule
