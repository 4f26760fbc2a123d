`include "dgn_defs.vh"

module dgn_histogram (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `DGN_DATA_W-1:0] window,
    input  wire                     restart,
    input  wire                     s_valid,
    input  wire [`DGN_SAMPLE_W-1:0] s_i,
    input  wire [`DGN_SAMPLE_W-1:0] s_q,
    input  wire                     read_request,
    input  wire                     read_q,
    input  wire [              3:0] read_bin,
    output wire                     read_ready,
    output wire [  `DGN_DATA_W-1:0] read_count
);

  localparam BINS = 9;
  localparam BIN_W = 4;
  localparam BANKS = 2;
  localparam WORDS = BANKS * BINS;
  localparam COUNT_W = `DGN_DATA_W;
  localparam ARRAY_W = WORDS * COUNT_W;

  // Words 0 to 8 are bank 0 and words 9 to 17 bank 1. One bank counts the
  // running window while the other holds the last complete one, and the
  // two exchange roles at a window end.
  reg     [ARRAY_W-1:0] count_i_reg;
  reg     [ARRAY_W-1:0] count_q_reg;
  reg     [  WORDS-1:0] valid_i_reg;
  reg     [  WORDS-1:0] valid_q_reg;
  reg                   live_bank_reg;
  reg                   pending_reg;
  reg                   pending_end_reg;
  reg     [COUNT_W-1:0] sample_count_reg;
  reg                   read_seen_reg;
  reg                   read_q_reg;
  reg     [  BIN_W-1:0] read_bin_reg;

  // sample bins, -8 gives 8
  wire    [  BIN_W-1:0] bin_i = s_i[`DGN_SAMPLE_W-1] ? -s_i : s_i;
  wire    [  BIN_W-1:0] bin_q = s_q[`DGN_SAMPLE_W-1] ? -s_q : s_q;

  // window count, a restart drops the sample of its own clock
  wire                  counting = s_valid && !restart && (window != {COUNT_W{1'b0}});
  wire    [COUNT_W-1:0] sample_count_next = sample_count_reg + 1'b1;
  wire                  window_end = counting && (sample_count_next == window);

  // The count runs in the clock after the sample. The frame bus holds the
  // sample until the next frame, so its bins are taken from the inputs again.
  wire                  swap = pending_reg && pending_end_reg;
  wire                  drop = restart && !swap;
  wire                  pick_bank = pending_reg ? live_bank_reg : !live_bank_reg;
  wire    [  BIN_W-1:0] pick_bin_i = pending_reg ? bin_i : read_bin_reg;
  wire    [  BIN_W-1:0] pick_bin_q = pending_reg ? bin_q : read_bin_reg;

  reg     [COUNT_W-1:0] picked_i;
  reg     [COUNT_W-1:0] picked_q;
  reg     [  WORDS-1:0] load_i;
  reg     [  WORDS-1:0] load_q;
  reg     [  WORDS-1:0] valid_i_next;
  reg     [  WORDS-1:0] valid_q_next;

  integer               bank;
  integer               bin;
  integer               word;

  // shared read port and load enables, invalid words read as zero
  always @* begin
    picked_i = {COUNT_W{1'b0}};
    picked_q = {COUNT_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        word = bank * BINS + bin;
        if (valid_i_reg[word] && bank[0] == pick_bank && bin[BIN_W-1:0] == pick_bin_i)
          picked_i = picked_i | count_i_reg[word*COUNT_W+:COUNT_W];
        if (valid_q_reg[word] && bank[0] == pick_bank && bin[BIN_W-1:0] == pick_bin_q)
          picked_q = picked_q | count_q_reg[word*COUNT_W+:COUNT_W];

        load_i[word] = pending_reg && bank[0] == live_bank_reg && bin[BIN_W-1:0] == bin_i;
        load_q[word] = pending_reg && bank[0] == live_bank_reg && bin[BIN_W-1:0] == bin_q;

        // lazy clear of the live bank on a restart, of the other on a swap
        valid_i_next[word] = valid_i_reg[word];
        valid_q_next[word] = valid_q_reg[word];
        if (bank[0] == live_bank_reg) begin
          if (drop) begin
            valid_i_next[word] = 1'b0;
            valid_q_next[word] = 1'b0;
          end else begin
            if (load_i[word]) valid_i_next[word] = 1'b1;
            if (load_q[word]) valid_q_next[word] = 1'b1;
          end
        end else if (swap) begin
          valid_i_next[word] = 1'b0;
          valid_q_next[word] = 1'b0;
        end
      end
    end
  end

  wire [COUNT_W-1:0] incremented_i = picked_i + 1'b1;
  wire [COUNT_W-1:0] incremented_q = picked_q + 1'b1;

  // count words, no reset because the valid bits cover them
  genvar slot;
  generate
    for (slot = 0; slot < WORDS; slot = slot + 1) begin : g_word
      always @(posedge clk) begin
        if (load_i[slot]) count_i_reg[slot*COUNT_W+:COUNT_W] <= incremented_i;
        if (load_q[slot]) count_q_reg[slot*COUNT_W+:COUNT_W] <= incremented_q;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_i_reg      <= {WORDS{1'b0}};
      valid_q_reg      <= {WORDS{1'b0}};
      live_bank_reg    <= 1'b0;
      pending_reg      <= 1'b0;
      pending_end_reg  <= 1'b0;
      sample_count_reg <= {COUNT_W{1'b0}};
    end else begin
      valid_i_reg     <= valid_i_next;
      valid_q_reg     <= valid_q_next;
      pending_reg     <= counting;
      pending_end_reg <= window_end;
      if (swap) live_bank_reg <= !live_bank_reg;
      if (restart || window_end) sample_count_reg <= {COUNT_W{1'b0}};
      else if (counting) sample_count_reg <= sample_count_next;
    end
  end

  // The host read answers from a registered address, which the bus holds
  // until the ack, so that no path runs from the bus through the counters.
  always @(posedge clk) begin
    if (!rst_n) read_seen_reg <= 1'b0;
    else read_seen_reg <= read_request;
  end

  always @(posedge clk) begin
    if (read_request) begin
      read_q_reg   <= read_q;
      read_bin_reg <= read_bin;
    end
  end

  assign read_ready = read_seen_reg && !pending_reg;
  assign read_count = read_q_reg ? picked_q : picked_i;

endmodule
