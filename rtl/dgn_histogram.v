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
  localparam COMPONENTS = 2;
  localparam WORDS = BANKS * COMPONENTS * BINS;
  localparam COUNT_W = `DGN_DATA_W;
  localparam ADDR_W = 1 + 1 + BIN_W;
  localparam DEPTH = 1 << ADDR_W;

  // Memory words are addressed {bank, component, bin}. One bank counts the
  // running window while the other holds the last complete one, and the
  // two exchange roles at a window end.
  reg live_bank_reg;
  reg [WORDS-1:0] valid_reg;
  wire [WORDS-1:0] valid_next;
  reg [COUNT_W-1:0] sample_count_reg;
  reg count_i_reg;
  reg count_q_reg;
  reg end_i_reg;
  reg end_q_reg;
  reg read_issued_reg;
  reg read_ready_reg;
  reg read_valid_reg;

  // sample bins, -8 gives 8
  wire [BIN_W-1:0] bin_i = s_i[`DGN_SAMPLE_W-1] ? -s_i : s_i;
  wire [BIN_W-1:0] bin_q = s_q[`DGN_SAMPLE_W-1] ? -s_q : s_q;

  // window count, a restart drops the sample of its own clock
  wire counting = s_valid && !restart && (window != {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] sample_count_next = sample_count_reg + 1'b1;
  wire window_end = counting && (sample_count_next == window);

  // A restart cancels a sample still in flight unless that sample ends
  // its window, which then completes and swaps as if the write came later.
  wire cancel_i = restart && !end_i_reg;
  wire cancel_q = restart && !end_q_reg;
  wire write_i = count_i_reg && !cancel_i;
  wire write_q = count_q_reg && !cancel_q;
  wire swap = count_q_reg && end_q_reg;
  wire drop = restart && !(count_i_reg && end_i_reg) && !swap;

  // host reads wait for the read-modify-write and its swap
  wire port_free = !counting && !count_i_reg && !count_q_reg;
  wire read_issue = read_request && !read_issued_reg && port_free;

  // memory ports
  wire [ADDR_W-1:0] address_i = {live_bank_reg, 1'b0, bin_i};
  wire [ADDR_W-1:0] address_q = {live_bank_reg, 1'b1, bin_q};
  wire [ADDR_W-1:0] address_host = {!live_bank_reg, read_q, read_bin};
  wire [ADDR_W-1:0] read_address = counting ? address_i : count_i_reg ? address_q : address_host;
  wire [ADDR_W-1:0] write_address = count_i_reg ? address_i : address_q;
  wire read_enable = counting || count_i_reg || read_issue;
  wire write_enable = write_i || write_q;
  wire [COUNT_W-1:0] stored;

  // valid bits, cleared lazily for the live bank on a restart and for the
  // other bank on a swap
  wire [WORDS-1:0] read_match;

  genvar bank;
  genvar component;
  genvar bin;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      for (component = 0; component < COMPONENTS; component = component + 1) begin : g_component
        for (bin = 0; bin < BINS; bin = bin + 1) begin : g_bin
          localparam WORD = (bank * COMPONENTS + component) * BINS + bin;
          localparam [ADDR_W-1:0] ADDRESS = ((bank * COMPONENTS + component) << BIN_W) + bin;
          wire live = (bank != 0) == live_bank_reg;
          wire written = write_enable && (write_address == ADDRESS);

          assign read_match[WORD] = read_address == ADDRESS;
          assign valid_next[WORD] = live ? !drop && (valid_reg[WORD] || written) :
              !swap && valid_reg[WORD];
        end
      end
    end
  endgenerate

  wire read_valid = |(read_match & valid_reg);

  wire [COUNT_W-1:0] incremented = (read_valid_reg ? stored : {COUNT_W{1'b0}}) + 1'b1;

  dgn_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (COUNT_W),
      .ADDR_W(ADDR_W),
      .MACROS(1)
  ) u_counts (
      .clk    (clk),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(stored),
      .wr_en  (write_enable),
      .wr_addr(write_address),
      .wr_data(incremented),
      .wr_mask({COUNT_W{1'b1}})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg        <= {WORDS{1'b0}};
      live_bank_reg    <= 1'b0;
      sample_count_reg <= {COUNT_W{1'b0}};
      count_i_reg      <= 1'b0;
      count_q_reg      <= 1'b0;
      end_i_reg        <= 1'b0;
      end_q_reg        <= 1'b0;
      read_issued_reg  <= 1'b0;
      read_ready_reg   <= 1'b0;
      read_valid_reg   <= 1'b0;
    end else begin
      valid_reg       <= valid_next;
      count_i_reg     <= counting;
      count_q_reg     <= write_i;
      end_i_reg       <= window_end;
      end_q_reg       <= end_i_reg;
      read_issued_reg <= read_request && (read_issued_reg || read_issue);
      read_ready_reg  <= read_issue;
      read_valid_reg  <= read_valid;
      if (swap) live_bank_reg <= !live_bank_reg;
      if (restart || window_end) sample_count_reg <= {COUNT_W{1'b0}};
      else if (counting) sample_count_reg <= sample_count_next;
    end
  end

  assign read_ready = read_ready_reg;
  assign read_count = read_valid_reg ? stored : {COUNT_W{1'b0}};

endmodule
