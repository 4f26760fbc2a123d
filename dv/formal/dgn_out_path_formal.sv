`include "dgn_defs.vh"

module dgn_out_path_formal #(
    parameter SOURCES = 3,
    parameter DEPTH   = 8,
    parameter ADDR_W  = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [SOURCES-1:0] start,
    input wire [SOURCES-1:0] stall,
    input wire [SOURCES*4-1:0] length_choice,
    input wire [SOURCES*4-1:0] value_choice,
    input wire pop_request,
    input wire choose,

    input wire [`DGN_IRQ_W-1:0] other_events,
    input wire status_write,
    input wire enable_write,
    input wire [`DGN_IRQ_W-1:0] irq_write_data,
    input wire record_drops_clear
);

  localparam DATA_W = `DGN_DATA_W;
  localparam LEVEL_W = `DGN_OUT_LEVEL_W;
  localparam LENGTH_W = 7;
  localparam LONGEST = 9;
  localparam [LEVEL_W-1:0] CAPACITY = DEPTH;

  // reset in the first clock
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!started_reg) assume (!rst_n);
  end

  // record sources, whole records with a zero sequence field
  reg [SOURCES-1:0] valid_reg;
  reg [SOURCES-1:0] last_reg;
  reg [SOURCES*DATA_W-1:0] data_reg;
  reg [SOURCES*LENGTH_W-1:0] remaining_reg;
  reg [SOURCES-1:0] at_header_reg;
  wire [SOURCES-1:0] ready;

  integer source;

  always @(posedge clk) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      assume (length_choice[source*4+:4] <= LONGEST);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {SOURCES{1'b0}};
      last_reg      <= {SOURCES{1'b0}};
      data_reg      <= {(SOURCES * DATA_W) {1'b0}};
      remaining_reg <= {(SOURCES * LENGTH_W) {1'b0}};
      at_header_reg <= {SOURCES{1'b0}};
    end else begin
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (!valid_reg[source] || ready[source]) begin
          if (remaining_reg[source*LENGTH_W+:LENGTH_W] != {LENGTH_W{1'b0}}) begin
            valid_reg[source] <= !stall[source];
            at_header_reg[source] <= 1'b0;
            if (!stall[source]) begin
              data_reg[source*DATA_W+:DATA_W] <= {{(DATA_W - 4) {1'b0}}, value_choice[source*4+:4]};
              last_reg[source] <= remaining_reg[source*LENGTH_W+:LENGTH_W] == 7'd1;
              remaining_reg[source*LENGTH_W+:LENGTH_W] <=
                  remaining_reg[source*LENGTH_W+:LENGTH_W] - 1'b1;
            end
          end else begin
            valid_reg[source] <= start[source];
            at_header_reg[source] <= start[source];
            if (start[source]) begin
              data_reg[source*DATA_W+:DATA_W] <= {
                value_choice[source*4+:4], 5'd0, 3'd0, length_choice[source*4+:4], 16'd0
              };
              last_reg[source] <= length_choice[source*4+:4] == 4'd0;
              remaining_reg[source*LENGTH_W+:LENGTH_W] <= {3'd0, length_choice[source*4+:4]};
            end
          end
        end
      end
    end
  end

  // the units
  wire                   fifo_write;
  wire [     DATA_W-1:0] fifo_write_data;
  wire                   record_drop;
  wire [    LEVEL_W-1:0] level;
  wire [    LEVEL_W-1:0] room;
  wire                   head_valid;
  wire [     DATA_W-1:0] head_data;
  wire [ `DGN_IRQ_W-1:0] irq_status;
  wire [`DGN_DATA_W-1:0] record_drops;
  wire                   pop = pop_request && head_valid;

  dgn_record_arbiter #(
      .SOURCES(SOURCES)
  ) u_arbiter (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rec_valid    (valid_reg),
      .s_rec_ready    (ready),
      .s_rec_data     (data_reg),
      .s_rec_last     (last_reg),
      .fifo_room      (room),
      .fifo_write     (fifo_write),
      .fifo_write_data(fifo_write_data),
      .record_drop    (record_drop)
  );

  dgn_out_fifo #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (fifo_write),
      .write_data(fifo_write_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .level     (level),
      .room      (room)
  );

  wire [`DGN_IRQ_W-1:0] events = (other_events & ~(1 << `DGN_IRQ_FIFO_OVERFLOW)) |
      ({{(`DGN_IRQ_W - 1) {1'b0}}, record_drop} << `DGN_IRQ_FIFO_OVERFLOW);

  dgn_irq #(
      .LANES(1)
  ) u_irq (
      .clk               (clk),
      .rst_n             (rst_n),
      .events            (events),
      .status_write      (status_write),
      .enable_write      (enable_write),
      .write_data        (irq_write_data),
      .status            (irq_status),
      .enable            (),
      .irq               (),
      .record_drop       (record_drop),
      .sample_drop       (1'b0),
      .dump_overrun      (1'b0),
      .record_drops_clear(record_drops_clear),
      .sample_drops_clear(1'b0),
      .dump_losses_clear (1'b0),
      .record_drops      (record_drops),
      .sample_drops      (),
      .dump_losses       ()
  );

  // record model
  reg                 in_record_reg;
  reg                 dropping_reg;
  reg  [ SOURCES-1:0] owner_reg;
  reg  [LENGTH_W-1:0] remaining_words_reg;
  reg  [        15:0] sequence_reg;

  wire [ SOURCES-1:0] taken = valid_reg & ready;
  wire                header = (taken != {SOURCES{1'b0}}) && !in_record_reg;

  reg  [  DATA_W-1:0] word;
  reg                 last;

  always @* begin
    word = {DATA_W{1'b0}};
    last = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (taken[source]) begin
        word = data_reg[source*DATA_W+:DATA_W];
        last = last_reg[source];
      end
    end
  end

  wire [LENGTH_W-1:0] length = word[`DGN_RECORD_LENGTH];
  // a word on its way to the fifo counts as used
  wire [LEVEL_W:0] needed = {1'b0, level} + {{LEVEL_W{1'b0}}, fifo_write} +
      {{(LEVEL_W - LENGTH_W + 1) {1'b0}}, length} + 1'b1;
  wire fits = needed <= {1'b0, CAPACITY};

  always @(posedge clk) begin
    if (!rst_n) begin
      in_record_reg       <= 1'b0;
      dropping_reg        <= 1'b0;
      owner_reg           <= {SOURCES{1'b0}};
      remaining_words_reg <= {LENGTH_W{1'b0}};
      sequence_reg        <= 16'd0;
    end else if (taken != {SOURCES{1'b0}}) begin
      if (header) begin
        in_record_reg       <= !last;
        dropping_reg        <= !fits;
        owner_reg           <= taken;
        remaining_words_reg <= length;
        if (fits) sequence_reg <= sequence_reg + 1'b1;
      end else begin
        in_record_reg       <= !last;
        remaining_words_reg <= remaining_words_reg - 1'b1;
      end
    end
  end

  // the write stage trails the model by one clock
  reg expected_write_reg;
  reg expected_drop_reg;
  reg [DATA_W-1:0] expected_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_write_reg <= 1'b0;
      expected_drop_reg  <= 1'b0;
      expected_data_reg  <= {DATA_W{1'b0}};
    end else begin
      expected_write_reg <= header ? fits : (taken != {SOURCES{1'b0}}) && !dropping_reg;
      expected_drop_reg  <= header && !fits;
      expected_data_reg  <= header ? {word[DATA_W-1:16], sequence_reg} : word;
    end
  end

  // one clock of history
  reg past_valid_reg = 1'b0;
  reg past_drop_reg;
  reg past_write_reg;
  reg past_pop_reg;
  reg [LEVEL_W-1:0] past_level_reg;
  reg [DATA_W-1:0] past_drops_reg;
  reg past_drops_clear_reg;

  always @(posedge clk) begin
    past_valid_reg       <= rst_n;
    past_drop_reg        <= record_drop;
    past_write_reg       <= fifo_write;
    past_pop_reg         <= pop;
    past_level_reg       <= level;
    past_drops_reg       <= record_drops;
    past_drops_clear_reg <= record_drops_clear;
  end

  // tracked word
  reg tracking_reg;
  reg [DATA_W-1:0] tracked_reg;
  reg [LEVEL_W-1:0] ahead_reg;

  wire track_now = !tracking_reg && fifo_write && choose;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
      tracked_reg  <= {DATA_W{1'b0}};
      ahead_reg    <= {LEVEL_W{1'b0}};
    end else if (track_now) begin
      tracking_reg <= 1'b1;
      tracked_reg  <= fifo_write_data;
      ahead_reg    <= level - {{(LEVEL_W - 1) {1'b0}}, pop};
    end else if (tracking_reg) begin
      if (pop && (ahead_reg == {LEVEL_W{1'b0}})) tracking_reg <= 1'b0;
      else if (pop) ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // the queue as the fifo holds it: prefetch entries, a read in flight, then the memory
  wire [1:0] occupancy = u_fifo.occupancy_reg;
  wire in_flight = u_fifo.in_flight_reg;
  wire [ADDR_W:0] ram_count = u_fifo.write_pointer_reg - u_fifo.read_pointer_reg;
  wire [ADDR_W-1:0] read_pointer = u_fifo.read_pointer_reg;
  wire [ADDR_W-1:0] write_pointer = u_fifo.write_pointer_reg;
  wire [ADDR_W-1:0] ram_index = read_pointer + ahead_reg[ADDR_W-1:0] -
      {{(ADDR_W - 2) {1'b0}}, occupancy} - {{(ADDR_W - 1) {1'b0}}, in_flight};

  wire [LEVEL_W-1:0] occupancy_words = {{(LEVEL_W - 2) {1'b0}}, occupancy};
  wire [LEVEL_W-1:0] in_flight_words = {{(LEVEL_W - 1) {1'b0}}, in_flight};
  wire [LEVEL_W-1:0] ram_words = {{(LEVEL_W - ADDR_W - 1) {1'b0}}, ram_count};
  wire [LEVEL_W-1:0] write_words = {{(LEVEL_W - 1) {1'b0}}, fifo_write};
  wire [LEVEL_W-1:0] remaining_words = {{(LEVEL_W - LENGTH_W) {1'b0}}, remaining_words_reg};

  always @(posedge clk) begin
    if (rst_n) begin
      // records
      if (header) begin
        assert (word[`DGN_RECORD_SEQUENCE] == 16'd0);
        assert (last == (length == 7'd0));
      end
      if (in_record_reg && (taken != {SOURCES{1'b0}})) begin
        assert (taken == owner_reg);
        assert (last == (remaining_words_reg == 7'd1));
      end
      assert ((taken & (taken - 1'b1)) == {SOURCES{1'b0}});
      assert (fifo_write == expected_write_reg);
      assert (record_drop == expected_drop_reg);
      if (fifo_write) assert (fifo_write_data == expected_data_reg);

      // output fifo
      assert (!(fifo_write && (level >= CAPACITY)));
      assert (level <= CAPACITY);
      assert (level + write_words <= CAPACITY);
      assert (room == CAPACITY - level);
      assert (!(pop && (level == {LEVEL_W{1'b0}})));
      if (tracking_reg) assert (ahead_reg < level);
      if (tracking_reg && (ahead_reg == {LEVEL_W{1'b0}}) && head_valid)
        assert (head_data == tracked_reg);
    end
    if (rst_n && past_valid_reg) begin
      assert (level == past_level_reg + past_write_reg - past_pop_reg);
      if (past_drop_reg) begin
        assert (irq_status[`DGN_IRQ_FIFO_OVERFLOW]);
        assert (record_drops != {DATA_W{1'b0}});
      end
      if (past_drop_reg && !past_drops_clear_reg && (past_drops_reg != {DATA_W{1'b1}}))
        assert (record_drops == past_drops_reg + 1'b1);
    end
  end

  reg [DATA_W-1:0] queued;
  reg bank_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) bank_busy_reg <= 1'b0;
    else bank_busy_reg <= u_fifo.bank_busy;
  end

  always @* begin
    if (ahead_reg < occupancy_words)
      queued = (ahead_reg == {LEVEL_W{1'b0}}) ? u_fifo.entry0_reg : u_fifo.entry1_reg;
    else if (in_flight && (ahead_reg == occupancy_words)) queued = u_fifo.ram_read_data;
    else begin
      case (ram_index[1:0])
        2'd0: queued = u_fifo.g_bank[0].u_ram.g_flops.memory[ram_index[ADDR_W-1:2]];
        2'd1: queued = u_fifo.g_bank[1].u_ram.g_flops.memory[ram_index[ADDR_W-1:2]];
        2'd2: queued = u_fifo.g_bank[2].u_ram.g_flops.memory[ram_index[ADDR_W-1:2]];
        default: queued = u_fifo.g_bank[3].u_ram.g_flops.memory[ram_index[ADDR_W-1:2]];
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (level == ram_words + occupancy_words + in_flight_words);
      assert (ram_count <= DEPTH);
      assert (ram_count[ADDR_W-1:0] == write_pointer - read_pointer);
      assert (occupancy + in_flight <= 2'd2);
      if (tracking_reg) assert (queued == tracked_reg);

      // an empty head is refilled as soon as the memory holds a word and its
      // bank is not written, which never happens two clocks running
      if ((occupancy == 2'd0) && !in_flight && (ram_count != 0) && !u_fifo.bank_busy)
        assert (u_fifo.ram_read);
      if (bank_busy_reg) assert (!u_fifo.bank_busy);
      if (in_flight) assert (head_valid || u_fifo.fill);
    end
  end

  // the arbiter against the model
  localparam [1:0] ARBITER_IDLE = 2'd0;
  localparam [1:0] ARBITER_HEADER = 2'd1;
  localparam [1:0] ARBITER_BODY = 2'd2;

  wire [1:0] arbiter_state = u_arbiter.state_reg;
  wire [SOURCES-1:0] grant = u_arbiter.grant_reg;

  reg [DATA_W-1:0] granted_data;
  reg [LENGTH_W-1:0] granted_remaining;
  reg granted_valid;
  reg granted_header;

  always @* begin
    granted_data = {DATA_W{1'b0}};
    granted_remaining = {LENGTH_W{1'b0}};
    granted_valid = 1'b0;
    granted_header = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (grant[source]) begin
        granted_data = data_reg[source*DATA_W+:DATA_W];
        granted_remaining = remaining_reg[source*LENGTH_W+:LENGTH_W];
        granted_valid = valid_reg[source];
        granted_header = at_header_reg[source];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (arbiter_state != 2'd3);
      assert ((grant != 0) && ((grant & (grant - 1'b1)) == 0));
      assert (in_record_reg == (arbiter_state == ARBITER_BODY));
      assert (sequence_reg == u_arbiter.sequence_reg);
      if (arbiter_state != ARBITER_IDLE) assert ((grant != 0) && ((grant & (grant - 1'b1)) == 0));
      if (arbiter_state == ARBITER_HEADER) begin
        assert (granted_valid && granted_header);
      end
      if (in_record_reg) begin
        assert (owner_reg == grant);
        assert (dropping_reg == u_arbiter.dropping_reg);
        assert (!granted_header);
        assert (remaining_words_reg == granted_remaining + granted_valid);
        assert (remaining_words_reg != 7'd0);
        if (!dropping_reg) assert (level + write_words + remaining_words <= CAPACITY);
      end
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (!(in_record_reg && grant[source])) begin
          if (valid_reg[source])
            assert (at_header_reg[source]);
            else assert (remaining_reg[source*LENGTH_W+:LENGTH_W] == 7'd0);
        end
        if (at_header_reg[source]) begin
          assert (valid_reg[source]);
          assert (remaining_reg[source*LENGTH_W+:LENGTH_W] == data_reg[source*DATA_W+16+:LENGTH_W]);
          assert (data_reg[source*DATA_W+:16] == 16'd0);
        end
        if (valid_reg[source]) begin
          assert (last_reg[source] == (remaining_reg[source*LENGTH_W+:LENGTH_W] == 7'd0));
        end
      end
    end
  end

  always @(posedge clk) begin
    cover (rst_n && record_drop);
    cover (rst_n && tracking_reg && pop && (ahead_reg == {LEVEL_W{1'b0}}) && (sequence_reg > 16'd2));
  end

endmodule
