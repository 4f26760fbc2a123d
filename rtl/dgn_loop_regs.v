`include "dgn_defs.vh"

module dgn_loop_regs #(
    parameter CHANNELS = `DGN_CHANNELS,
    parameter ROW_W = 5,
    parameter ADDR_W = `DGN_CHANNEL_W + 5,
    parameter [ROW_W-1:0] FILL_FIRST_ROW = 5'd9,
    parameter [ROW_W-1:0] FILL_GAP_ROW = 5'd11,
    parameter [ROW_W-1:0] ACTIVE_CARRIER_ROW = 5'd10,
    parameter [ROW_W-1:0] ACTIVE_CODE_ROW = 5'd11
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

    input wire                   rx_write,
    input wire [     ADDR_W-1:0] rx_addr,
    input wire [`DGN_DATA_W-1:0] rx_wdata,

    input  wire                   job_ram_request,
    input  wire                   job_ram_priority,
    input  wire                   job_ram_write,
    input  wire                   job_ram_fill_check,
    input  wire [     ADDR_W-1:0] job_ram_addr,
    input  wire [`DGN_DATA_W-1:0] job_ram_wdata,
    output wire                   job_ram_grant,
    output wire [`DGN_DATA_W-1:0] ram_rdata
);

  localparam DEPTH = CHANNELS << ROW_W;
  localparam DATA_W = `DGN_DATA_W;
  localparam [DATA_W-1:0] DRIFT_MASK = 32'h00FF_FFFF;
  localparam [DATA_W-1:0] THRESHOLD_MASK = 32'h7FFF_FFFF;
  localparam [DATA_W-1:0] CN0_CONFIG_MASK = 32'hFFFF_0FFF;

  // channel window decode
  localparam OFFSET_W = 7;
  localparam [OFFSET_W-1:0] LOOP_FIRST = `DGN_CH_LOOP_FIRST;
  localparam [OFFSET_W-1:0] CARRIER_AIDING_OFFSET = `DGN_CH_CARRIER_AIDING;
  localparam [OFFSET_W-1:0] CODE_AIDING_OFFSET = `DGN_CH_CODE_AIDING;
  localparam [OFFSET_W-1:0] AIDING_COMMIT_OFFSET = `DGN_CH_AIDING_COMMIT;
  localparam [OFFSET_W-1:0] CUSUM_DRIFT_OFFSET = `DGN_CH_CUSUM_DRIFT;
  localparam [OFFSET_W-1:0] CUSUM_THRESHOLD_OFFSET = `DGN_CH_CUSUM_THRESHOLD;
  localparam [OFFSET_W-1:0] CN0_CONFIG_OFFSET = `DGN_CH_CN0_CONFIG;
  localparam [ROW_W-1:0] STAGED_CARRIER_ROW = CARRIER_AIDING_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] STAGED_CODE_ROW = CODE_AIDING_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] COMMIT_ROW = AIDING_COMMIT_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CUSUM_DRIFT_ROW = CUSUM_DRIFT_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CUSUM_THRESHOLD_ROW = CUSUM_THRESHOLD_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CN0_CONFIG_ROW = CN0_CONFIG_OFFSET[ROW_W+1:2];

  // configuration states
  localparam STATE_W = 4;
  localparam [ROW_W-1:0] HOST_FIRST_ROW = 5'd16;
  localparam [STATE_W-1:0] CFG_IDLE = 4'd0;
  localparam [STATE_W-1:0] CFG_ACCESS = 4'd1;
  localparam [STATE_W-1:0] CFG_CAPTURE = 4'd2;
  localparam [STATE_W-1:0] CFG_HOLD_CARRIER = 4'd3;
  localparam [STATE_W-1:0] CFG_WRITE_CARRIER = 4'd4;
  localparam [STATE_W-1:0] CFG_READ_CODE = 4'd5;
  localparam [STATE_W-1:0] CFG_HOLD_CODE = 4'd6;
  localparam [STATE_W-1:0] CFG_WRITE_CODE = 4'd7;
  localparam [STATE_W-1:0] CFG_ACK = 4'd8;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg error_reg;
  reg error_next;
  reg [DATA_W-1:0] data_reg;
  reg [DATA_W-1:0] data_next;
  reg [CHANNELS-1:0] filled_reg;
  reg [CHANNELS-1:0] filled_next;
  reg fill_reg;
  reg fill_next;
  reg [`DGN_CHANNEL_W-1:0] fill_channel_reg;
  reg [`DGN_CHANNEL_W-1:0] fill_channel_next;
  reg [ROW_W-1:0] fill_row_reg;
  reg [ROW_W-1:0] fill_row_next;

  // request decode
  wire [OFFSET_W-1:0] offset = s_cfg_addr[OFFSET_W-1:0];
  wire [`DGN_CHANNEL_W-1:0] cfg_channel = s_cfg_addr[OFFSET_W+`DGN_CHANNEL_W-1:OFFSET_W];
  wire [ROW_W-1:0] cfg_row = offset[ROW_W+1:2];
  wire in_window = s_cfg_addr[`DGN_ADDR_W-1] && (offset >= LOOP_FIRST);
  wire is_commit = cfg_row == COMMIT_ROW;
  wire bad_access = !in_window || (is_commit && !s_cfg_write);
  wire [          DATA_W-1:0] cfg_wdata = (cfg_row == CUSUM_DRIFT_ROW) ? s_cfg_wdata & DRIFT_MASK :
      (cfg_row == CUSUM_THRESHOLD_ROW) ? s_cfg_wdata & THRESHOLD_MASK :
      (cfg_row == CN0_CONFIG_ROW) ? s_cfg_wdata & CN0_CONFIG_MASK : s_cfg_wdata;

  // the commit sequence holds the port, so a job never sees half of it
  wire cfg_locked = (state_reg == CFG_HOLD_CARRIER) || (state_reg == CFG_WRITE_CARRIER) ||
      (state_reg == CFG_READ_CODE) || (state_reg == CFG_HOLD_CODE) ||
      (state_reg == CFG_WRITE_CODE);
  wire cfg_wants = state_reg == CFG_ACCESS;
  wire cfg_filled = filled_reg[cfg_channel];
  wire [`DGN_CHANNEL_W-1:0] job_ram_channel = job_ram_addr[ADDR_W-1:ROW_W];
  wire job_filled = filled_reg[job_ram_channel] || !job_ram_fill_check;

  // port order: job words, fill, a commit under way, the job's aiding pair, host, job
  wire port_free = !rx_write;
  wire shared = port_free && !fill_reg && !cfg_locked;
  wire job_first = job_ram_request && job_ram_priority;
  wire cfg_turn = shared && !job_first && cfg_wants;
  wire job_turn = shared && !cfg_turn && job_ram_request;
  wire cfg_go = cfg_turn && cfg_filled;
  wire job_go = job_turn && job_filled;
  wire fill_start = (cfg_turn && !cfg_filled) || (job_turn && !job_filled);
  wire [`DGN_CHANNEL_W-1:0] fill_start_channel = cfg_turn ? cfg_channel : job_ram_channel;
  wire fill_go = port_free && fill_reg;
  wire commit_go = port_free && cfg_locked;

  reg ram_enable;
  reg ram_write;
  reg [ADDR_W-1:0] ram_addr;
  reg [DATA_W-1:0] ram_wdata;

  always @(*) begin
    ram_enable = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = job_ram_addr;
    ram_wdata  = job_ram_wdata;

    if (rx_write) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = rx_addr;
      ram_wdata  = rx_wdata;
    end else if (fill_reg) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = {fill_channel_reg, fill_row_reg};
      ram_wdata  = {DATA_W{1'b0}};
    end else if (fill_start) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = {fill_start_channel, FILL_FIRST_ROW};
      ram_wdata  = {DATA_W{1'b0}};
    end else if (cfg_locked) begin
      ram_enable = (state_reg != CFG_HOLD_CARRIER) && (state_reg != CFG_HOLD_CODE);
      ram_write  = (state_reg == CFG_WRITE_CARRIER) || (state_reg == CFG_WRITE_CODE);
      ram_wdata  = data_reg;
      case (state_reg)
        CFG_WRITE_CARRIER: ram_addr = {cfg_channel, ACTIVE_CARRIER_ROW};
        CFG_READ_CODE:     ram_addr = {cfg_channel, STAGED_CODE_ROW};
        default:           ram_addr = {cfg_channel, ACTIVE_CODE_ROW};
      endcase
    end else if (cfg_go) begin
      ram_enable = 1'b1;
      ram_write  = s_cfg_write && !is_commit;
      ram_addr   = {cfg_channel, is_commit ? STAGED_CARRIER_ROW : cfg_row};
      ram_wdata  = cfg_wdata;
    end else if (job_go) begin
      ram_enable = 1'b1;
      ram_write  = job_ram_write;
    end
  end

  // zero fill of a channel's generation, aiding and host rows on its first access after reset
  always @(*) begin
    fill_next         = fill_reg;
    fill_channel_next = fill_channel_reg;
    fill_row_next     = fill_row_reg;
    filled_next       = filled_reg;

    if (fill_go) begin
      fill_row_next = (fill_row_reg == FILL_GAP_ROW) ? HOST_FIRST_ROW : fill_row_reg + 1'b1;
      if (&fill_row_reg) begin
        fill_next                     = 1'b0;
        filled_next[fill_channel_reg] = 1'b1;
      end
    end else if (fill_start) begin
      fill_next         = 1'b1;
      fill_channel_next = fill_start_channel;
      fill_row_next     = FILL_FIRST_ROW + 1'b1;
    end
  end

  // host access sequence
  always @(*) begin
    state_next = state_reg;
    error_next = error_reg;
    data_next  = data_reg;

    case (state_reg)
      CFG_IDLE: begin
        if (s_cfg_valid) begin
          error_next = bad_access;
          data_next  = {DATA_W{1'b0}};
          state_next = bad_access ? CFG_ACK : CFG_ACCESS;
        end
      end
      CFG_ACCESS: begin
        if (cfg_go) begin
          state_next = is_commit ? CFG_HOLD_CARRIER : s_cfg_write ? CFG_ACK : CFG_CAPTURE;
        end
      end
      CFG_CAPTURE: begin
        data_next  = ram_rdata;
        state_next = CFG_ACK;
      end
      CFG_HOLD_CARRIER: begin
        data_next  = ram_rdata;
        state_next = CFG_WRITE_CARRIER;
      end
      CFG_WRITE_CARRIER: if (commit_go) state_next = CFG_READ_CODE;
      CFG_READ_CODE: if (commit_go) state_next = CFG_HOLD_CODE;
      CFG_HOLD_CODE: begin
        data_next  = ram_rdata;
        state_next = CFG_WRITE_CODE;
      end
      CFG_WRITE_CODE: begin
        if (commit_go) begin
          data_next  = {DATA_W{1'b0}};
          state_next = CFG_ACK;
        end
      end
      default: state_next = CFG_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= CFG_IDLE;
      error_reg        <= 1'b0;
      data_reg         <= {DATA_W{1'b0}};
      filled_reg       <= {CHANNELS{1'b0}};
      fill_reg         <= 1'b0;
      fill_channel_reg <= {`DGN_CHANNEL_W{1'b0}};
      fill_row_reg     <= {ROW_W{1'b0}};
    end else begin
      state_reg        <= state_next;
      error_reg        <= error_next;
      data_reg         <= data_next;
      filled_reg       <= filled_next;
      fill_reg         <= fill_next;
      fill_channel_reg <= fill_channel_next;
      fill_row_reg     <= fill_row_next;
    end
  end

  dgn_ram_1p #(
      .DEPTH (DEPTH),
      .WIDTH (DATA_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign job_ram_grant = job_go;
  assign s_cfg_ack     = state_reg == CFG_ACK;
  assign s_cfg_error   = error_reg;
  assign s_cfg_rdata   = data_reg;

endmodule
