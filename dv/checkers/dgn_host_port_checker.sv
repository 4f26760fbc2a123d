`include "dgn_defs.vh"

module dgn_host_port_checker #(
    parameter int LANES   = `DGN_LANES,
    parameter int SOURCES = 3,
    parameter int UNITS   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [`DGN_ADDR_W-1:0] paddr,
    input logic [`DGN_DATA_W-1:0] pwdata,
    input logic [            3:0] pstrb,
    input logic                   pready,

    input logic [      UNITS-1:0] cfg_valid,
    input logic [      UNITS-1:0] cfg_ack,
    input logic                   cfg_write,
    input logic [`DGN_ADDR_W-1:0] cfg_addr,
    input logic [`DGN_DATA_W-1:0] cfg_wdata,

    input logic [            SOURCES-1:0] rec_valid,
    input logic [            SOURCES-1:0] rec_ready,
    input logic [SOURCES*`DGN_DATA_W-1:0] rec_data,
    input logic [            SOURCES-1:0] rec_last,
    input logic                           record_drop,

    input logic                        fifo_write,
    input logic [     `DGN_DATA_W-1:0] fifo_write_data,
    input logic                        fifo_pop,
    input logic                        fifo_head_valid,
    input logic [`DGN_OUT_LEVEL_W-1:0] fifo_level,
    input logic [`DGN_OUT_LEVEL_W-1:0] fifo_room,

    input logic [`DGN_IRQ_W-1:0] irq_status,
    input logic [`DGN_IRQ_W-1:0] irq_enable,
    input logic                  irq,

    input logic             frame_valid,
    input logic             frame_tic,
    input logic             tic_block,
    input logic [LANES-1:0] tic_valid,
    input logic [LANES-1:0] tic_ready
);

  localparam logic [`DGN_OUT_LEVEL_W-1:0] DEPTH = `DGN_OUT_FIFO_DEPTH;
  localparam int ACCESS_LIMIT = 64;
  localparam int UNIT_LIMIT = 48;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // apb protocol
  a_enable_with_select :
  assert property (penable |-> psel);

  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  a_request_stable :
  assert property (psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_ready_in_access :
  assert property (pready |-> psel && penable);

  a_access_bounded :
  assert property (psel && !penable |-> ##[1:ACCESS_LIMIT-1] pready);

  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !pready);

  // configuration bus
  a_one_unit :
  assert property ($onehot0(cfg_valid));

  a_ack_with_valid :
  assert property ((cfg_ack & ~cfg_valid) == '0);

  a_cfg_request_stable :
  assert property (|(cfg_valid & ~cfg_ack) |=> $stable(
      cfg_write
  ) && $stable(
      cfg_addr
  ) && $stable(
      cfg_wdata
  ));

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    // a unit that never answers lets the watchdog drop valid, which fails here
    a_valid_held :
    assert property (cfg_valid[unit] && !cfg_ack[unit] |=> cfg_valid[unit]);

    a_valid_drops :
    assert property (cfg_valid[unit] && cfg_ack[unit] |=> !cfg_valid[unit]);

    a_unit_answers :
    assert property ($rose(cfg_valid[unit]) |-> ##[0:UNIT_LIMIT-1] cfg_ack[unit]);
  end

  // record sources
  a_one_word :
  assert property ($onehot0(rec_valid & rec_ready));

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    a_source_stable :
    assert property (rec_valid[source] && !rec_ready[source] |=> rec_valid[source] && $stable(
        rec_data[source*`DGN_DATA_W+:`DGN_DATA_W]
    ) && $stable(
        rec_last[source]
    ));
  end

  // record model, one clock ahead of the write stage
  logic                   in_record;
  logic                   dropping;
  logic [    SOURCES-1:0] owner;
  logic [            6:0] remaining;
  logic [           15:0] expected_sequence;
  logic [    SOURCES-1:0] taken;
  logic [`DGN_DATA_W-1:0] word;
  logic                   last;
  logic                   header;
  logic [            6:0] length;
  logic                   fits;
  logic [           12:0] needed;
  logic                   expected_write;
  logic                   expected_drop;
  logic [`DGN_DATA_W-1:0] expected_data;

  assign taken  = rec_valid & rec_ready;
  assign header = (taken != '0) && !in_record;

  always_comb begin
    word = '0;
    last = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      if (taken[source]) begin
        word = rec_data[source*`DGN_DATA_W+:`DGN_DATA_W];
        last = rec_last[source];
      end
    end
  end

  // a word on its way to the fifo counts as used
  assign length = word[`DGN_RECORD_LENGTH];
  assign needed = {1'b0, fifo_level} + 13'(fifo_write) + {6'd0, length} + 13'd1;
  assign fits   = needed <= {1'b0, DEPTH};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record         <= 1'b0;
      dropping          <= 1'b0;
      owner             <= '0;
      remaining         <= '0;
      expected_sequence <= '0;
    end else if (taken != '0) begin
      if (header) begin
        in_record <= !last;
        dropping  <= !fits;
        owner     <= taken;
        remaining <= length;
        if (fits) begin
          expected_sequence <= expected_sequence + 1'b1;
        end
      end else begin
        remaining <= remaining - 1'b1;
        in_record <= !last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_write <= 1'b0;
      expected_drop  <= 1'b0;
      expected_data  <= '0;
    end else begin
      expected_write <= header ? fits : (taken != '0) && !dropping;
      expected_drop  <= header && !fits;
      expected_data  <= header ? {word[`DGN_DATA_W-1:16], expected_sequence} : word;
    end
  end

  a_header_sequence_free :
  assert property (header |-> word[`DGN_RECORD_SEQUENCE] == '0);

  a_write_as_modelled :
  assert property (fifo_write == expected_write);

  a_drop_as_modelled :
  assert property (record_drop == expected_drop);

  a_data_as_modelled :
  assert property (fifo_write |-> fifo_write_data == expected_data);

  a_no_interleave :
  assert property (in_record && taken != '0 |-> taken == owner);

  a_length_kept :
  assert property (in_record && taken != '0 |-> last == (remaining == 7'd1));

  a_header_last :
  assert property (header |-> last == (length == 7'd0));

  // round robin, a waiting source sees every other source granted at most once
  logic [SOURCES-1:0] valid_before;
  logic [SOURCES-1:0] waiting;
  logic [SOURCES-1:0] passed_by[SOURCES];

  assign waiting = rec_valid & valid_before & ~taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_before <= '0;
      for (int source = 0; source < SOURCES; source++) passed_by[source] <= '0;
    end else begin
      valid_before <= rec_valid;
      for (int source = 0; source < SOURCES; source++) begin
        if (header && taken[source]) begin
          passed_by[source] <= '0;
        end else if (header && waiting[source]) begin
          passed_by[source] <= passed_by[source] | taken;
        end
      end
    end
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_fair
    a_round_robin :
    assert property (header && waiting[source] |-> (passed_by[source] & taken) == '0);
  end

  // exact order, the first requesting source after the last granted one,
  // from the grant clock just before the header is taken
  logic [SOURCES-1:0] last_owner;
  logic [SOURCES-1:0] rotation_choice;

  always_comb begin
    rotation_choice = '0;
    for (int step = SOURCES; step >= 1; step--) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (last_owner[source] && valid_before[(source+step)%SOURCES])
          rotation_choice = SOURCES'(1) << ((source + step) % SOURCES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last_owner <= SOURCES'(1) << (SOURCES - 1);
    else if (header) last_owner <= taken;
  end

  a_rotation_order :
  assert property (header |-> taken == rotation_choice);

  a_drop_sets_overflow :
  assert property (record_drop |=> irq_status[`DGN_IRQ_FIFO_OVERFLOW]);

  // output fifo
  a_no_write_when_full :
  assert property (fifo_write |-> fifo_level < DEPTH);

  a_no_pop_when_empty :
  assert property (fifo_pop |-> fifo_head_valid && fifo_level != '0);

  a_level_bound :
  assert property (fifo_level <= DEPTH);

  a_room_matches_level :
  assert property (fifo_room == DEPTH - fifo_level);

  a_level_count :
  assert property (##1 fifo_level == $past(
      fifo_level
  ) + 12'($past(
      fifo_write
  )) - 12'($past(
      fifo_pop
  )));

  // interrupt
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable));

  // measurement latch
  a_tic_not_blocked :
  assert property (frame_valid && frame_tic |-> !tic_block);

  a_tic_ready_while_blocked :
  assert property (tic_ready != '0 |-> tic_block);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_tic_valid_held :
    assert property (tic_valid[lane] && !tic_ready[lane] |=> tic_valid[lane]);
  end

endmodule

bind dgn_host_port dgn_host_port_checker #(
    .LANES(LANES)
) u_host_port_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (s_apb_psel),
    .penable        (s_apb_penable),
    .pwrite         (s_apb_pwrite),
    .paddr          (s_apb_paddr),
    .pwdata         (s_apb_pwdata),
    .pstrb          (s_apb_pstrb),
    .pready         (s_apb_pready),
    .cfg_valid      (cfg_valid),
    .cfg_ack        ({m_cfg_engine_ack, m_cfg_loop_ack, m_cfg_seq_ack, m_cfg_front_ack}),
    .cfg_write      (m_cfg_write),
    .cfg_addr       (m_cfg_addr),
    .cfg_wdata      (m_cfg_wdata),
    .rec_valid      (rec_valid),
    .rec_ready      (rec_ready),
    .rec_data       (rec_data),
    .rec_last       (rec_last),
    .record_drop    (record_drop),
    .fifo_write     (fifo_write),
    .fifo_write_data(fifo_write_data),
    .fifo_pop       (fifo_pop),
    .fifo_head_valid(fifo_head_valid),
    .fifo_level     (fifo_level),
    .fifo_room      (fifo_room),
    .irq_status     (irq_status),
    .irq_enable     (irq_enable),
    .irq            (irq),
    .frame_valid    (s_frame_valid),
    .frame_tic      (s_frame_tic),
    .tic_block      (tic_block),
    .tic_valid      (s_tic_valid),
    .tic_ready      (s_tic_ready)
);
