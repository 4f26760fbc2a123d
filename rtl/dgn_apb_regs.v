`include "dgn_defs.vh"

module dgn_apb_regs #(
    parameter LANES  = `DGN_LANES,
    parameter ENGINE = 1
) (
    input wire clk,
    input wire rst_n,

    // apb
    input  wire                   s_apb_psel,
    // a transfer starts on psel alone, so penable is not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   s_apb_penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_apb_pwrite,
    // bits 1:0 of the byte address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DGN_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`DGN_DATA_W-1:0] s_apb_pwdata,
    input  wire [            3:0] s_apb_pstrb,
    output wire [`DGN_DATA_W-1:0] s_apb_prdata,
    output wire                   s_apb_pready,
    output wire                   s_apb_pslverr,

    // configuration bus, one valid per unit
    output wire                     m_cfg_write,
    output wire [  `DGN_ADDR_W-1:0] m_cfg_addr,
    output wire [  `DGN_DATA_W-1:0] m_cfg_wdata,
    output wire [              3:0] m_cfg_valid,
    input  wire [              3:0] m_cfg_ack,
    input  wire [              3:0] m_cfg_error,
    input  wire [4*`DGN_DATA_W-1:0] m_cfg_rdata,

    // code and rate configuration
    output wire [      `DGN_LFSR_W-1:0] data_taps_a,
    output wire [      `DGN_LFSR_W-1:0] data_taps_b,
    output wire [      `DGN_LFSR_W-1:0] pilot_taps_a,
    output wire [      `DGN_LFSR_W-1:0] pilot_taps_b,
    output wire [      `DGN_CHIP_W-1:0] code_length,
    output wire [      `DGN_CHIP_W-1:0] short_cycle,
    output wire [       `DGN_SEC_W-1:0] sec_data,
    output wire [`DGN_SEC_LENGTH_W-1:0] sec_data_length,
    output wire [       `DGN_SEC_W-1:0] sec_pilot,
    output wire [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length,
    output wire [      `DGN_RATE_W-1:0] code_nominal,
    output wire [ `DGN_OUT_LEVEL_W-1:0] fifo_threshold,

    // frame bus, held from one frame to the next
    input wire [`DGN_POSITION_W-1:0] s_frame_position,
    input wire [  `DGN_PERIOD_W-1:0] s_frame_period,

    // interrupt and counters
    input  wire [ `DGN_IRQ_W-1:0] irq_status,
    input  wire [ `DGN_IRQ_W-1:0] irq_enable,
    input  wire [`DGN_DATA_W-1:0] record_drops,
    input  wire [`DGN_DATA_W-1:0] sample_drops,
    input  wire [`DGN_DATA_W-1:0] dump_losses,
    output wire                   irq_status_write,
    output wire                   irq_enable_write,
    output wire                   record_drops_clear,
    output wire                   sample_drops_clear,
    output wire                   dump_losses_clear,

    // output fifo
    input  wire                        fifo_head_valid,
    input  wire [     `DGN_DATA_W-1:0] fifo_head_data,
    input  wire [`DGN_OUT_LEVEL_W-1:0] fifo_level,
    output wire                        fifo_pop
);

  localparam UNITS = 4;
  localparam UNIT_FRONT = 0;
  localparam UNIT_SEQ = 1;
  localparam UNIT_LOOP = 2;
  localparam UNIT_ENGINE = 3;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_UNIT = 2'd1;
  localparam [1:0] STATE_FIFO = 2'd2;
  localparam [1:0] STATE_DONE = 2'd3;

  // a unit gets 62 clocks, so that with the setup and completing cycles an access
  // ends within 64 clocks
  localparam TIMER_W = 6;
  localparam [TIMER_W-1:0] CFG_TIMEOUT = 6'd62;

  localparam CHANNELS = LANES * `DGN_LANE_CHANNELS;
  localparam [`DGN_CHANNEL_W:0] CHANNEL_LIMIT = CHANNELS[`DGN_CHANNEL_W:0];

  // reset values, the L5 codes
  localparam [`DGN_LFSR_W-1:0] RESET_TAPS_A = 13'h1B00;
  localparam [`DGN_LFSR_W-1:0] RESET_TAPS_B = 13'h18ED;
  localparam [`DGN_CHIP_W-1:0] RESET_LENGTH = 14'd10230;
  localparam [`DGN_CHIP_W-1:0] RESET_SHORT_CYCLE = 14'd8190;
  localparam [`DGN_SEC_W-1:0] RESET_SEC_DATA = 20'h002B0;
  localparam [`DGN_SEC_LENGTH_W-1:0] RESET_SEC_DATA_LENGTH = 5'd10;
  localparam [`DGN_SEC_W-1:0] RESET_SEC_PILOT = 20'h72B20;
  localparam [`DGN_SEC_LENGTH_W-1:0] RESET_SEC_PILOT_LENGTH = 5'd20;
  localparam [`DGN_RATE_W-1:0] RESET_CODE_NOMINAL = 32'h4000_0000;
  localparam [`DGN_OUT_LEVEL_W-1:0] RESET_FIFO_THRESHOLD = 12'd512;

  // legal field values
  localparam [`DGN_CHIP_W-1:0] MIN_LENGTH = 14'd16;
  localparam [`DGN_CHIP_W-1:0] MAX_LENGTH = `DGN_MAX_LENGTH;
  localparam [`DGN_SEC_LENGTH_W-1:0] MAX_SEC_LENGTH = 5'd20;

  localparam [`DGN_DATA_W-1:0] CAPABILITY = {14'd0, {2{ENGINE != 0}}, 4'd0, LANES[3:0], CHANNELS[7:0]};

  // writable global registers, one select bit each
  localparam WRITES = 12;
  localparam WRITE_DATA_TAPS = 0;
  localparam WRITE_PILOT_TAPS = 1;
  localparam WRITE_CODE_LENGTH = 2;
  localparam WRITE_SEC_DATA = 3;
  localparam WRITE_SEC_PILOT = 4;
  localparam WRITE_CODE_NOMINAL = 5;
  localparam WRITE_FIFO_THRESHOLD = 6;
  localparam WRITE_IRQ_STATUS = 7;
  localparam WRITE_IRQ_ENABLE = 8;
  localparam WRITE_RECORD_DROPS = 9;
  localparam WRITE_SAMPLE_DROPS = 10;
  localparam WRITE_DUMP_LOSSES = 11;

  // apb state
  reg     [                  1:0] state_reg;
  reg     [                  1:0] state_next;
  reg                             pready_reg;
  reg                             pready_next;
  reg                             pslverr_reg;
  reg                             pslverr_next;
  reg     [      `DGN_DATA_W-1:0] prdata_n_reg;
  reg     [      `DGN_DATA_W-1:0] prdata_next;
  reg                             pop_reg;
  reg                             pop_next;

  // configuration bus
  reg     [            UNITS-1:0] unit_reg;
  reg     [            UNITS-1:0] unit_next;
  reg                             cfg_write_reg;
  reg     [      `DGN_ADDR_W-1:0] cfg_addr_reg;
  reg     [      `DGN_DATA_W-1:0] cfg_wdata_reg;
  reg     [          TIMER_W-1:0] timer_reg;
  reg     [          TIMER_W-1:0] timer_next;
  reg     [           WRITES-1:0] write_select_reg;
  reg     [           WRITES-1:0] write_target;

  // global registers
  reg     [      `DGN_LFSR_W-1:0] data_taps_a_reg;
  reg     [      `DGN_LFSR_W-1:0] data_taps_b_reg;
  reg     [      `DGN_LFSR_W-1:0] pilot_taps_a_reg;
  reg     [      `DGN_LFSR_W-1:0] pilot_taps_b_reg;
  reg     [      `DGN_CHIP_W-1:0] code_length_reg;
  reg     [      `DGN_CHIP_W-1:0] short_cycle_reg;
  reg     [       `DGN_SEC_W-1:0] sec_data_reg;
  reg     [`DGN_SEC_LENGTH_W-1:0] sec_data_length_reg;
  reg     [       `DGN_SEC_W-1:0] sec_pilot_reg;
  reg     [`DGN_SEC_LENGTH_W-1:0] sec_pilot_length_reg;
  reg     [      `DGN_RATE_W-1:0] code_nominal_reg;
  reg     [ `DGN_OUT_LEVEL_W-1:0] fifo_threshold_reg;

  // decode of the setup cycle
  wire                            setup;
  wire    [      `DGN_ADDR_W-1:0] address;
  wire    [                  3:0] window;
  wire    [     `DGN_CHANNEL_W:0] channel;
  wire                            channel_offset_loop;
  wire                            strobes_full;
  wire    [            UNITS-1:0] unit_select;
  reg                             global_mapped;
  reg                             global_writable;
  reg                             global_legal;
  reg     [      `DGN_DATA_W-1:0] global_data;
  wire    [      `DGN_DATA_W-1:0] write_data;
  wire                            global_window;
  wire                            fifo_read;
  wire                            global_write;
  wire                            cfg_ack;
  wire                            cfg_error;
  reg     [      `DGN_DATA_W-1:0] cfg_rdata;

  wire    [      `DGN_CHIP_W-1:0] write_length;
  wire    [      `DGN_CHIP_W-1:0] write_short_cycle;
  wire    [`DGN_SEC_LENGTH_W-1:0] write_sec_length;
  wire                            code_length_legal;
  wire                            sec_length_legal;

  integer                         unit;

  // An access phase seen in idle is decoded as its own setup, because its
  // setup cycle fell while the port was still in reset.
  assign setup = (state_reg == STATE_IDLE) && s_apb_psel;
  assign address = {s_apb_paddr[`DGN_ADDR_W-1:2], 2'b00};
  assign window = address[`DGN_ADDR_W-1:8];
  assign channel = {1'b0, address[10:7]};
  assign channel_offset_loop = address[6];
  assign strobes_full = s_apb_pstrb == 4'hF;
  assign global_window = window == 4'h0;

  // unit windows
  assign unit_select[UNIT_FRONT] = window == 4'h1;
  assign unit_select[UNIT_ENGINE] = (window == 4'h2) && (ENGINE != 0);
  assign unit_select[UNIT_SEQ] = address[11] && (channel < CHANNEL_LIMIT) && !channel_offset_loop;
  assign unit_select[UNIT_LOOP] = address[11] && (channel < CHANNEL_LIMIT) && channel_offset_loop;

  // field checks
  assign write_length = s_apb_pwdata[13:0];
  assign write_short_cycle = s_apb_pwdata[29:16];
  assign write_sec_length = s_apb_pwdata[28:24];
  assign code_length_legal = (write_length >= MIN_LENGTH) && (write_length <= MAX_LENGTH) &&
      (write_short_cycle != {`DGN_CHIP_W{1'b0}});
  assign sec_length_legal = (write_sec_length != {`DGN_SEC_LENGTH_W{1'b0}}) &&
      (write_sec_length <= MAX_SEC_LENGTH);

  // global window
  always @(*) begin
    global_mapped   = 1'b1;
    global_writable = 1'b0;
    global_legal    = 1'b1;
    global_data     = {`DGN_DATA_W{1'b0}};

    case (address)
      `DGN_REG_ID:           global_data = `DGN_ID_VALUE;
      `DGN_REG_CAPABILITY:   global_data = CAPABILITY;
      `DGN_REG_DATA_TAPS: begin
        global_writable = 1'b1;
        global_data     = {3'd0, data_taps_b_reg, 3'd0, data_taps_a_reg};
      end
      `DGN_REG_PILOT_TAPS: begin
        global_writable = 1'b1;
        global_data     = {3'd0, pilot_taps_b_reg, 3'd0, pilot_taps_a_reg};
      end
      `DGN_REG_CODE_LENGTH: begin
        global_writable = 1'b1;
        global_legal    = code_length_legal;
        global_data     = {2'd0, short_cycle_reg, 2'd0, code_length_reg};
      end
      `DGN_REG_SEC_DATA: begin
        global_writable = 1'b1;
        global_legal    = sec_length_legal;
        global_data     = {3'd0, sec_data_length_reg, 4'd0, sec_data_reg};
      end
      `DGN_REG_SEC_PILOT: begin
        global_writable = 1'b1;
        global_legal    = sec_length_legal;
        global_data     = {3'd0, sec_pilot_length_reg, 4'd0, sec_pilot_reg};
      end
      `DGN_REG_CODE_NOMINAL: begin
        global_writable = 1'b1;
        global_data     = code_nominal_reg;
      end
      `DGN_REG_SAMPLE_POS:   global_data = {16'd0, s_frame_position};
      `DGN_REG_PERIOD_COUNT: global_data = s_frame_period;
      `DGN_REG_IRQ_STATUS: begin
        global_writable = 1'b1;
        global_data     = {{(`DGN_DATA_W - `DGN_IRQ_W) {1'b0}}, irq_status};
      end
      `DGN_REG_IRQ_ENABLE: begin
        global_writable = 1'b1;
        global_data     = {{(`DGN_DATA_W - `DGN_IRQ_W) {1'b0}}, irq_enable};
      end
      `DGN_REG_FIFO_THRESHOLD: begin
        global_writable = 1'b1;
        global_data     = {20'd0, fifo_threshold_reg};
      end
      `DGN_REG_FIFO_DATA:    global_data = fifo_head_data;
      `DGN_REG_FIFO_LEVEL:   global_data = {20'd0, fifo_level};
      `DGN_REG_RECORD_DROPS: begin
        global_writable = 1'b1;
        global_data     = record_drops;
      end
      `DGN_REG_SAMPLE_DROPS: begin
        global_writable = 1'b1;
        global_data     = sample_drops;
      end
      `DGN_REG_DUMP_LOSSES: begin
        global_writable = 1'b1;
        global_data     = dump_losses;
      end
      default:               global_mapped = 1'b0;
    endcase
  end

  always @(*) begin
    write_target = {WRITES{1'b0}};
    case (address)
      `DGN_REG_DATA_TAPS:      write_target[WRITE_DATA_TAPS] = 1'b1;
      `DGN_REG_PILOT_TAPS:     write_target[WRITE_PILOT_TAPS] = 1'b1;
      `DGN_REG_CODE_LENGTH:    write_target[WRITE_CODE_LENGTH] = 1'b1;
      `DGN_REG_SEC_DATA:       write_target[WRITE_SEC_DATA] = 1'b1;
      `DGN_REG_SEC_PILOT:      write_target[WRITE_SEC_PILOT] = 1'b1;
      `DGN_REG_CODE_NOMINAL:   write_target[WRITE_CODE_NOMINAL] = 1'b1;
      `DGN_REG_FIFO_THRESHOLD: write_target[WRITE_FIFO_THRESHOLD] = 1'b1;
      `DGN_REG_IRQ_STATUS:     write_target[WRITE_IRQ_STATUS] = 1'b1;
      `DGN_REG_IRQ_ENABLE:     write_target[WRITE_IRQ_ENABLE] = 1'b1;
      `DGN_REG_RECORD_DROPS:   write_target[WRITE_RECORD_DROPS] = 1'b1;
      `DGN_REG_SAMPLE_DROPS:   write_target[WRITE_SAMPLE_DROPS] = 1'b1;
      `DGN_REG_DUMP_LOSSES:    write_target[WRITE_DUMP_LOSSES] = 1'b1;
      default:                 ;
    endcase
  end

  assign fifo_read = global_window && (address == `DGN_REG_FIFO_DATA) && !s_apb_pwrite;
  // A global write is decoded in the setup cycle and lands in the access
  // cycle, so no path runs from the bus through the decode into a counter.
  assign write_data = cfg_wdata_reg;
  assign global_write = setup && global_window && global_mapped && s_apb_pwrite &&
      strobes_full && global_writable && global_legal;

  // selected unit's answer
  always @(*) begin
    cfg_rdata = {`DGN_DATA_W{1'b0}};
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      if (unit_reg[unit]) begin
        cfg_rdata = cfg_rdata | m_cfg_rdata[unit*`DGN_DATA_W+:`DGN_DATA_W];
      end
    end
  end

  assign cfg_ack   = |(m_cfg_ack & unit_reg);
  assign cfg_error = |(m_cfg_error & unit_reg);

  // transfer control
  always @(*) begin
    state_next     = state_reg;
    pready_next    = 1'b0;
    pslverr_next   = 1'b0;
    prdata_next    = {`DGN_DATA_W{1'b0}};
    pop_next       = 1'b0;
    unit_next      = unit_reg;
    timer_next     = timer_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (setup) begin
          prdata_next = {`DGN_DATA_W{1'b0}};
          if (s_apb_pwrite && !strobes_full) begin
            pready_next  = 1'b1;
            pslverr_next = 1'b1;
            state_next   = STATE_DONE;
          end else if (unit_select != {UNITS{1'b0}}) begin
            unit_next  = unit_select;
            timer_next = {TIMER_W{1'b0}};
            state_next = STATE_UNIT;
          end else if (fifo_read && (fifo_level != {`DGN_OUT_LEVEL_W{1'b0}})) begin
            if (fifo_head_valid) begin
              pready_next = 1'b1;
              prdata_next = fifo_head_data;
              pop_next    = 1'b1;
              state_next  = STATE_DONE;
            end else begin
              state_next = STATE_FIFO;
            end
          end else begin
            pready_next = 1'b1;
            pslverr_next = !(global_window && global_mapped) ||
                (s_apb_pwrite ? !(global_writable && global_legal) : fifo_read);
            if (!s_apb_pwrite && !pslverr_next) begin
              prdata_next = global_data;
            end
            state_next = STATE_DONE;
          end
        end
      end

      STATE_UNIT: begin
        if (cfg_ack || (timer_reg == CFG_TIMEOUT - 1'b1)) begin
          pready_next  = 1'b1;
          pslverr_next = !cfg_ack || cfg_error;
          if (cfg_ack && !cfg_error && !cfg_write_reg) begin
            prdata_next = cfg_rdata;
          end
          unit_next  = {UNITS{1'b0}};
          state_next = STATE_DONE;
        end else begin
          timer_next = timer_reg + 1'b1;
        end
      end

      STATE_FIFO: begin
        if (fifo_head_valid) begin
          pready_next = 1'b1;
          prdata_next = fifo_head_data;
          pop_next    = 1'b1;
          state_next  = STATE_DONE;
        end
      end

      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      pready_reg       <= 1'b0;
      pslverr_reg      <= 1'b0;
      prdata_n_reg     <= {`DGN_DATA_W{1'b1}};
      pop_reg          <= 1'b0;
      unit_reg         <= {UNITS{1'b0}};
      cfg_write_reg    <= 1'b0;
      cfg_addr_reg     <= {`DGN_ADDR_W{1'b0}};
      cfg_wdata_reg    <= {`DGN_DATA_W{1'b0}};
      timer_reg        <= {TIMER_W{1'b0}};
      write_select_reg <= {WRITES{1'b0}};
    end else begin
      state_reg        <= state_next;
      pready_reg       <= pready_next;
      pslverr_reg      <= pslverr_next;
      prdata_n_reg     <= ~prdata_next;
      pop_reg          <= pop_next;
      unit_reg         <= unit_next;
      // APB holds these through the access phase, so they copy the bus every
      // clock instead of holding from the setup cycle
      cfg_write_reg    <= s_apb_pwrite;
      cfg_addr_reg     <= address;
      cfg_wdata_reg    <= s_apb_pwdata;
      timer_reg        <= timer_next;
      write_select_reg <= global_write ? write_target : {WRITES{1'b0}};
    end
  end

  // global register writes
  always @(posedge clk) begin
    if (!rst_n) begin
      data_taps_a_reg      <= RESET_TAPS_A;
      data_taps_b_reg      <= RESET_TAPS_B;
      pilot_taps_a_reg     <= RESET_TAPS_A;
      pilot_taps_b_reg     <= RESET_TAPS_B;
      code_length_reg      <= RESET_LENGTH;
      short_cycle_reg      <= RESET_SHORT_CYCLE;
      sec_data_reg         <= RESET_SEC_DATA;
      sec_data_length_reg  <= RESET_SEC_DATA_LENGTH;
      sec_pilot_reg        <= RESET_SEC_PILOT;
      sec_pilot_length_reg <= RESET_SEC_PILOT_LENGTH;
      code_nominal_reg     <= RESET_CODE_NOMINAL;
      fifo_threshold_reg   <= RESET_FIFO_THRESHOLD;
    end else begin
      if (write_select_reg[WRITE_DATA_TAPS]) begin
        data_taps_a_reg <= write_data[12:0];
        data_taps_b_reg <= write_data[28:16];
      end
      if (write_select_reg[WRITE_PILOT_TAPS]) begin
        pilot_taps_a_reg <= write_data[12:0];
        pilot_taps_b_reg <= write_data[28:16];
      end
      if (write_select_reg[WRITE_CODE_LENGTH]) begin
        code_length_reg <= write_data[13:0];
        short_cycle_reg <= write_data[29:16];
      end
      if (write_select_reg[WRITE_SEC_DATA]) begin
        sec_data_reg        <= write_data[19:0];
        sec_data_length_reg <= write_data[28:24];
      end
      if (write_select_reg[WRITE_SEC_PILOT]) begin
        sec_pilot_reg        <= write_data[19:0];
        sec_pilot_length_reg <= write_data[28:24];
      end
      if (write_select_reg[WRITE_CODE_NOMINAL]) code_nominal_reg <= write_data;
      if (write_select_reg[WRITE_FIFO_THRESHOLD]) fifo_threshold_reg <= write_data[11:0];
    end
  end

  // outputs
  // read data is registered inverted, so the flops' inverted outputs drive the
  // port without an inverter on every bit
  assign s_apb_prdata       = ~prdata_n_reg;
  assign s_apb_pready       = pready_reg;
  assign s_apb_pslverr      = pslverr_reg;

  assign m_cfg_valid        = unit_reg;
  assign m_cfg_write        = cfg_write_reg;
  assign m_cfg_addr         = cfg_addr_reg;
  assign m_cfg_wdata        = cfg_wdata_reg;

  assign irq_status_write   = write_select_reg[WRITE_IRQ_STATUS];
  assign irq_enable_write   = write_select_reg[WRITE_IRQ_ENABLE];
  assign record_drops_clear = write_select_reg[WRITE_RECORD_DROPS];
  assign sample_drops_clear = write_select_reg[WRITE_SAMPLE_DROPS];
  assign dump_losses_clear  = write_select_reg[WRITE_DUMP_LOSSES];
  assign fifo_pop           = pop_reg;

  assign data_taps_a        = data_taps_a_reg;
  assign data_taps_b        = data_taps_b_reg;
  assign pilot_taps_a       = pilot_taps_a_reg;
  assign pilot_taps_b       = pilot_taps_b_reg;
  assign code_length        = code_length_reg;
  assign short_cycle        = short_cycle_reg;
  assign sec_data           = sec_data_reg;
  assign sec_data_length    = sec_data_length_reg;
  assign sec_pilot          = sec_pilot_reg;
  assign sec_pilot_length   = sec_pilot_length_reg;
  assign code_nominal       = code_nominal_reg;
  assign fifo_threshold     = fifo_threshold_reg;

endmodule
