module dgn_sample_fifo_formal #(
    parameter MIN_RATIO = 3,
    parameter RESET_CLOCKS = 8
) (
    input wire fe_clk,
    input wire core_clk,
    input wire fe_pin_request,
    input wire core_pin_request,
    input wire write_valid,
    input wire read_ready,
    input wire choose
);

  localparam WIDTH = 2;
  localparam [WIDTH-1:0] WORD_PLAIN = 2'd0;
  localparam [WIDTH-1:0] WORD_A = 2'd1;
  localparam [WIDTH-1:0] WORD_B = 2'd2;
  localparam QUIET_CLOCKS = 3;
  localparam COUNT_W = 4;

  localparam [2:0] CORE_RELEASE = 3'd3;
  localparam [1:0] FE_ACKED = 2'd2;

  // Each clock input marks a rising edge of that clock in the step, and
  // every step has one, so no step is spent on a falling edge.
  always @* begin
    assume (fe_clk || core_clk);
  end

  // reset pins, each moved just after an edge of its own clock
  reg fe_pin_reg = 1'b0;
  reg core_pin_reg = 1'b0;
  reg [COUNT_W-1:0] fe_low_count_reg = {COUNT_W{1'b0}};

  always @(posedge fe_clk) begin
    fe_pin_reg <= fe_pin_request;
    if (fe_pin_reg) fe_low_count_reg <= {COUNT_W{1'b0}};
    else if (fe_low_count_reg != {COUNT_W{1'b1}}) fe_low_count_reg <= fe_low_count_reg + 1'b1;
  end

  always @* begin
    if (fe_clk && !fe_pin_reg && (fe_low_count_reg < RESET_CLOCKS - 1)) assume (!fe_pin_request);
  end

  // at power-up the core stays in reset until the front end has been reset
  reg powered_reg = 1'b0;

  always @(posedge fe_clk) begin
    if (!fe_pin_reg && (fe_low_count_reg >= RESET_CLOCKS - 1)) powered_reg <= 1'b1;
  end

  always @(posedge core_clk) begin
    core_pin_reg <= core_pin_request;
  end

  always @* begin
    if (core_clk && !powered_reg) assume (!core_pin_request);
  end

  // Once low, the core pin stays low over a front-end edge after the one
  // it may have met as it fell. The marks differ from the fall until then.
  reg core_fall_mark_reg = 1'b0;
  reg fe_fall_mark_reg = 1'b0;

  always @(posedge core_clk) begin
    if (core_pin_reg && !core_pin_request) core_fall_mark_reg <= !core_fall_mark_reg;
  end

  always @(posedge fe_clk) begin
    if (!core_pin_reg) fe_fall_mark_reg <= core_fall_mark_reg;
  end

  always @* begin
    if (core_clk && !core_pin_reg && core_pin_request)
      assume ((fe_fall_mark_reg == core_fall_mark_reg) || fe_clk);
  end

  wire fe_rst_n;
  wire core_rst_n;

  // The trace starts after one edge of each clock in the power-up reset, so
  // the FIFO's own flops of the core reset start set.
  reg fe_edge_seen_reg = 1'b0;
  reg core_edge_seen_reg = 1'b0;

  always @(posedge fe_clk) begin
    fe_edge_seen_reg <= 1'b1;
  end

  always @(posedge core_clk) begin
    core_edge_seen_reg <= 1'b1;
  end

  always @* begin
    if (!fe_edge_seen_reg) assume (u_fifo.core_raw_seen_reg);
    if (!core_edge_seen_reg) assume (u_fifo.core_reset_reg);
  end

  dgn_reset_sync u_fe_reset_sync (
      .clk      (fe_clk),
      .rst_in_n (fe_pin_reg),
      .rst_out_n(fe_rst_n)
  );

  dgn_reset_sync u_core_reset_sync (
      .clk      (core_clk),
      .rst_in_n (core_pin_reg),
      .rst_out_n(core_rst_n)
  );

`ifdef SAMPLE_HAZARD
  // The core pin falls at the end of a step with a core edge. A flop whose
  // input logic the falling net reaches may miss the fall at an edge of
  // that step (dgn_sample_fifo_hazard.tcl).
  wire core_pin_falls = core_clk && core_pin_reg && !core_pin_request;
  (* keep *) wire hazard_fe = core_pin_falls && u_fifo.core_raw_sync_n;
  (* keep *) wire hazard_core = core_pin_falls && core_rst_n;
`endif

  // writer, two marked words among plain ones
  reg sent_a_reg = 1'b0;
  reg sent_b_reg = 1'b0;

  wire [WIDTH-1:0] word = !choose ? WORD_PLAIN :
      !sent_a_reg ? WORD_A : !sent_b_reg ? WORD_B : WORD_PLAIN;

  wire read_valid;
  wire [WIDTH-1:0] read_data;

  dgn_sample_fifo #(
      .WIDTH(WIDTH)
  ) u_fifo (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .fe_rst_raw_n  (fe_pin_reg),
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .core_rst_raw_n(core_pin_reg),
      .s_write_valid (write_valid),
      .s_write_data  (word),
      .m_read_valid  (read_valid),
      .m_read_ready  (read_ready),
      .m_read_data   (read_data),
      .drop_event    (),
      .gap_event     ()
  );

  // a word taken while the core is in reset is discarded, not read
  wire written = u_fifo.write_enable;
  wire write_a = written && (word == WORD_A);
  wire write_b = written && (word == WORD_B);
  wire pop = read_valid && read_ready && core_rst_n;

  // reset activity as each domain sees it
  wire fe_activity = !fe_pin_reg || !fe_rst_n || !core_pin_reg || !core_rst_n;
  wire core_activity = !core_pin_reg || !core_rst_n;

  // core activity is kept until the front end has had an edge to see it
  reg  fe_tick_reg = 1'b0;
  reg  fe_tick_seen_reg = 1'b0;
  reg  core_recent_reg = 1'b1;

  always @(posedge fe_clk) begin
    fe_tick_reg <= !fe_tick_reg;
  end

  always @(posedge core_clk) begin
    fe_tick_seen_reg <= fe_tick_reg;
    if (fe_tick_seen_reg != fe_tick_reg) core_recent_reg <= core_activity;
    else core_recent_reg <= core_recent_reg || core_activity;
  end

  // at least MIN_RATIO core edges in every front-end period, at any phase
  reg [COUNT_W-1:0] core_edges_reg = {COUNT_W{1'b0}};

  always @(posedge core_clk) begin
    if (fe_tick_seen_reg != fe_tick_reg) core_edges_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    else if (core_edges_reg != {COUNT_W{1'b1}}) core_edges_reg <= core_edges_reg + 1'b1;
  end

  always @* begin
    if (fe_clk) assume ((fe_tick_seen_reg == fe_tick_reg) && (core_edges_reg >= MIN_RATIO));
  end

  // front-end clocks since the last reset activity
  reg [COUNT_W-1:0] quiet_reg = {COUNT_W{1'b0}};

  always @(posedge fe_clk) begin
    if (fe_activity || core_recent_reg) quiet_reg <= {COUNT_W{1'b0}};
    else if (quiet_reg != {COUNT_W{1'b1}}) quiet_reg <= quiet_reg + 1'b1;
  end

  // history of word A
  reg a_protected_reg = 1'b0;
  reg a_in_reset_reg = 1'b0;
  reg a_fe_disturbed_reg = 1'b0;
  reg a_core_disturbed_reg = 1'b0;
  reg a_core_reset_reg = 1'b0;
  reg a_fe_reset_seen_reg = 1'b0;
  reg fe_low_after_a_reg = 1'b0;

  always @(posedge fe_clk) begin
    if (write_a) sent_a_reg <= 1'b1;
    if (write_b) sent_b_reg <= 1'b1;
    if (write_a) a_protected_reg <= !fe_activity && !core_recent_reg && (quiet_reg >= QUIET_CLOCKS);
    if (write_a && !fe_pin_reg) a_in_reset_reg <= 1'b1;
    if ((sent_a_reg || write_a) && fe_activity) a_fe_disturbed_reg <= 1'b1;
  end

  // marks a low pin whose reset began at or after the write of A
  always @(posedge fe_clk) begin
    if (fe_pin_request) fe_low_after_a_reg <= 1'b0;
    else if (fe_pin_reg) fe_low_after_a_reg <= sent_a_reg || write_a;
  end

  // the core's view of that pin, as its synchronizer has it
  reg fe_view1_reg = 1'b0;
  reg fe_view2_reg = 1'b0;

  always @(posedge core_clk) begin
    fe_view1_reg <= fe_low_after_a_reg && !fe_pin_reg;
    fe_view2_reg <= fe_view1_reg;
  end

  always @(posedge core_clk) begin
    if (sent_a_reg && core_activity) a_core_disturbed_reg <= 1'b1;
    if (sent_a_reg && !core_rst_n) a_core_reset_reg <= 1'b1;
    if (fe_view2_reg) a_fe_reset_seen_reg <= 1'b1;
  end

  // reads
  reg read_a_reg = 1'b0;
  reg read_b_reg = 1'b0;

  always @(posedge core_clk) begin
    if (pop && (read_data == WORD_A)) read_a_reg <= 1'b1;
    if (pop && (read_data == WORD_B)) read_b_reg <= 1'b1;
  end

  // flush phases as the bound checker tracks them
  reg [1:0] flush_phase_reg;
  wire trigger = u_fifo.fe_trigger;

  always @(posedge core_clk) begin
    if (!core_rst_n && trigger) flush_phase_reg <= 2'd1;
    else begin
      case (flush_phase_reg)
        2'd0: if (trigger) flush_phase_reg <= 2'd1;
        2'd1: if (u_fifo.fe_ack_seen) flush_phase_reg <= 2'd2;
        2'd2: if (!u_fifo.fe_ack_seen) flush_phase_reg <= 2'd3;
        default:
        if (u_fifo.fe_request_seen) flush_phase_reg <= 2'd1;
        else if (!trigger) flush_phase_reg <= 2'd0;
      endcase
    end
  end

`ifdef SAMPLE_WORDS
  // marked words: none invented, repeated, reordered, kept past a reset or lost
  always @* begin
    if (core_clk && pop && (read_data == WORD_A)) begin
      assert (sent_a_reg);
      assert (!read_a_reg);
      assert (!read_b_reg);
      assert (!a_in_reset_reg);
      assert (!a_core_reset_reg);
      assert (!a_fe_reset_seen_reg);
    end
    if (core_clk && pop && (read_data == WORD_B)) begin
      assert (sent_b_reg);
      assert (!read_b_reg);
    end
    if (core_clk && pop && (read_data == WORD_B) && a_protected_reg && !a_fe_disturbed_reg &&
        !a_core_disturbed_reg) begin
      assert (read_a_reg);
    end
  end
`endif

`ifdef SAMPLE_POINTERS
  reg core_pin_at_fe_reg = 1'b0;

  always @(posedge fe_clk) begin
    core_pin_at_fe_reg <= core_pin_reg;
  end

  // no read or skip while empty, no write while full or after the first
  // front-end edge of a core reset, pointers cleared only under the handshake
  always @* begin
    if (core_clk && core_rst_n) assert (!(pop && u_fifo.empty));
    if (core_clk) assert (!(u_fifo.skip_step && u_fifo.empty));
    if (core_clk) assert (!(u_fifo.read_zero && !u_fifo.fe_ack_seen));
  end

  always @* begin
    if (fe_clk && fe_rst_n) assert (!(written && u_fifo.full));
    if (fe_clk) assert (!(written && !core_pin_reg && !core_pin_at_fe_reg));
    if (fe_clk) assert (!((u_fifo.fe_state_new == FE_ACKED) && !u_fifo.core_request_seen));
  end
`endif

`ifdef SAMPLE_FLUSH
  // no read from a peer reset to the end of its flush
  always @* begin
    if (core_clk && core_rst_n) assert (!(pop && ((flush_phase_reg != 2'd0) || trigger)));
  end
`endif

`ifdef SAMPLE_REACH_FLUSH
  // must fail: a flush runs to its release
  always @* begin
    if (core_clk && core_rst_n) assert (u_fifo.core_state_reg != CORE_RELEASE);
  end
`endif

`ifdef SAMPLE_REACH_ORDER
  // must fail: a protected pair of marked words read in order
  always @* begin
    if (core_clk) assert (!(pop && (read_data == WORD_B) && read_a_reg && a_protected_reg));
  end
`endif

endmodule
