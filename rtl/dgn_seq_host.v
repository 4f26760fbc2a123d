`include "dgn_defs.vh"

module dgn_seq_host #(
    parameter CHANNELS = `DGN_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input  wire                   s_cfg_valid,
    input  wire                   s_cfg_write,
    input  wire [`DGN_ADDR_W-1:0] s_cfg_addr,
    input  wire [`DGN_DATA_W-1:0] s_cfg_wdata,
    output wire                   s_cfg_ack,
    output wire                   s_cfg_error,
    output wire [`DGN_DATA_W-1:0] s_cfg_rdata,

    input  wire                       s_handoff_valid,
    output wire                       s_handoff_ready,
    input  wire [ `DGN_CHANNEL_W-1:0] s_handoff_channel,
    input  wire [     `DGN_GEN_W-1:0] s_handoff_generation,
    input  wire                       s_handoff_detected,
    input  wire [    `DGN_RATE_W-1:0] s_handoff_carrier_rate,
    input  wire [    `DGN_RATE_W-1:0] s_handoff_code_rate,
    input  wire [`DGN_ARM_TIME_W-1:0] s_handoff_arm_time,
    input  wire [  2*`DGN_LFSR_W-1:0] s_handoff_data_states,
    input  wire [  2*`DGN_LFSR_W-1:0] s_handoff_pilot_states,

    input wire [CHANNELS*`DGN_GEN_W-1:0] generation,
    input wire [         CHANNELS*2-1:0] commands_taken,
    input wire                           command_busy,
    input wire [     `DGN_CHANNEL_W-1:0] busy_channel,
    input wire                           stream_lock,
    input wire                           proc_read,
    input wire                           proc_write,
    input wire                           proc_read_pending,
    input wire                           store_valid,
    input wire [                    9:0] store_row,
    input wire                           sweep_done,

    output wire [    CHANNELS*2-1:0] commands_written,
    output wire                      rate_write,
    output wire [`DGN_CHANNEL_W-1:0] rate_channel,

    // context memory, ahead of the processor
    output wire        host_take,
    output wire        host_cancel,
    output wire        host_read,
    output wire [ 9:0] host_row,
    output wire [63:0] host_wdata,
    output wire [63:0] host_wmask,
    input  wire [63:0] ram_rdata,

    // written flags, shared with the processor's reads of host rows
    input  wire                      proc_flag_read,
    input  wire [`DGN_CHANNEL_W-1:0] proc_flag_channel,
    output wire [              15:0] written_flags,
    output wire [      CHANNELS-1:0] written_known
);

  localparam CHANNEL_LSB = 7;

  // clocks a COMMAND write waits for a free slot before it is refused
  localparam [5:0] COMMAND_WAIT = 6'd36;

  // SPACING 16, TP 1
  localparam [31:0] CONFIG_RESET = 32'h0000_0110;

  localparam [3:0] H_IDLE = 4'd0;
  localparam [3:0] H_ACCESS = 4'd1;
  localparam [3:0] H_DATA = 4'd2;
  localparam [3:0] H_ACK = 4'd3;
  localparam [3:0] H_HANDOFF = 4'd4;
  localparam [3:0] H_HANDOFF_DONE = 4'd5;
  localparam [3:0] H_STATUS = 4'd6;
  localparam [3:0] H_LAND = 4'd7;
  localparam [3:0] H_HANDOFF_LAND = 4'd8;

  // address decode
  wire [`DGN_CHANNEL_W-1:0] cfg_channel = s_cfg_addr[CHANNEL_LSB+:`DGN_CHANNEL_W];
  wire [6:0] cfg_offset = s_cfg_addr[6:0];
  wire [3:0] cfg_word = cfg_offset[5:2];
  wire cfg_channel_ok = ({1'b0, cfg_channel} < CHANNELS) && s_cfg_addr[`DGN_ADDR_W-1];
  wire is_command = cfg_offset == `DGN_CH_COMMAND;
  wire is_rate_code = cfg_offset == `DGN_CH_RATE_CODE;
  wire is_status = cfg_offset == `DGN_CH_STATUS;
  wire is_staged = ((cfg_offset >= `DGN_CH_CONFIG) && (cfg_offset <= `DGN_CH_RATE_CARRIER)) ||
      ((cfg_offset >= `DGN_CH_PULLIN_CONFIG) && (cfg_offset <= `DGN_CH_SYNC_THRESHOLD));

  // config legality
  wire [`DGN_SPACING_W-1:0] new_spacing = s_cfg_wdata[`DGN_CONFIG_SPACING];
  wire [`DGN_TP_W-1:0] new_interval = s_cfg_wdata[`DGN_CONFIG_TP];
  wire [1:0] new_mode = s_cfg_wdata[`DGN_CONFIG_TRACK_MODE];
  reg interval_ok;

  always @(*) begin
    case (new_interval)
      7'd1, 7'd2, 7'd5, 7'd10, 7'd20, 7'd30, 7'd40, 7'd50, 7'd60, 7'd70, 7'd80, 7'd90, 7'd100:
      interval_ok = 1'b1;
      default: interval_ok = 1'b0;
    endcase
  end

  wire config_ok = (new_spacing >= 5'd4) && (new_spacing <= 5'd16) && interval_ok &&
      (new_mode != 2'd3);
  wire sync_ok = s_cfg_wdata[7:0] != 8'd0;
  wire command_ok = s_cfg_wdata[1:0] != 2'd0;

  reg [31:0] write_mask;

  always @(*) begin
    case (cfg_offset)
      `DGN_CH_CONFIG:          write_mask = 32'h03FB_7F1F;
      `DGN_CH_PULLIN_CONFIG:   write_mask = 32'h00F3_FFFF;
      `DGN_CH_SYNC_CONFIG:     write_mask = 32'h000F_FFFF;
      `DGN_CH_STATUS_INTERVAL: write_mask = 32'h0000_FFFF;
      `DGN_CH_INIT_DATA:       write_mask = 32'h1FFF_1FFF;
      `DGN_CH_INIT_PILOT:      write_mask = 32'h1FFF_1FFF;
      `DGN_CH_INIT_SECONDARY:  write_mask = 32'h0000_1F1F;
      default:                 write_mask = 32'hFFFF_FFFF;
    endcase
  end

  // command counts
  reg [CHANNELS*2-1:0] written_reg;
  wire [1:0] cfg_written = written_reg[cfg_channel*2+:2];
  wire [1:0] cfg_taken = commands_taken[cfg_channel*2+:2];
  wire [1:0] cfg_queued = cfg_written - cfg_taken;
  wire command_full = cfg_queued[1];

  wire access_error = !cfg_channel_ok ||
      !(is_command || is_rate_code || is_status || is_staged) ||
      (s_cfg_write && is_status) ||
      (!s_cfg_write && (is_command || is_rate_code)) ||
      (s_cfg_write && is_command && !command_ok) ||
      (s_cfg_write && (cfg_offset == `DGN_CH_CONFIG) && !config_ok) ||
      (s_cfg_write && (cfg_offset == `DGN_CH_SYNC_CONFIG) && !sync_ok);

  // automatic handoff
  wire [`DGN_CHANNEL_W-1:0] hand_channel = s_handoff_channel;
  wire [1:0] hand_queued = written_reg[hand_channel*2+:2] - commands_taken[hand_channel*2+:2];
  wire hand_current = s_handoff_generation == generation[hand_channel*`DGN_GEN_W+:`DGN_GEN_W];
  wire hand_blocked = (hand_queued == 2'd2) || (command_busy && (busy_channel == hand_channel));

  // read data of the access, a word never written reads as its reset value
  reg [CHANNELS-1:0] known_reg;
  reg read_known_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_known_reg <= 1'b0;
    end else if (host_read) begin
      read_known_reg <= known_reg[cfg_channel];
    end
  end

  wire [31:0] raw_word = cfg_word[0] ? ram_rdata[63:32] : ram_rdata[31:0];
  wire [31:0] reset_word = (cfg_offset == `DGN_CH_CONFIG) ? CONFIG_RESET : 32'd0;
  wire word_written = read_known_reg && written_flags[cfg_word];
  wire [1:0] status_queued = cfg_queued;
  wire [31:0] status_value = {17'd0, status_queued != 2'd0, ram_rdata[13:0]};
  wire [31:0] read_value = is_status ? status_value : (word_written ? raw_word : reset_word);

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // a port the processor leaves free this clock; a read also waits while the processor's
  // last read result, or a stream's next word, is still on the memory output
  wire read_free = !proc_read && !proc_read_pending && !stream_lock;
  wire cfg_access;
  wire hand_access;
  wire command_wait = s_cfg_write && is_command && command_full;
  reg [2:0] step_reg;
  reg [2:0] step_next;
  reg error_reg;
  reg error_next;
  reg [31:0] rdata_reg;
  reg handoff_ready_reg;
  reg handoff_ready_next;
  reg [5:0] wait_reg;
  reg [5:0] wait_next;

  always @(*) begin
    state_next = state_reg;
    step_next = step_reg;
    error_next = error_reg;
    handoff_ready_next = 1'b0;
    wait_next = (state_reg == H_ACCESS) ? wait_reg : 6'd0;

    case (state_reg)
      H_IDLE: begin
        error_next = 1'b0;
        step_next  = 3'd0;
        if (s_cfg_valid) begin
          if (access_error) begin
            error_next = 1'b1;
            state_next = H_ACK;
          end else if (is_status) begin
            state_next = H_STATUS;
          end else begin
            state_next = H_ACCESS;
          end
        end else if (s_handoff_valid) begin
          if (!hand_current) begin
            handoff_ready_next = 1'b1;
            state_next = H_HANDOFF_DONE;
          end else if (!hand_blocked) begin
            state_next = H_HANDOFF;
          end
        end
      end

      H_STATUS: if (sweep_done) state_next = H_ACCESS;

      // a slot must free within the wait limit, or the write is refused within the 48 clocks
      H_ACCESS: begin
        if (cfg_access) begin
          state_next = s_cfg_write ? H_LAND : H_DATA;
        end else if (command_wait) begin
          wait_next = wait_reg + 6'd1;
          if (wait_reg == COMMAND_WAIT) begin
            error_next = 1'b1;
            state_next = H_ACK;
          end
        end
      end

      // a write withdrawn in the clock it reaches the memory is issued again
      H_LAND: state_next = host_cancel ? H_ACCESS : H_ACK;

      H_DATA: state_next = H_ACK;

      H_HANDOFF: if (hand_access) state_next = H_HANDOFF_LAND;

      H_HANDOFF_LAND: begin
        state_next = H_HANDOFF;
        if (!host_cancel) begin
          step_next = step_reg + 3'd1;
          if (step_reg == 3'd4) begin
            handoff_ready_next = 1'b1;
            state_next = H_HANDOFF_DONE;
          end
        end
      end

      default: state_next = H_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= H_IDLE;
      step_reg <= 3'd0;
      error_reg <= 1'b0;
      rdata_reg <= 32'd0;
      handoff_ready_reg <= 1'b0;
      wait_reg <= 6'd0;
    end else begin
      state_reg <= state_next;
      step_reg <= step_next;
      error_reg <= error_next;
      rdata_reg <= (state_reg == H_DATA) ? read_value : 32'd0;
      handoff_ready_reg <= handoff_ready_next;
      wait_reg <= wait_next;
    end
  end

  assign s_cfg_ack = state_reg == H_ACK;
  assign s_cfg_error = error_reg;
  assign s_cfg_rdata = rdata_reg;
  assign s_handoff_ready = handoff_ready_reg;


  // a write's side effects wait for the clock it reaches the memory
  wire handing = (state_reg == H_HANDOFF) || (state_reg == H_HANDOFF_LAND);
  wire cfg_landed = (state_reg == H_LAND) && !host_cancel;
  wire hand_landed = (state_reg == H_HANDOFF_LAND) && !host_cancel;
  wire cmd_write = cfg_landed && is_command;
  wire hand_command = hand_landed && (step_reg == 3'd4);
  wire [1:0] hand_written = written_reg[hand_channel*2+:2];

  wire [25:0] hand_data_states = s_handoff_data_states;
  wire [25:0] hand_pilot_states = s_handoff_pilot_states;
  wire [31:0] hand_data_word = {3'd0, hand_data_states[25:13], 3'd0, hand_data_states[12:0]};
  wire [31:0] hand_pilot_word = {3'd0, hand_pilot_states[25:13], 3'd0, hand_pilot_states[12:0]};
  wire [7:0] hand_slot = {
    s_handoff_generation, 1'b0, 1'b1, s_handoff_detected ? `DGN_COMMAND_HANDOFF : `DGN_COMMAND_STOP
  };

  reg [5:0] row_next;
  reg [63:0] wdata_next;
  reg [63:0] wmask_next;
  reg [15:0] flag_bits;

  always @(*) begin
    row_next   = {3'd0, cfg_word[3:1]};
    wdata_next = {2{s_cfg_wdata & write_mask}};
    wmask_next = cfg_word[0] ? {32'hFFFF_FFFF, 32'd0} : {32'd0, 32'hFFFF_FFFF};
    flag_bits  = 16'd1 << cfg_word;
    if (is_command) begin
      row_next   = 6'd0;
      wdata_next = {48'd0, {2{6'd0, s_cfg_wdata[1:0]}}};
      wmask_next = cfg_written[0] ? 64'h0000_0000_0000_FF00 : 64'h0000_0000_0000_00FF;
      flag_bits  = 16'd0;
    end
    if (handing) begin
      flag_bits = 16'h01F8;
      case (step_reg)
        3'd0: begin
          row_next   = 6'd1;
          wdata_next = {s_handoff_arm_time, 32'd0};
          wmask_next = {32'hFFFF_FFFF, 32'd0};
        end
        3'd1: begin
          row_next   = 6'd2;
          wdata_next = {s_handoff_code_rate, s_handoff_carrier_rate};
          wmask_next = {64{1'b1}};
        end
        3'd2: begin
          row_next   = 6'd3;
          wdata_next = {hand_data_word, 32'd0};
          wmask_next = {64{1'b1}};
        end
        3'd3: begin
          row_next   = 6'd4;
          wdata_next = {32'd0, hand_pilot_word};
          wmask_next = {32'd0, 32'hFFFF_FFFF};
        end
        default: begin
          row_next   = 6'd0;
          wdata_next = {48'd0, {2{hand_slot}}};
          wmask_next = hand_written[0] ? 64'h0000_0000_0000_FF00 : 64'h0000_0000_0000_00FF;
          flag_bits  = 16'd0;
        end
      endcase
    end
  end

  wire [`DGN_CHANNEL_W-1:0] access_channel = handing ? hand_channel : cfg_channel;
  wire status_row = (state_reg == H_ACCESS) && is_status;

  // a write goes in a clock without a processor write, because both pass one write stage.
  // a read waits while a write of its row lands. The written flags of a channel are one
  // row, so a landing write is withdrawn when the processor reads any host row of that
  // channel in its clock. A COMMAND write to a channel with two commands pending waits for a
  // free slot.
  wire store_meets = store_valid && (store_row == host_row);
  assign cfg_access = (state_reg == H_ACCESS) && !command_wait &&
      (s_cfg_write ? !proc_write : (read_free && !store_meets));
  assign hand_access = (state_reg == H_HANDOFF) && !proc_write;
  assign host_cancel = ((state_reg == H_LAND) || (state_reg == H_HANDOFF_LAND)) &&
      proc_flag_read && (proc_flag_channel == access_channel);

  assign host_take = cfg_access || hand_access;
  assign host_read = cfg_access && !s_cfg_write;
  assign host_row = {access_channel, status_row ? 6'd8 : row_next};
  assign host_wdata = wdata_next;
  assign host_wmask = wmask_next;

  // command counts and rate toggles

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {(CHANNELS * 2) {1'b0}};
    end else begin
      if (cmd_write) written_reg[cfg_channel*2+:2] <= cfg_written + 2'd1;
      if (hand_command) written_reg[hand_channel*2+:2] <= hand_written + 2'd1;
    end
  end

  assign commands_written = written_reg;
  assign rate_write = cfg_landed && is_rate_code;
  assign rate_channel = cfg_channel;

  // written flags, a channel's first write replaces its row
  wire flag_write = (cfg_landed || hand_landed) && (flag_bits != 16'd0);
  wire flag_read = host_read || proc_flag_read;
  wire [`DGN_CHANNEL_W-1:0] flag_read_channel = host_read ? cfg_channel : proc_flag_channel;

  dgn_ram_1r1w #(
      .DEPTH (CHANNELS),
      .WIDTH (16),
      .ADDR_W(`DGN_CHANNEL_W),
      .MACROS(1)
  ) u_written (
      .clk    (clk),
      .rd_en  (flag_read),
      .rd_addr(flag_read_channel),
      .rd_data(written_flags),
      .wr_en  (flag_write),
      .wr_addr(access_channel),
      .wr_data(flag_bits),
      .wr_mask(known_reg[access_channel] ? flag_bits : 16'hFFFF)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= {CHANNELS{1'b0}};
    end else if (flag_write) begin
      known_reg[access_channel] <= 1'b1;
    end
  end

  assign written_known = known_reg;

endmodule
