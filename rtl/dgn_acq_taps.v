module dgn_acq_taps #(
    parameter TAPS      = 64,
    parameter TERM_W    = 4,
    parameter PARTIAL_W = 7,
    parameter SUM_W     = 18,
    parameter LANES     = 20,
    parameter ROWS      = 13,
    parameter ROW_W     = 4,
    parameter LENGTH_W  = 14
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [     LENGTH_W-1:0] code_length,
    input  wire                     s_tap_valid,
    input  wire                     s_tap_first,
    input  wire                     s_tap_last,
    input  wire                     s_tap_data_chip,
    input  wire                     s_tap_pilot_chip,
    input  wire [TAPS*2*TERM_W-1:0] s_tap_samples,
    output reg                      done_valid,
    output reg                      done_bank,
    output wire                     busy,
    input  wire                     drain_read,
    input  wire                     drain_bank,
    input  wire [        ROW_W-1:0] drain_row,
    output wire [  LANES*SUM_W-1:0] drain_data
);

  localparam SUMS = 4 * TAPS;
  localparam ROW_BITS = LANES * SUM_W;
  localparam [ROW_W-1:0] ROW_LAST = ROWS - 1;
  localparam [2*PARTIAL_W-1:0] ALTERNATE = {PARTIAL_W{2'b01}};
  localparam [PARTIAL_W-1:0] POLARITY = ALTERNATE[PARTIAL_W-1:0];

  // spill rotation, one row a clock
  reg  [ROW_W-1:0] row_reg;
  reg              active_reg;
  reg              first_pass_reg;
  reg              flushing_reg;
  reg  [ROW_W-1:0] flush_count_reg;
  reg              clearing_reg;
  reg              bank_reg;

  wire             flush_end = flushing_reg && (flush_count_reg == ROW_LAST);

  wire             spill = s_tap_valid || flushing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg         <= {ROW_W{1'b0}};
      active_reg      <= 1'b0;
      first_pass_reg  <= 1'b0;
      flushing_reg    <= 1'b1;
      flush_count_reg <= {ROW_W{1'b0}};
      clearing_reg    <= 1'b1;
      bank_reg        <= 1'b1;
    end else begin
      if (s_tap_first) begin
        row_reg        <= {{(ROW_W - 1) {1'b0}}, 1'b1};
        active_reg     <= 1'b1;
        first_pass_reg <= 1'b1;
        bank_reg       <= !bank_reg;
      end else if (spill) begin
        if (row_reg == ROW_LAST) begin
          row_reg        <= {ROW_W{1'b0}};
          first_pass_reg <= 1'b0;
        end else begin
          row_reg <= row_reg + 1'b1;
        end
      end

      // every row spills once more after the last product
      if (s_tap_last) begin
        flushing_reg    <= 1'b1;
        flush_count_reg <= {ROW_W{1'b0}};
      end else if (flushing_reg) begin
        flush_count_reg <= flush_count_reg + 1'b1;
        if (flush_end) begin
          flushing_reg <= 1'b0;
          clearing_reg <= 1'b0;
          active_reg   <= 1'b0;
        end
      end
    end
  end

  wire [ROW_W-1:0] spill_row = s_tap_first ? {ROW_W{1'b0}} : row_reg;
  wire spill_first = s_tap_first || first_pass_reg;
  wire spill_bank = s_tap_first ? !bank_reg : bank_reg;

  // a spill reads the row's sums, and one clock later adds the row's
  // counters to them and restarts the counters
  reg spill_reg;
  reg spill_valid_reg;
  reg spill_first_reg;
  reg spill_bank_reg;
  reg spill_end_reg;
  reg [ROW_W-1:0] spill_row_reg;

  // every wiped value w is odd, so the counters add u = (w - 1) / 2, or ~u
  // where the code chip negates w, and a tap sum of 2L terms is half the
  // correlation less L; a row restarts from the current term at its spill,
  // and the flush after the last term leaves every counter at zero
  reg [PARTIAL_W-1:0] partial_reg[0:SUMS-1];
  wire [ROWS-1:0] restart;
  wire [LANES*PARTIAL_W-1:0] spill_data;

  genvar sum;
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_restart
      assign restart[row] = spill_reg && (spill_row_reg == row);
    end

    for (sum = 0; sum < SUMS; sum = sum + 1) begin : g_sum
      localparam TAP = sum / 4;
      localparam PART = sum % 4;

      wire [TERM_W-1:0] sample_i = s_tap_samples[TAP*2*TERM_W+:TERM_W];
      wire [TERM_W-1:0] sample_q = s_tap_samples[TAP*2*TERM_W+TERM_W+:TERM_W];
      wire [TERM_W-1:0] value = (PART == 0 || PART == 3) ? sample_i : sample_q;
      wire negate = (PART < 2) ? s_tap_data_chip :
          (PART == 2) ? s_tap_pilot_chip : !s_tap_pilot_chip;
      wire keep = s_tap_valid && !negate;
      wire flip = s_tap_valid && negate;
      wire [TERM_W-1:0] term = (value & {TERM_W{keep}}) | (~value & {TERM_W{flip}});
      wire [PARTIAL_W-1:0] addend = {{(PARTIAL_W - TERM_W) {term[TERM_W-1]}}, term};
      wire [PARTIAL_W-1:0] current = partial_reg[sum] ^ POLARITY;
      wire [PARTIAL_W-1:0] kept = current & {PARTIAL_W{!restart[sum/LANES]}};
      wire [PARTIAL_W-1:0] next = kept + addend;

      always @(posedge clk) begin
        partial_reg[sum] <= next ^ POLARITY;
      end
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_select
      wire [PARTIAL_W-1:0] column[0:(1<<ROW_W)-1];
      for (row = 0; row < (1 << ROW_W); row = row + 1) begin : g_row
        if (row < ROWS && row * LANES + lane < SUMS) begin : g_used
          assign column[row] = partial_reg[row*LANES+lane] ^ POLARITY;
        end else begin : g_spare
          assign column[row] = {PARTIAL_W{1'b0}};
        end
      end

      assign spill_data[lane*PARTIAL_W+:PARTIAL_W] = column[spill_row_reg];
    end
  endgenerate

  // add the spilled row to its sums and write it back
  wire [ROW_BITS-1:0] bank_data                             [0:1];
  wire [ROW_BITS-1:0] spill_old = bank_data[spill_bank_reg];
  wire [ROW_BITS-1:0] spill_sum;

  // a partial of at most ROWS terms of -5 to 4 lies within -65 to 52, so its
  // low bits decide its sign: 63 and above stand for negative values
  localparam [PARTIAL_W-1:0] NEGATIVE_FROM = (1 << PARTIAL_W) - 5 * ROWS;

  // L through a flop, away from the port timing
  reg [LENGTH_W-1:0] length_reg;

  always @(posedge clk) begin
    length_reg <= code_length;
  end

  wire [SUM_W-1:0] length = {{(SUM_W - LENGTH_W) {1'b0}}, length_reg};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_add
      wire [PARTIAL_W-1:0] part = spill_data[lane*PARTIAL_W+:PARTIAL_W];
      wire negative = (part >= NEGATIVE_FROM);
      wire [SUM_W-1:0] extended = {{(SUM_W - PARTIAL_W) {negative}}, part};
      // the first spill of a row starts its sums from L
      wire [SUM_W-1:0] base = spill_first_reg ? length : spill_old[lane*SUM_W+:SUM_W];
      assign spill_sum[lane*SUM_W+:SUM_W] = base + extended;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      spill_reg       <= 1'b0;
      spill_valid_reg <= 1'b0;
      spill_end_reg   <= 1'b0;
      done_valid      <= 1'b0;
      done_bank       <= 1'b0;
    end else begin
      spill_reg       <= spill;
      spill_valid_reg <= spill && !clearing_reg;
      spill_end_reg   <= flush_end && !clearing_reg;
      done_valid      <= spill_end_reg;
      if (spill_end_reg) done_bank <= spill_bank_reg;
    end
  end

  always @(posedge clk) begin
    spill_first_reg <= spill_first;
    spill_bank_reg  <= spill_bank;
    spill_row_reg   <= spill_row;
  end

  assign busy = active_reg || spill_valid_reg;

  // two tap-sum banks, the drain reads the one the spills have left
  reg drain_bank_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire spill_read = spill && !clearing_reg && !spill_first && (spill_bank == bank);
      wire other_read = drain_read && (drain_bank == bank);

      dgn_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (ROW_BITS),
          .ADDR_W(ROW_W)
      ) u_sums (
          .clk    (clk),
          .rd_en  (rst_n && (spill_read || other_read)),
          .rd_addr(spill_read ? spill_row : drain_row),
          .rd_data(bank_data[bank]),
          .wr_en  (rst_n && spill_valid_reg && (spill_bank_reg == bank)),
          .wr_addr(spill_row_reg),
          .wr_data(spill_sum),
          .wr_mask({ROW_BITS{1'b1}})
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) drain_bank_reg <= 1'b0;
    else if (drain_read) drain_bank_reg <= drain_bank;
  end

  assign drain_data = bank_data[drain_bank_reg];

endmodule
