module dgn_acq_drain #(
    parameter TAPS    = 64,
    parameter LANES   = 20,
    parameter ROW_W   = 4,
    parameter SUM_W   = 19,
    parameter PAIR_W  = 5,
    parameter PAIRS   = 19,
    parameter TAG_W   = 8,
    parameter ENERGY_W = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_bank_valid,
    output wire                   s_bank_ready,
    input  wire                   s_bank,
    input  wire [     PAIR_W-1:0] s_pair,
    input  wire                   s_first_term,
    input  wire                   s_last_term,
    input  wire                   s_block_first,
    input  wire                   s_block_last,
    input  wire                   s_coherent,
    input  wire                   s_pilot_only,
    input  wire [            3:0] s_scale,
    input  wire [      TAG_W-1:0] s_tag,
    output wire                   busy,
    output wire                   walking,
    output wire                   sums_read,
    output wire                   sums_bank,
    output wire [      ROW_W-1:0] sums_row,
    input  wire [LANES*SUM_W-1:0] sums_data,
    input  wire [    2*SUM_W-1:0] sums_totals,
    output reg                    m_cell_valid,
    output reg  [     PAIR_W-1:0] m_cell_pair,
    output reg  [            5:0] m_cell_offset,
    output reg  [      TAG_W-1:0] m_cell_tag,
    output reg  [   ENERGY_W-1:0] m_cell_energy,
    output reg                    m_cell_last
);

  localparam TAPS_PER_ROW = LANES / 4;
  localparam SCALED_W = 16;
  localparam SQUARE_W = 2 * SCALED_W - 2;
  localparam WORD_ADDR_W = PAIR_W + 5;
  localparam integer TAP_NUMBER = TAPS - 1;
  localparam integer SLOT_NUMBER = TAPS_PER_ROW - 1;
  localparam [5:0] TAP_LAST = TAP_NUMBER[5:0];
  localparam [2:0] SLOT_LAST = SLOT_NUMBER[2:0];
  localparam [SCALED_W-1:0] SCALED_MAX = {1'b0, {(SCALED_W - 1) {1'b1}}};

  // walk of one bank, two clocks a cell
  reg               active_reg;
  reg               bank_reg;
  reg  [PAIR_W-1:0] pair_reg;
  reg               first_term_reg;
  reg               last_term_reg;
  reg               block_first_reg;
  reg               block_last_reg;
  reg               coherent_reg;
  reg               pilot_only_reg;
  reg  [       3:0] scale_reg;
  reg  [ TAG_W-1:0] tag_reg;
  reg  [       5:0] tap_reg;
  reg  [ ROW_W-1:0] row_reg;
  reg  [       2:0] slot_reg;
  reg               half_reg;

  wire              last_step = half_reg && (tap_reg == TAP_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      tap_reg    <= 6'd0;
      row_reg    <= {ROW_W{1'b0}};
      slot_reg   <= 3'd0;
      half_reg   <= 1'b0;
    end else if (!active_reg) begin
      if (s_bank_valid && s_bank_ready) begin
        active_reg <= 1'b1;
        tap_reg    <= 6'd0;
        row_reg    <= {ROW_W{1'b0}};
        slot_reg   <= 3'd0;
        half_reg   <= 1'b0;
      end
    end else begin
      half_reg <= !half_reg;
      if (half_reg) begin
        tap_reg <= tap_reg + 1'b1;
        if (slot_reg == SLOT_LAST) begin
          slot_reg <= 3'd0;
          row_reg  <= row_reg + 1'b1;
        end else begin
          slot_reg <= slot_reg + 1'b1;
        end
      end
      if (last_step) active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_bank_valid && s_bank_ready) begin
      bank_reg        <= s_bank;
      pair_reg        <= s_pair;
      first_term_reg  <= s_first_term;
      last_term_reg   <= s_last_term;
      block_first_reg <= s_block_first;
      block_last_reg  <= s_block_last;
      coherent_reg    <= s_coherent;
      pilot_only_reg  <= s_pilot_only;
      scale_reg       <= s_scale;
      tag_reg         <= s_tag;
    end
  end

  // the row is read again for every half cell, so no row register is needed
  assign sums_read = active_reg;
  assign sums_bank = bank_reg;
  assign sums_row  = row_reg;

  reg       read_valid_reg;
  reg       read_half_reg;
  reg       read_last_reg;
  reg [2:0] read_slot_reg;
  reg [5:0] read_tap_reg;

  always @(posedge clk) begin
    if (!rst_n) read_valid_reg <= 1'b0;
    else read_valid_reg <= active_reg;
  end

  always @(posedge clk) begin
    read_half_reg <= half_reg;
    read_last_reg <= last_step;
    read_slot_reg <= slot_reg;
    read_tap_reg  <= tap_reg;
  end

  // fill the slot range with zero entries to keep the read defined, since
  // the slot counter never passes SLOT_LAST
  localparam SLOT_ENTRIES = 8;

  // gated sums to correlations: 2 A - W, with W from the totals or, for the
  // pilot alone, from the data entries of the same tap
  wire [4*SUM_W-1:0] slot_sums[0:SLOT_ENTRIES-1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOT_ENTRIES; slot = slot + 1) begin : g_slot
      if (slot < TAPS_PER_ROW) begin : g_used
        assign slot_sums[slot] = sums_data[slot*4*SUM_W+:4*SUM_W];
      end else begin : g_spare
        assign slot_sums[slot] = {4 * SUM_W{1'b0}};
      end
    end
  endgenerate

  wire        [4*SUM_W-1:0] tap_sums = slot_sums[read_slot_reg];
  wire signed [  SUM_W-1:0] gated_di = $signed(tap_sums[0*SUM_W+:SUM_W]);
  wire signed [  SUM_W-1:0] gated_dq = $signed(tap_sums[1*SUM_W+:SUM_W]);
  wire signed [  SUM_W-1:0] gated_pi = $signed(tap_sums[2*SUM_W+:SUM_W]);
  wire signed [  SUM_W-1:0] gated_pq = $signed(tap_sums[3*SUM_W+:SUM_W]);
  wire signed [  SUM_W-1:0] total_i = $signed(sums_totals[0+:SUM_W]);
  wire signed [  SUM_W-1:0] total_q = $signed(sums_totals[SUM_W+:SUM_W]);
  wire signed [  SUM_W-1:0] window_i = pilot_only_reg ? gated_di : total_i;
  wire signed [  SUM_W-1:0] window_q = pilot_only_reg ? gated_dq : total_q;

  wire signed [    SUM_W:0] data_i = $signed({gated_di, 1'b0} - {window_i[SUM_W-1], window_i});
  wire signed [    SUM_W:0] data_q = $signed({gated_dq, 1'b0} - {window_q[SUM_W-1], window_q});
  wire signed [    SUM_W:0] pilot_i = $signed({gated_pi, 1'b0} - {window_q[SUM_W-1], window_q});
  wire signed [    SUM_W:0] pilot_q = $signed({window_i[SUM_W-1], window_i} - {gated_pq, 1'b0});

  wire signed [    SUM_W:0] first_value = read_half_reg ? pilot_i : data_i;
  wire signed [    SUM_W:0] second_value = read_half_reg ? pilot_q : data_q;
  wire                      value_zero = !read_half_reg && pilot_only_reg;

  function [SCALED_W-1:0] scale_clamp;
    input signed [SUM_W:0] value;
    input [3:0] shift;
    reg signed [SUM_W:0] shifted;
    begin
      shifted = value >>> shift;
      if (shifted > $signed({{(SUM_W + 1 - SCALED_W) {1'b0}}, SCALED_MAX}))
        scale_clamp = SCALED_MAX;
      else if (shifted < -$signed({{(SUM_W + 1 - SCALED_W) {1'b0}}, SCALED_MAX}))
        scale_clamp = -SCALED_MAX;
      else scale_clamp = shifted[SCALED_W-1:0];
    end
  endfunction

  reg                scaled_valid_reg;
  reg                scaled_half_reg;
  reg                scaled_last_reg;
  reg [         5:0] scaled_tap_reg;
  reg [SCALED_W-1:0] scaled_first_reg;
  reg [SCALED_W-1:0] scaled_second_reg;

  always @(posedge clk) begin
    if (!rst_n) scaled_valid_reg <= 1'b0;
    else scaled_valid_reg <= read_valid_reg;
  end

  always @(posedge clk) begin
    scaled_half_reg   <= read_half_reg;
    scaled_last_reg   <= read_last_reg;
    scaled_tap_reg    <= read_tap_reg;
    scaled_first_reg  <= value_zero ? {SCALED_W{1'b0}} : scale_clamp(first_value, scale_reg);
    scaled_second_reg <= value_zero ? {SCALED_W{1'b0}} : scale_clamp(second_value, scale_reg);
  end

  // coherent sums of the K block, read one clock ahead of the cell's pilot
  // half and added after the scaling
  localparam SUM_LIMIT_W = SCALED_W + 1;

  wire [2*ENERGY_W-1:0] memory_data;
  reg  [  SCALED_W-1:0] old_first_reg;
  reg  [  SCALED_W-1:0] old_second_reg;

  always @(posedge clk) begin
    old_first_reg  <= memory_data[ENERGY_W+:SCALED_W];
    old_second_reg <= memory_data[ENERGY_W+SCALED_W+:SCALED_W];
  end

  function [SCALED_W-1:0] coherent_add;
    input [SCALED_W-1:0] old;
    input [SCALED_W-1:0] value;
    reg signed [SUM_LIMIT_W-1:0] sum;
    begin
      sum = $signed({old[SCALED_W-1], old}) + $signed({value[SCALED_W-1], value});
      if (sum > $signed({1'b0, SCALED_MAX})) coherent_add = SCALED_MAX;
      else if (sum < -$signed({1'b0, SCALED_MAX})) coherent_add = -SCALED_MAX;
      else coherent_add = sum[SCALED_W-1:0];
    end
  endfunction

  wire                add_coherent = coherent_reg && scaled_half_reg && !block_first_reg;

  reg                 combined_valid_reg;
  reg                 combined_half_reg;
  reg                 combined_last_reg;
  reg  [         5:0] combined_tap_reg;
  reg  [SCALED_W-1:0] combined_first_reg;
  reg  [SCALED_W-1:0] combined_second_reg;

  always @(posedge clk) begin
    if (!rst_n) combined_valid_reg <= 1'b0;
    else combined_valid_reg <= scaled_valid_reg;
  end

  always @(posedge clk) begin
    combined_half_reg <= scaled_half_reg;
    combined_last_reg <= scaled_last_reg;
    combined_tap_reg <= scaled_tap_reg;
    combined_first_reg <= add_coherent ? coherent_add(
        old_first_reg, scaled_first_reg
    ) : scaled_first_reg;
    combined_second_reg <= add_coherent ? coherent_add(
        old_second_reg, scaled_second_reg
    ) : scaled_second_reg;
  end

  // squares
  reg                          square_valid_reg;
  reg                          square_half_reg;
  reg                          square_last_reg;
  reg         [           5:0] square_tap_reg;
  reg         [  SQUARE_W-1:0] square_first_reg;
  reg         [  SQUARE_W-1:0] square_second_reg;

  wire signed [  SCALED_W-1:0] first_signed = $signed(combined_first_reg);
  wire signed [  SCALED_W-1:0] second_signed = $signed(combined_second_reg);
  // both clamps keep every square below 2^30
  wire        [           1:0] unused_first_top;
  wire        [           1:0] unused_second_top;
  wire signed [2*SCALED_W-1:0] first_product = first_signed * first_signed;
  wire signed [2*SCALED_W-1:0] second_product = second_signed * second_signed;

  always @(posedge clk) begin
    if (!rst_n) square_valid_reg <= 1'b0;
    else square_valid_reg <= combined_valid_reg;
  end

  assign unused_first_top  = first_product[2*SCALED_W-1:SQUARE_W];
  assign unused_second_top = second_product[2*SCALED_W-1:SQUARE_W];

  always @(posedge clk) begin
    square_half_reg   <= combined_half_reg;
    square_last_reg   <= combined_last_reg;
    square_tap_reg    <= combined_tap_reg;
    square_first_reg  <= first_product[SQUARE_W-1:0];
    square_second_reg <= second_product[SQUARE_W-1:0];
  end

  // term energy over the two halves of a cell
  reg term_valid_reg;
  reg term_last_reg;
  reg [5:0] term_tap_reg;
  reg [ENERGY_W-1:0] data_energy_reg;
  reg [ENERGY_W-1:0] term_reg;

  wire [ENERGY_W-1:0] half_energy = {{(ENERGY_W - SQUARE_W) {1'b0}}, square_first_reg} +
      {{(ENERGY_W - SQUARE_W) {1'b0}}, square_second_reg};

  always @(posedge clk) begin
    if (!rst_n) term_valid_reg <= 1'b0;
    else term_valid_reg <= square_valid_reg && square_half_reg;
  end

  always @(posedge clk) begin
    if (square_valid_reg && !square_half_reg) data_energy_reg <= half_energy;
    term_last_reg <= square_last_reg;
    term_tap_reg  <= square_tap_reg;
    term_reg      <= data_energy_reg + half_energy;
  end

  // accumulator memory: two cells a word, cells k and k + 32 together so
  // that back-to-back cells never share a row, or in the coherent mode one
  // cell a word with its sums above the energy
  wire [5:0] walk_offset = ~tap_reg;
  wire [5:0] combined_offset = ~combined_tap_reg;
  wire [5:0] term_offset = ~term_tap_reg;
  wire [WORD_ADDR_W-1:0] walk_word = {pair_reg[PAIR_W-2:0], walk_offset};
  wire [WORD_ADDR_W-1:0] combined_word = {pair_reg[PAIR_W-2:0], combined_offset};
  wire [WORD_ADDR_W-1:0] term_word = coherent_reg ? {pair_reg[PAIR_W-2:0], term_offset} :
      {pair_reg, term_offset[4:0]};

  // the energy of a term adds at the last capture of its K block
  wire energy_step = !coherent_reg || block_last_reg;

  // old energy, registered out of the memory before the add, and zero for
  // the first term so that the add needs no bypass
  reg add_valid_reg;
  reg add_last_reg;
  reg add_high_reg;
  reg add_low_reg;
  reg [5:0] add_offset_reg;
  reg [WORD_ADDR_W-1:0] add_word_reg;
  reg [ENERGY_W-1:0] add_term_reg;

  always @(posedge clk) begin
    if (!rst_n) add_valid_reg <= 1'b0;
    else add_valid_reg <= term_valid_reg;
  end

  always @(posedge clk) begin
    add_last_reg   <= term_last_reg;
    add_high_reg   <= !coherent_reg && term_offset[5];
    add_low_reg    <= coherent_reg || !term_offset[5];
    add_offset_reg <= term_offset;
    add_word_reg   <= term_word;
    add_term_reg   <= term_reg;
  end

  reg                   total_valid_reg;
  reg                   total_last_reg;
  reg                   total_high_reg;
  reg                   total_low_reg;
  reg [            5:0] total_offset_reg;
  reg [WORD_ADDR_W-1:0] total_word_reg;
  reg [   ENERGY_W-1:0] total_term_reg;
  reg [   ENERGY_W-1:0] old_energy_reg;

  always @(posedge clk) begin
    if (!rst_n) total_valid_reg <= 1'b0;
    else total_valid_reg <= add_valid_reg;
  end

  always @(posedge clk) begin
    total_last_reg   <= add_last_reg;
    total_high_reg   <= add_high_reg;
    total_low_reg    <= add_low_reg;
    total_offset_reg <= add_offset_reg;
    total_word_reg   <= add_word_reg;
    total_term_reg   <= add_term_reg;
    if (first_term_reg) old_energy_reg <= {ENERGY_W{1'b0}};
    else if (add_high_reg) old_energy_reg <= memory_data[ENERGY_W+:ENERGY_W];
    else old_energy_reg <= memory_data[0+:ENERGY_W];
  end

  // the sum is registered before its saturation, which then drives the
  // memory and the cell output from one flop
  reg                   write_valid_reg;
  reg                   write_last_reg;
  reg                   write_high_reg;
  reg                   write_low_reg;
  reg [            5:0] write_offset_reg;
  reg [WORD_ADDR_W-1:0] write_word_reg;
  reg [     ENERGY_W:0] energy_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) write_valid_reg <= 1'b0;
    else write_valid_reg <= total_valid_reg;
  end

  always @(posedge clk) begin
    write_last_reg   <= total_last_reg;
    write_high_reg   <= total_high_reg;
    write_low_reg    <= total_low_reg;
    write_offset_reg <= total_offset_reg;
    write_word_reg   <= total_word_reg;
    energy_sum_reg   <= {1'b0, old_energy_reg} + {1'b0, total_term_reg};
  end

  wire [ENERGY_W-1:0] energy = energy_sum_reg[ENERGY_W] ? {ENERGY_W{1'b1}} :
      energy_sum_reg[ENERGY_W-1:0];

  // the coherent read at the walk and the energy read at the term fall on
  // clocks of opposite parity, and so do the sum and energy writes; the ports
  // are held off in reset, before the valid flops clear
  wire coherent_read = active_reg && half_reg && coherent_reg && !block_first_reg;
  wire energy_read = term_valid_reg && !first_term_reg && energy_step;
  wire sum_write = combined_valid_reg && combined_half_reg && coherent_reg;
  wire energy_write = write_valid_reg && energy_step;

  dgn_ram_1r1w #(
      .DEPTH (PAIRS * 32),
      .WIDTH (2 * ENERGY_W),
      .ADDR_W(WORD_ADDR_W)
  ) u_cells (
      .clk(clk),
      .rd_en(rst_n && (coherent_read || energy_read)),
      .rd_addr(coherent_read ? walk_word : term_word),
      .rd_data(memory_data),
      .wr_en(rst_n && (sum_write || energy_write)),
      .wr_addr(sum_write ? combined_word : write_word_reg),
      .wr_data(sum_write ? {combined_second_reg, combined_first_reg, {ENERGY_W{1'b0}}} :
                           {energy, energy}),
      .wr_mask(sum_write ? {{ENERGY_W{1'b1}}, {ENERGY_W{1'b0}}} :
                           {{ENERGY_W{write_high_reg}}, {ENERGY_W{write_low_reg}}})
  );

  // cell energies after the group's last term
  always @(posedge clk) begin
    if (!rst_n) m_cell_valid <= 1'b0;
    else m_cell_valid <= write_valid_reg && last_term_reg && energy_step;
  end

  always @(posedge clk) begin
    m_cell_pair   <= pair_reg;
    m_cell_offset <= write_offset_reg;
    m_cell_tag    <= tag_reg;
    m_cell_energy <= energy;
    m_cell_last   <= write_last_reg;
  end

  assign s_bank_ready = !busy;
  assign walking = active_reg;

  assign busy = active_reg || read_valid_reg || scaled_valid_reg || combined_valid_reg ||
      square_valid_reg || term_valid_reg || add_valid_reg || total_valid_reg || write_valid_reg;

endmodule
