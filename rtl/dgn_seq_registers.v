`include "dgn_defs.vh"

module dgn_seq_registers #(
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

    input wire [CHANNELS*`DGN_STATE_W-1:0] state,
    input wire [  CHANNELS*`DGN_GEN_W-1:0] generation,
    input wire [             CHANNELS-1:0] missed_arm,
    input wire [             CHANNELS-1:0] loop_late,
    input wire [             CHANNELS-1:0] locked,
    input wire [             CHANNELS-1:0] inverted,
    input wire [             CHANNELS-1:0] pilot_synced,
    input wire [             CHANNELS-1:0] data_synced,

    output wire                      m_command_valid,
    input  wire                      m_command_ready,
    output wire [`DGN_CHANNEL_W-1:0] m_command_channel,
    output wire [               1:0] m_command_kind,

    output wire                      m_rate_valid,
    input  wire                      m_rate_ready,
    output wire [`DGN_CHANNEL_W-1:0] m_rate_channel,
    output wire [   `DGN_RATE_W-1:0] m_rate_carrier,
    output wire [   `DGN_RATE_W-1:0] m_rate_code,

    input  wire                        s_ram_request,
    input  wire                        s_ram_write,
    input  wire [`DGN_CHANNEL_W+5-1:0] s_ram_row,
    input  wire [     `DGN_DATA_W-1:0] s_ram_wdata,
    input  wire                        s_ram_host_write,
    input  wire [`DGN_CHANNEL_W+4-1:0] s_ram_host_row,
    output wire                        s_ram_grant,
    output wire [     `DGN_DATA_W-1:0] ram_rdata
);

  localparam ROW_W = `DGN_CHANNEL_W + 5;
  localparam ROWS = CHANNELS * 32;
  localparam CHANNEL_LSB = 7;

  localparam [6:0] WORD_RATE_CARRIER_OFFSET = `DGN_CH_RATE_CARRIER;
  localparam [4:0] WORD_RATE_CARRIER = {1'b0, WORD_RATE_CARRIER_OFFSET[5:2]};
  localparam [6:0] WORD_CONFIG_OFFSET = `DGN_CH_CONFIG;
  localparam [4:0] WORD_CONFIG = {1'b0, WORD_CONFIG_OFFSET[5:2]};

  // SPACING 16, TP 1
  localparam [`DGN_DATA_W-1:0] CONFIG_RESET = 32'h0000_0110;

  localparam [3:0] CFG_IDLE = 4'd0;
  localparam [3:0] CFG_READ = 4'd1;
  localparam [3:0] CFG_READ_DATA = 4'd2;
  localparam [3:0] CFG_WRITE = 4'd3;
  localparam [3:0] CFG_COMMAND = 4'd4;
  localparam [3:0] CFG_RATE_READ = 4'd5;
  localparam [3:0] CFG_RATE_DATA = 4'd6;
  localparam [3:0] CFG_RATE_SEND = 4'd7;
  localparam [3:0] CFG_ACK = 4'd8;

  // address decode
  wire [`DGN_CHANNEL_W-1:0] cfg_channel = s_cfg_addr[CHANNEL_LSB+:`DGN_CHANNEL_W];
  wire [6:0] cfg_offset = s_cfg_addr[6:0];
  wire [4:0] cfg_word = {1'b0, cfg_offset[5:2]};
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

  reg [`DGN_DATA_W-1:0] write_mask;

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

  wire access_error = !cfg_channel_ok ||
      !(is_command || is_rate_code || is_status || is_staged) ||
      (s_cfg_write && is_status) ||
      (!s_cfg_write && (is_command || is_rate_code)) ||
      (s_cfg_write && is_command && !command_ok) ||
      (s_cfg_write && (cfg_offset == `DGN_CH_CONFIG) && !config_ok) ||
      (s_cfg_write && (cfg_offset == `DGN_CH_SYNC_CONFIG) && !sync_ok);

  // channel status word
  wire [`DGN_STATE_W-1:0] status_state = state[cfg_channel*`DGN_STATE_W+:`DGN_STATE_W];
  wire [`DGN_GEN_W-1:0] status_generation = generation[cfg_channel*`DGN_GEN_W+:`DGN_GEN_W];
  wire [`DGN_DATA_W-1:0] status_word = {
    18'd0,
    data_synced[cfg_channel],
    pilot_synced[cfg_channel],
    inverted[cfg_channel],
    loop_late[cfg_channel],
    missed_arm[cfg_channel],
    locked[cfg_channel],
    status_generation,
    1'b0,
    status_state
  };

  // state
  reg [3:0] cfg_state_reg;
  reg [3:0] cfg_state_next;
  reg cfg_error_reg;
  reg cfg_error_next;
  reg [`DGN_DATA_W-1:0] cfg_rdata_reg;
  reg [`DGN_DATA_W-1:0] cfg_rdata_next;
  reg [`DGN_RATE_W-1:0] rate_carrier_reg;
  reg [`DGN_RATE_W-1:0] rate_carrier_next;

  reg command_level_reg;
  reg [`DGN_CHANNEL_W-1:0] command_channel_reg;
  reg [1:0] command_kind_reg;

  reg [CHANNELS-1:0] written_known_reg;
  reg read_host_reg;
  reg read_known_reg;
  reg [3:0] read_word_reg;
  reg [`DGN_DATA_W-1:0] read_default_reg;

  wire command_push = (cfg_state_reg == CFG_IDLE) && s_cfg_valid && !access_error && is_command;
  wire command_pop = m_command_valid && m_command_ready;

  always @(*) begin
    cfg_state_next = cfg_state_reg;
    cfg_error_next = cfg_error_reg;
    cfg_rdata_next = cfg_rdata_reg;
    rate_carrier_next = rate_carrier_reg;

    case (cfg_state_reg)
      CFG_IDLE: begin
        cfg_error_next = 1'b0;
        cfg_rdata_next = {`DGN_DATA_W{1'b0}};
        if (s_cfg_valid) begin
          if (access_error) begin
            cfg_error_next = 1'b1;
            cfg_state_next = CFG_ACK;
          end else if (is_status) begin
            cfg_rdata_next = status_word;
            cfg_state_next = CFG_ACK;
          end else if (is_command) begin
            cfg_state_next = CFG_COMMAND;
          end else if (is_rate_code) begin
            cfg_state_next = CFG_RATE_READ;
          end else if (s_cfg_write) begin
            cfg_state_next = CFG_WRITE;
          end else begin
            cfg_state_next = CFG_READ;
          end
        end
      end

      CFG_READ: cfg_state_next = CFG_READ_DATA;

      CFG_READ_DATA: begin
        cfg_rdata_next = ram_rdata;
        cfg_state_next = CFG_ACK;
      end

      CFG_WRITE: cfg_state_next = CFG_ACK;

      CFG_COMMAND: if (command_pop) cfg_state_next = CFG_ACK;

      CFG_RATE_READ: cfg_state_next = CFG_RATE_DATA;

      CFG_RATE_DATA: begin
        rate_carrier_next = ram_rdata;
        cfg_state_next = CFG_RATE_SEND;
      end

      CFG_RATE_SEND: if (m_rate_ready) cfg_state_next = CFG_ACK;

      default: cfg_state_next = CFG_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_state_reg <= CFG_IDLE;
      cfg_error_reg <= 1'b0;
      cfg_rdata_reg <= {`DGN_DATA_W{1'b0}};
    end else begin
      cfg_state_reg <= cfg_state_next;
      cfg_error_reg <= cfg_error_next;
      cfg_rdata_reg <= cfg_rdata_next;
    end
  end

  always @(posedge clk) begin
    rate_carrier_reg <= rate_carrier_next;
  end

  assign s_cfg_ack = cfg_state_reg == CFG_ACK;
  assign s_cfg_error = cfg_error_reg;
  assign s_cfg_rdata = cfg_rdata_reg;

  assign m_rate_valid = cfg_state_reg == CFG_RATE_SEND;
  assign m_rate_channel = cfg_channel;
  assign m_rate_carrier = rate_carrier_reg;
  assign m_rate_code = s_cfg_wdata;

  // command held until carried out, the write completes after that
  always @(posedge clk) begin
    if (!rst_n) begin
      command_level_reg <= 1'b0;
    end else if (command_push) begin
      command_level_reg <= 1'b1;
    end else if (command_pop) begin
      command_level_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (command_push) begin
      command_channel_reg <= cfg_channel;
      command_kind_reg <= s_cfg_wdata[1:0];
    end
  end

  assign m_command_valid = command_level_reg;
  assign m_command_channel = command_channel_reg;
  assign m_command_kind = command_kind_reg;

  // staging memory, the configuration bus has priority
  reg cfg_ram_active;
  reg cfg_ram_write;
  reg [4:0] cfg_ram_word;
  reg [`DGN_DATA_W-1:0] cfg_ram_wdata;

  always @(*) begin
    cfg_ram_active = 1'b0;
    cfg_ram_write  = 1'b0;
    cfg_ram_word   = cfg_word;
    cfg_ram_wdata  = s_cfg_wdata & write_mask;
    case (cfg_state_reg)
      CFG_READ: cfg_ram_active = 1'b1;
      CFG_WRITE: begin
        cfg_ram_active = 1'b1;
        cfg_ram_write  = 1'b1;
      end
      CFG_RATE_READ: begin
        cfg_ram_active = 1'b1;
        cfg_ram_word   = WORD_RATE_CARRIER;
      end
      default:  ;
    endcase
  end

  wire ram_enable = cfg_ram_active || s_ram_request;
  wire ram_write = cfg_ram_active ? cfg_ram_write : s_ram_write;
  wire [ROW_W-1:0] ram_row = cfg_ram_active ? {cfg_channel, cfg_ram_word} : s_ram_row;
  wire [`DGN_DATA_W-1:0] ram_wdata = cfg_ram_active ? cfg_ram_wdata : s_ram_wdata;
  wire [`DGN_DATA_W-1:0] ram_raw;

  assign s_ram_grant = s_ram_request && !cfg_ram_active;

  dgn_ram_1p #(
      .DEPTH (ROWS),
      .WIDTH (`DGN_DATA_W),
      .ADDR_W(ROW_W)
  ) u_staging (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_row),
      .wdata(ram_wdata),
      .rdata(ram_raw)
  );

  // a host row never written since reset reads as its reset value. Writes to host rows are
  // flagged, those of the bus and of an automatic handoff, which the executor names from its
  // own flops to keep the staging select off the flag path. The sequencer's own rows and row
  // 0 (its job count) are written before they are read. A channel's flag row is replaced
  // whole on its first write.
  wire host_flag = s_ram_host_write && !cfg_ram_active;
  wire flag_read = ram_enable && !ram_write;
  wire flag_write = (cfg_state_reg == CFG_WRITE) || host_flag;
  wire [`DGN_CHANNEL_W-1:0] flag_channel = host_flag ? s_ram_host_row[4+:`DGN_CHANNEL_W] : cfg_channel;
  wire [3:0] flag_word = host_flag ? s_ram_host_row[3:0] : cfg_word[3:0];
  wire [15:0] write_flag = 16'd1 << flag_word;
  wire [15:0] written_flags;

  dgn_ram_1r1w #(
      .DEPTH (CHANNELS),
      .WIDTH (16),
      .ADDR_W(`DGN_CHANNEL_W),
      .MACROS(1)
  ) u_written (
      .clk    (clk),
      .rd_en  (flag_read),
      .rd_addr(ram_row[ROW_W-1:5]),
      .rd_data(written_flags),
      .wr_en  (flag_write),
      .wr_addr(flag_channel),
      .wr_data(write_flag),
      .wr_mask(written_known_reg[flag_channel] ? write_flag : 16'hFFFF)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      written_known_reg <= {CHANNELS{1'b0}};
      read_host_reg <= 1'b0;
      read_known_reg <= 1'b0;
      read_word_reg <= 4'd0;
      read_default_reg <= {`DGN_DATA_W{1'b0}};
    end else begin
      if (flag_write) written_known_reg[flag_channel] <= 1'b1;
      if (flag_read) begin
        read_host_reg <= (ram_row[4:0] != 5'd0) && !ram_row[4];
        read_known_reg <= written_known_reg[ram_row[ROW_W-1:5]];
        read_word_reg <= ram_row[3:0];
        read_default_reg <= (ram_row[4:0] == WORD_CONFIG) ? CONFIG_RESET : {`DGN_DATA_W{1'b0}};
      end
    end
  end

  wire read_written = !read_host_reg || (read_known_reg && written_flags[read_word_reg]);

  assign ram_rdata = read_written ? ram_raw : read_default_reg;

endmodule
