module dgn_acq_drain #(
    parameter TAPS     = 64,
    parameter LANES    = 20,
    parameter ROW_W    = 4,
    parameter SUM_W    = 18,
    parameter PAIR_W   = 5,
    parameter PAIRS    = 19,
    parameter TAG_W    = 8,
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
    output wire                   m_cell_valid,
    output wire [     PAIR_W-1:0] m_cell_pair,
    output wire [            5:0] m_cell_offset,
    output wire [      TAG_W-1:0] m_cell_tag,
    output wire [   ENERGY_W-1:0] m_cell_energy,
    output wire                   m_cell_last
);

  localparam TAPS_PER_ROW = LANES / 4;
  localparam SCALED_W = 16;
  localparam SQUARE_W = 2 * SCALED_W - 2;
  localparam WORD_ADDR_W = PAIR_W + 5;
  localparam LANE_W = 5;
  localparam integer TAP_NUMBER = TAPS - 1;
  localparam integer SLOT_NUMBER = TAPS_PER_ROW - 1;
  localparam [5:0] TAP_LAST = TAP_NUMBER[5:0];
  localparam [2:0] SLOT_LAST = SLOT_NUMBER[2:0];
  localparam [SCALED_W-1:0] SCALED_MAX = {1'b0, {(SCALED_W - 1) {1'b1}}};

  // the four sums of a tap, in walk order
  localparam [1:0] VALUE_DI = 2'd0;
  localparam [1:0] VALUE_PI = 2'd2;
  localparam [1:0] VALUE_PQ = 2'd3;

  // walk of one bank, one sum a clock and four clocks a cell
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
  reg  [       1:0] value_reg;

  wire              cell_end = (value_reg == VALUE_PQ);
  wire              last_step = cell_end && (tap_reg == TAP_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      tap_reg    <= 6'd0;
      row_reg    <= {ROW_W{1'b0}};
      slot_reg   <= 3'd0;
      value_reg  <= VALUE_DI;
    end else if (!active_reg) begin
      if (s_bank_valid && s_bank_ready) begin
        active_reg <= 1'b1;
        tap_reg    <= 6'd0;
        row_reg    <= {ROW_W{1'b0}};
        slot_reg   <= 3'd0;
        value_reg  <= VALUE_DI;
      end
    end else begin
      value_reg <= value_reg + 1'b1;
      if (cell_end) begin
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

  // the row is read again for every sum, so no row register is needed
  assign sums_read = active_reg;
  assign sums_bank = bank_reg;
  assign sums_row  = row_reg;

  reg       read_valid_reg;
  reg       read_last_reg;
  reg [2:0] read_slot_reg;
  reg [1:0] read_value_reg;
  reg [5:0] read_tap_reg;

  always @(posedge clk) begin
    if (!rst_n) read_valid_reg <= 1'b0;
    else read_valid_reg <= active_reg;
  end

  always @(posedge clk) begin
    read_last_reg  <= last_step;
    read_slot_reg  <= slot_reg;
    read_value_reg <= value_reg;
    read_tap_reg   <= tap_reg;
  end

  // one lane of the row; lanes past the row read as zero to keep the
  // select defined
  wire [SUM_W-1:0] lane_sums[0:(1<<LANE_W)-1];

  genvar lane;
  generate
    for (lane = 0; lane < (1 << LANE_W); lane = lane + 1) begin : g_lane
      if (lane < 4 * TAPS_PER_ROW) begin : g_used
        assign lane_sums[lane] = sums_data[lane*SUM_W+:SUM_W];
      end else begin : g_spare
        assign lane_sums[lane] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  // a tap sum holds half its correlation
  wire signed [SUM_W-1:0] half = $signed(lane_sums[{read_slot_reg, read_value_reg}]);
  wire signed [SUM_W:0] correlation = $signed({half, 1'b0});
  wire value_zero = pilot_only_reg && !read_value_reg[1];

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
  reg                scaled_last_reg;
  reg [         1:0] scaled_value_reg;
  reg [         5:0] scaled_tap_reg;
  reg [SCALED_W-1:0] scaled_reg;

  always @(posedge clk) begin
    if (!rst_n) scaled_valid_reg <= 1'b0;
    else scaled_valid_reg <= read_valid_reg;
  end

  always @(posedge clk) begin
    scaled_last_reg  <= read_last_reg;
    scaled_value_reg <= read_value_reg;
    scaled_tap_reg   <= read_tap_reg;
    scaled_reg       <= value_zero ? {SCALED_W{1'b0}} : scale_clamp(correlation, scale_reg);
  end

  // coherent sums of the K block, read at the walk of the cell's PI and
  // added after the scaling
  localparam SUM_LIMIT_W = SCALED_W + 1;

  wire [2*ENERGY_W-1:0] memory_data;
  reg  [  SCALED_W-1:0] old_i_reg;
  reg  [  SCALED_W-1:0] old_q_reg;

  always @(posedge clk) begin
    old_i_reg <= memory_data[ENERGY_W+:SCALED_W];
    old_q_reg <= memory_data[ENERGY_W+SCALED_W+:SCALED_W];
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

  wire                add_coherent = coherent_reg && scaled_value_reg[1] && !block_first_reg;
  wire [SCALED_W-1:0] old_sum = scaled_value_reg[0] ? old_q_reg : old_i_reg;

  reg                 combined_valid_reg;
  reg                 combined_last_reg;
  reg  [         1:0] combined_value_reg;
  reg  [         5:0] combined_tap_reg;
  reg  [SCALED_W-1:0] combined_reg;
  reg  [SCALED_W-1:0] combined_i_reg;

  always @(posedge clk) begin
    if (!rst_n) combined_valid_reg <= 1'b0;
    else combined_valid_reg <= scaled_valid_reg;
  end

  always @(posedge clk) begin
    combined_last_reg  <= scaled_last_reg;
    combined_value_reg <= scaled_value_reg;
    combined_tap_reg   <= scaled_tap_reg;
    combined_reg       <= add_coherent ? coherent_add(old_sum, scaled_reg) : scaled_reg;
    if (combined_value_reg == VALUE_PI) combined_i_reg <= combined_reg;
  end

  // the squarer
  reg                          square_valid_reg;
  reg                          square_last_reg;
  reg         [           1:0] square_value_reg;
  reg         [           5:0] square_tap_reg;
  reg         [  SQUARE_W-1:0] square_reg;

  wire signed [  SCALED_W-1:0] combined_signed = $signed(combined_reg);
  // the clamp keeps every square below 2^30
  wire        [           1:0] unused_product_top;
  wire signed [2*SCALED_W-1:0] product = combined_signed * combined_signed;

  assign unused_product_top = product[2*SCALED_W-1:SQUARE_W];

  always @(posedge clk) begin
    if (!rst_n) square_valid_reg <= 1'b0;
    else square_valid_reg <= combined_valid_reg;
  end

  always @(posedge clk) begin
    square_last_reg  <= combined_last_reg;
    square_value_reg <= combined_value_reg;
    square_tap_reg   <= combined_tap_reg;
    square_reg       <= product[SQUARE_W-1:0];
  end

  // term energy, the old energy plus the four squares of a cell
  reg term_valid_reg;
  reg term_last_reg;
  reg [5:0] term_tap_reg;
  reg [ENERGY_W:0] term_reg;

  // accumulator memory: two cells a word, cells k and k + 32 together so
  // that back-to-back cells never share a row, or in the coherent mode one
  // cell a word with its sums above the energy
  wire [5:0] walk_offset = ~tap_reg;
  wire [5:0] combined_offset = ~combined_tap_reg;
  wire [5:0] term_offset = ~term_tap_reg;
  wire [WORD_ADDR_W-1:0] walk_word = coherent_reg ? {pair_reg[PAIR_W-2:0], walk_offset} :
      {pair_reg, walk_offset[4:0]};
  wire [WORD_ADDR_W-1:0] combined_word = {pair_reg[PAIR_W-2:0], combined_offset};
  wire [WORD_ADDR_W-1:0] term_word = coherent_reg ? {pair_reg[PAIR_W-2:0], term_offset} :
      {pair_reg, term_offset[4:0]};

  // the energy of a term adds at the last capture of its K block
  wire energy_step = !coherent_reg || block_last_reg;

  // the old energy starts the sum of the squares, which saturates once at
  // the end; it is zero for the first term
  reg [ENERGY_W-1:0] old_energy_reg;

  always @(posedge clk) begin
    old_energy_reg <= first_term_reg ? {ENERGY_W{1'b0}} :
        (!coherent_reg && combined_offset[5]) ? memory_data[ENERGY_W+:ENERGY_W] :
        memory_data[0+:ENERGY_W];
  end

  wire square_end = square_valid_reg && (square_value_reg == VALUE_PQ);
  wire [ENERGY_W:0] term_base = (square_value_reg == VALUE_DI) ? {1'b0, old_energy_reg} : term_reg;

  always @(posedge clk) begin
    if (!rst_n) term_valid_reg <= 1'b0;
    else term_valid_reg <= square_end;
  end

  always @(posedge clk) begin
    term_last_reg <= square_last_reg;
    term_tap_reg  <= square_tap_reg;
    term_reg      <= term_base + {{(ENERGY_W + 1 - SQUARE_W) {1'b0}}, square_reg};
  end

  wire [ENERGY_W-1:0] energy = term_reg[ENERGY_W] ? {ENERGY_W{1'b1}} : term_reg[ENERGY_W-1:0];
  wire term_high = !coherent_reg && term_offset[5];
  wire term_low = coherent_reg || !term_offset[5];

  // one read a cell, at the walk of PI, brings the old energy and the
  // coherent sums, which stay on the read port until the next cell's read;
  // the sum write and the energy write fall on two other phases of the
  // four-clock cell, so the one-read one-write memory serves them all; the
  // ports are held off in reset, before the valid flops clear
  wire cell_read = active_reg && (value_reg == VALUE_PI) &&
      (coherent_reg ? !block_first_reg : !first_term_reg);
  wire sum_write = combined_valid_reg && (combined_value_reg == VALUE_PQ) && coherent_reg;
  wire energy_write = term_valid_reg && energy_step;
  wire [2*SCALED_W-1:0] sum_data = {combined_reg, combined_i_reg};

  dgn_ram_1r1w #(
      .DEPTH (PAIRS * 32),
      .WIDTH (2 * ENERGY_W),
      .ADDR_W(WORD_ADDR_W)
  ) u_cells (
      .clk(clk),
      .rd_en(rst_n && cell_read),
      .rd_addr(walk_word),
      .rd_data(memory_data),
      .wr_en(rst_n && (sum_write || energy_write)),
      .wr_addr(sum_write ? combined_word : term_word),
      .wr_data(sum_write ? {sum_data, {ENERGY_W{1'b0}}} : {energy, energy}),
      .wr_mask(sum_write ? {{ENERGY_W{1'b1}}, {ENERGY_W{1'b0}}} :
                           {{ENERGY_W{term_high}}, {ENERGY_W{term_low}}})
  );

  // cell energies after the group's last term, as they are written; the
  // drain's settings hold until the clock after its last write
  assign m_cell_valid = term_valid_reg && last_term_reg && energy_step;
  assign m_cell_pair = pair_reg;
  assign m_cell_offset = term_offset;
  assign m_cell_tag = tag_reg;
  assign m_cell_energy = energy;
  assign m_cell_last = term_last_reg;

  assign s_bank_ready = !busy;
  assign walking = active_reg;

  assign busy = active_reg || read_valid_reg || scaled_valid_reg || combined_valid_reg ||
      square_valid_reg || term_valid_reg;

endmodule
