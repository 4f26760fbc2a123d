module dgn_sample_fifo #(
    parameter WIDTH = 9
) (
    input wire fe_clk,
    input wire fe_rst_n,
    input wire fe_rst_raw_n,
    input wire core_clk,
    input wire core_rst_n,
    input wire core_rst_raw_n,

    input wire             s_write_valid,
    input wire [WIDTH-1:0] s_write_data,

    output wire             m_read_valid,
    input  wire             m_read_ready,
    output wire [WIDTH-1:0] m_read_data,

    output wire drop_event,
    output wire gap_event
);

  localparam DEPTH = 8;
  localparam INDEX_W = 3;
  localparam POINTER_W = INDEX_W + 1;

  localparam [1:0] FE_RUN = 2'd0;
  localparam [1:0] FE_HOLD = 2'd1;
  localparam [1:0] FE_ACKED = 2'd2;
  localparam [1:0] FE_DONE = 2'd3;

  localparam [2:0] CORE_RUN = 3'd0;
  localparam [2:0] CORE_REQUEST = 3'd1;
  localparam [2:0] CORE_ZERO = 3'd2;
  localparam [2:0] CORE_RELEASE = 3'd3;
  localparam [2:0] CORE_DONE = 3'd4;

  // core state seen by the front end
  reg                  core_request_reg;
  reg  [POINTER_W-1:0] read_gray_reg;
  wire                 core_raw_sync_n;
  wire                 core_request_seen;
  wire [POINTER_W-1:0] read_gray_seen;

  dgn_reset_sync u_core_raw_sync (
      .clk      (fe_clk),
      .rst_in_n (core_rst_raw_n),
      .rst_out_n(core_raw_sync_n)
  );

  // these synchronizers run through the front-end reset, so a flush can
  // finish while the front end is still held in reset

  dgn_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_core_request_sync (
      .clk  (fe_clk),
      .rst_n(1'b1),
      .d    (core_request_reg),
      .q    (core_request_seen)
  );

  dgn_sync #(
      .WIDTH      (POINTER_W),
      .RESET_VALUE({POINTER_W{1'b0}})
  ) u_read_pointer_sync (
      .clk  (fe_clk),
      .rst_n(1'b1),
      .d    (read_gray_reg),
      .q    (read_gray_seen)
  );

  // write side
  reg core_raw_seen_reg;
  reg [1:0] fe_state_reg;
  reg [1:0] fe_state_next;
  reg [1:0] fe_reset_state;
  reg fe_request_reg;
  reg fe_ack_reg;
  reg [POINTER_W-1:0] write_binary_reg;
  reg [POINTER_W-1:0] write_gray_reg;
  reg drop_toggle_reg;
  reg [WIDTH-1:0] storage_reg[0:DEPTH-1];

  wire [POINTER_W-1:0] write_binary_next = write_binary_reg + 1'b1;
  wire [POINTER_W-1:0] write_gray_next = write_binary_next ^ (write_binary_next >> 1);
  wire full = write_gray_reg == {~read_gray_seen[POINTER_W-1:POINTER_W-2],
                                 read_gray_seen[POINTER_W-3:0]};
  wire write_open = (fe_state_reg == FE_RUN) && !core_raw_seen_reg && !core_request_seen;
  wire write_enable = s_write_valid && write_open && !full;
  wire write_drop = s_write_valid && write_open && full;

  always @* begin
    fe_state_next = fe_state_reg;
    case (fe_state_reg)
      FE_RUN: if (core_request_seen) fe_state_next = FE_HOLD;
      FE_HOLD: if (core_request_seen) fe_state_next = FE_ACKED;
      FE_ACKED: if (!core_request_seen) fe_state_next = FE_DONE;
      FE_DONE:
      if (core_request_seen) fe_state_next = FE_ACKED;
      else if (read_gray_seen == {POINTER_W{1'b0}}) fe_state_next = FE_RUN;
      default: fe_state_next = FE_HOLD;
    endcase
  end

  // the reset holds the write side but lets the flush move on
  always @* begin
    if (core_request_seen) fe_reset_state = FE_ACKED;
    else if (fe_state_reg == FE_ACKED || fe_state_reg == FE_DONE) fe_reset_state = FE_DONE;
    else fe_reset_state = FE_HOLD;
  end

  wire [1:0] fe_state_new = fe_rst_n ? fe_state_next : fe_reset_state;

  always @(posedge fe_clk) begin
    fe_state_reg   <= fe_state_new;
    fe_request_reg <= fe_state_new == FE_HOLD;
    fe_ack_reg     <= fe_state_new == FE_ACKED;
  end

  // The core reset reaches the write enables only through this flop. Its
  // synchronizer clears asynchronously, and a clear that met a pointer's
  // edge could move the binary pointer without its Gray copy.
  always @(posedge fe_clk) begin
    core_raw_seen_reg <= !core_raw_sync_n;
  end

  // write pointer and drop toggle are cleared only under the core's request
  always @(posedge fe_clk) begin
    if (fe_state_new == FE_ACKED) begin
      write_binary_reg <= {POINTER_W{1'b0}};
      write_gray_reg   <= {POINTER_W{1'b0}};
      drop_toggle_reg  <= 1'b0;
    end else begin
      if (write_enable) begin
        write_binary_reg <= write_binary_next;
        write_gray_reg   <= write_gray_next;
      end
      if (write_drop) drop_toggle_reg <= !drop_toggle_reg;
    end
  end

  always @(posedge fe_clk) begin
    if (write_enable) storage_reg[write_binary_reg[INDEX_W-1:0]] <= s_write_data;
  end

  // front-end state seen by the core, tracked through a core reset
  wire                 fe_raw_sync_n;
  wire                 fe_request_seen;
  wire                 fe_ack_seen;
  wire                 drop_toggle_seen;
  wire [POINTER_W-1:0] write_gray_seen;

  dgn_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_fe_raw_sync (
      .clk  (core_clk),
      .rst_n(1'b1),
      .d    (fe_rst_raw_n),
      .q    (fe_raw_sync_n)
  );

  dgn_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_fe_handshake_sync (
      .clk  (core_clk),
      .rst_n(1'b1),
      .d    ({fe_request_reg, fe_ack_reg}),
      .q    ({fe_request_seen, fe_ack_seen})
  );

  dgn_sync #(
      .WIDTH      (POINTER_W + 1),
      .RESET_VALUE({(POINTER_W + 1) {1'b0}})
  ) u_write_pointer_sync (
      .clk  (core_clk),
      .rst_n(1'b1),
      .d    ({drop_toggle_reg, write_gray_reg}),
      .q    ({drop_toggle_seen, write_gray_seen})
  );

  wire fe_raw_seen = !fe_raw_sync_n;
  wire fe_trigger = fe_raw_seen || fe_request_seen;

  // read side
  reg core_reset_reg;
  reg [2:0] core_state_reg;
  reg [2:0] core_state_next;
  reg write_zero_reg;
  reg skip_reg;
  reg [POINTER_W-1:0] skip_gray_reg;
  reg drop_seen_reg;
  reg drop_event_reg;
  reg gap_event_reg;
  reg [POINTER_W-1:0] read_binary_reg;

  wire write_zero = write_gray_seen == {POINTER_W{1'b0}};
  wire empty = read_gray_reg == write_gray_seen;
  wire [POINTER_W-1:0] read_binary_next = read_binary_reg + 1'b1;
  wire [POINTER_W-1:0] read_gray_next = read_binary_next ^ (read_binary_next >> 1);
  wire read_run = !core_reset_reg && (core_state_reg == CORE_RUN) && !fe_trigger;
  wire read_open = read_run && !skip_reg;
  wire skip_done = read_gray_reg == skip_gray_reg;
  wire skip_step = read_run && skip_reg && !skip_done && !empty;
  wire pop = m_read_ready && m_read_valid;
  wire read_zero = !core_reset_reg && (core_state_next == CORE_ZERO);
  wire events_open = !core_reset_reg && (core_state_reg != CORE_REQUEST) &&
      (core_state_reg != CORE_ZERO);

  always @* begin
    core_state_next = core_state_reg;
    case (core_state_reg)
      CORE_RUN: if (fe_trigger) core_state_next = CORE_REQUEST;
      CORE_REQUEST: if (fe_ack_seen && !core_reset_reg) core_state_next = CORE_ZERO;
      CORE_ZERO: if (write_zero && write_zero_reg) core_state_next = CORE_RELEASE;
      CORE_RELEASE: if (!fe_ack_seen) core_state_next = fe_trigger ? CORE_DONE : CORE_RUN;
      CORE_DONE:
      if (fe_request_seen) core_state_next = CORE_REQUEST;
      else if (!fe_raw_seen) core_state_next = CORE_RUN;
      default: core_state_next = CORE_REQUEST;
    endcase
  end

  // the read side takes the core reset through a flop too
  always @(posedge core_clk) begin
    core_reset_reg <= !core_rst_n;
  end

  // The flush runs on through a core reset, but holds its request there so
  // the read pointer is cleared only out of reset, and starts again only
  // when the front end is in reset too, as at power-up. A core reset alone
  // keeps both pointers, so the front end writes again without a handshake.
  always @(posedge core_clk) begin
    if (core_reset_reg && fe_raw_seen) begin
      core_state_reg   <= CORE_REQUEST;
      core_request_reg <= 1'b1;
    end else begin
      core_state_reg   <= core_state_next;
      core_request_reg <= (core_state_next == CORE_REQUEST) || (core_state_next == CORE_ZERO);
    end
  end

  // what was written before a core reset ended is skipped, not read
  always @(posedge core_clk) begin
    if (core_reset_reg) begin
      skip_reg      <= 1'b1;
      skip_gray_reg <= write_gray_seen;
    end else if (read_zero || (read_run && skip_done)) begin
      skip_reg <= 1'b0;
    end
  end

  always @(posedge core_clk) begin
    write_zero_reg <= write_zero;
    drop_seen_reg  <= drop_toggle_seen;
    if (core_reset_reg) begin
      drop_event_reg <= 1'b0;
      gap_event_reg  <= 1'b0;
    end else begin
      drop_event_reg <= events_open && (drop_toggle_seen != drop_seen_reg);
      gap_event_reg  <= (core_state_reg == CORE_RUN) && fe_trigger;
    end
  end

  // read pointer is cleared only while the front end holds its acknowledge
  always @(posedge core_clk) begin
    if (read_zero) begin
      read_binary_reg <= {POINTER_W{1'b0}};
      read_gray_reg   <= {POINTER_W{1'b0}};
    end else if (pop || skip_step) begin
      read_binary_reg <= read_binary_next;
      read_gray_reg   <= read_gray_next;
    end
  end

  assign m_read_valid = read_open && !empty;
  assign m_read_data  = storage_reg[read_binary_reg[INDEX_W-1:0]];
  assign drop_event   = drop_event_reg;
  assign gap_event    = gap_event_reg;

endmodule
