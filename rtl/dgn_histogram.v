`include "dgn_defs.vh"

module dgn_histogram (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `DGN_DATA_W-1:0] window,
    input  wire                     restart,
    input  wire                     s_valid,
    input  wire [`DGN_SAMPLE_W-1:0] s_i,
    input  wire [`DGN_SAMPLE_W-1:0] s_q,
    input  wire                     read_q,
    input  wire [              3:0] read_bin,
    output wire [  `DGN_DATA_W-1:0] read_count
);

  localparam BINS = 9;
  localparam BIN_W = 4;

  reg     [`DGN_DATA_W-1:0] live_i_reg                                             [0:BINS-1];
  reg     [`DGN_DATA_W-1:0] live_q_reg                                             [0:BINS-1];
  reg     [`DGN_DATA_W-1:0] window_i_reg                                           [0:BINS-1];
  reg     [`DGN_DATA_W-1:0] window_q_reg                                           [0:BINS-1];
  reg     [`DGN_DATA_W-1:0] sample_count_reg;
  reg                       copy_reg;

  wire    [      BIN_W-1:0] bin_i = s_i[`DGN_SAMPLE_W-1] ? -s_i : s_i;
  wire    [      BIN_W-1:0] bin_q = s_q[`DGN_SAMPLE_W-1] ? -s_q : s_q;
  wire                      counting = s_valid && (window != {`DGN_DATA_W{1'b0}});
  wire    [`DGN_DATA_W-1:0] sample_count_next = sample_count_reg + 1'b1;
  wire                      window_end = counting && (sample_count_next == window);
  reg     [`DGN_DATA_W-1:0] selected_i;
  reg     [`DGN_DATA_W-1:0] selected_q;
  reg     [`DGN_DATA_W-1:0] selected_window;

  integer                   bin;

  // bins past 8 cannot occur, the muxes keep them out of the netlist
  always @* begin
    selected_i = {`DGN_DATA_W{1'b0}};
    selected_q = {`DGN_DATA_W{1'b0}};
    selected_window = {`DGN_DATA_W{1'b0}};
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      if (bin_i == bin[BIN_W-1:0]) selected_i = live_i_reg[bin];
      if (bin_q == bin[BIN_W-1:0]) selected_q = live_q_reg[bin];
      if (read_bin == bin[BIN_W-1:0])
        selected_window = read_q ? window_q_reg[bin] : window_i_reg[bin];
    end
  end

  wire [`DGN_DATA_W-1:0] count_i_next = selected_i + 1'b1;
  wire [`DGN_DATA_W-1:0] count_q_next = selected_q + 1'b1;

  // the copy runs in the clock after the last sample of a window, which
  // never carries a sample because frames are ten clocks apart
  always @(posedge clk) begin
    if (!rst_n) begin
      sample_count_reg <= {`DGN_DATA_W{1'b0}};
      copy_reg <= 1'b0;
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        live_i_reg[bin]   <= {`DGN_DATA_W{1'b0}};
        live_q_reg[bin]   <= {`DGN_DATA_W{1'b0}};
        window_i_reg[bin] <= {`DGN_DATA_W{1'b0}};
        window_q_reg[bin] <= {`DGN_DATA_W{1'b0}};
      end
    end else if (restart) begin
      sample_count_reg <= {`DGN_DATA_W{1'b0}};
      copy_reg <= 1'b0;
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        live_i_reg[bin] <= {`DGN_DATA_W{1'b0}};
        live_q_reg[bin] <= {`DGN_DATA_W{1'b0}};
      end
    end else if (copy_reg) begin
      copy_reg <= 1'b0;
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        window_i_reg[bin] <= live_i_reg[bin];
        window_q_reg[bin] <= live_q_reg[bin];
        live_i_reg[bin]   <= {`DGN_DATA_W{1'b0}};
        live_q_reg[bin]   <= {`DGN_DATA_W{1'b0}};
      end
    end else if (counting) begin
      sample_count_reg <= window_end ? {`DGN_DATA_W{1'b0}} : sample_count_next;
      copy_reg         <= window_end;
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        if (bin_i == bin[BIN_W-1:0]) live_i_reg[bin] <= count_i_next;
        if (bin_q == bin[BIN_W-1:0]) live_q_reg[bin] <= count_q_next;
      end
    end
  end

  assign read_count = selected_window;

endmodule
