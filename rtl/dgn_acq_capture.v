`include "dgn_defs.vh"

module dgn_acq_capture #(
    parameter WORDS  = 2560,
    parameter WORD_W = 12
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [    `DGN_CHIP_W-1:0] code_length,
    input  wire [                4:0] threshold,
    input  wire                       s_frame_valid,
    input  wire [  `DGN_SAMPLE_W-1:0] s_frame_i,
    input  wire [  `DGN_SAMPLE_W-1:0] s_frame_q,
    input  wire [`DGN_POSITION_W-1:0] s_frame_position,
    input  wire [  `DGN_PERIOD_W-1:0] s_frame_period,
    input  wire                       read_enable,
    input  wire                       read_bank,
    input  wire [         WORD_W-1:0] read_address,
    output wire [               31:0] read_data,
    output reg                        done_valid,
    output reg  [  `DGN_PERIOD_W-1:0] done_period,
    output wire [  `DGN_PERIOD_W-1:0] writing_period,
    output wire [`DGN_POSITION_W-1:0] frames_left
);

  localparam PAIR_W = `DGN_POSITION_W - 1;

  // pair sums and requantization
  reg [`DGN_SAMPLE_W-1:0] first_i_reg;
  reg [`DGN_SAMPLE_W-1:0] first_q_reg;
  reg pair_valid_reg;
  reg [PAIR_W-1:0] pair_reg;
  reg pair_last_reg;
  reg bank_reg;
  reg [`DGN_PERIOD_W-1:0] period_reg;
  reg open_reg;
  reg [3:0] nibble_reg;

  wire [`DGN_POSITION_W-1:0] last_position = {code_length, 2'b00} - 1'b1;
  wire frame_last = (s_frame_position == last_position);

  wire signed [4:0] sum_i = $signed(
      {s_frame_i[`DGN_SAMPLE_W-1], s_frame_i}
  ) + $signed(
      {first_i_reg[`DGN_SAMPLE_W-1], first_i_reg}
  );
  wire signed [4:0] sum_q = $signed(
      {s_frame_q[`DGN_SAMPLE_W-1], s_frame_q}
  ) + $signed(
      {first_q_reg[`DGN_SAMPLE_W-1], first_q_reg}
  );

  function [1:0] requantize;
    input signed [4:0] value;
    input [4:0] limit;
    reg negative;
    reg [5:0] magnitude;
    begin
      negative   = value[4];
      magnitude  = negative ? -{value[4], value} : {value[4], value};
      requantize = {negative, (magnitude >= {1'b0, limit})};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      first_i_reg    <= {`DGN_SAMPLE_W{1'b0}};
      first_q_reg    <= {`DGN_SAMPLE_W{1'b0}};
      pair_valid_reg <= 1'b0;
      pair_reg       <= {PAIR_W{1'b0}};
      pair_last_reg  <= 1'b0;
      bank_reg       <= 1'b0;
      period_reg     <= {`DGN_PERIOD_W{1'b0}};
      open_reg       <= 1'b0;
      nibble_reg     <= 4'd0;
    end else begin
      pair_valid_reg <= 1'b0;
      if (s_frame_valid) begin
        if (!s_frame_position[0]) begin
          first_i_reg <= s_frame_i;
          first_q_reg <= s_frame_q;
        end else begin
          pair_valid_reg <= 1'b1;
          nibble_reg     <= {requantize(sum_q, threshold), requantize(sum_i, threshold)};
          pair_reg       <= s_frame_position[`DGN_POSITION_W-1:1];
          pair_last_reg  <= frame_last;
        end

        // a capture only counts from the first sample of its period
        if (s_frame_position == {`DGN_POSITION_W{1'b0}}) begin
          open_reg   <= 1'b1;
          bank_reg   <= s_frame_period[0];
          period_reg <= s_frame_period;
        end
      end
    end
  end

  // word assembly, eight pairs a word; the first pair of a word clears the
  // rest, so the word register itself is the write data
  reg [31:0] word_reg;
  reg write_reg;
  reg [WORD_W-1:0] write_address_reg;
  reg write_bank_reg;
  reg write_last_reg;

  wire [2:0] slot = pair_reg[2:0];
  wire [31:0] word_base = (slot == 3'd0) ? 32'd0 : word_reg;
  wire [31:0] word_next = word_base | ({28'd0, nibble_reg} << {slot, 2'b00});

  always @(posedge clk) begin
    if (pair_valid_reg && open_reg) word_reg <= word_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg         <= 1'b0;
      write_address_reg <= {WORD_W{1'b0}};
      write_bank_reg    <= 1'b0;
      write_last_reg    <= 1'b0;
    end else begin
      write_reg      <= 1'b0;
      write_last_reg <= 1'b0;
      if (pair_valid_reg && open_reg && (slot == 3'd7 || pair_last_reg)) begin
        write_reg         <= 1'b1;
        write_address_reg <= pair_reg[PAIR_W-1:3];
        write_bank_reg    <= bank_reg;
        write_last_reg    <= pair_last_reg;
      end
    end
  end

  // capture done once the last word is written
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid  <= 1'b0;
      done_period <= {`DGN_PERIOD_W{1'b0}};
    end else begin
      done_valid <= write_reg && write_last_reg;
      if (write_reg && write_last_reg) done_period <= period_reg;
    end
  end

  // frames left in the period, for the replay budget
  reg [`DGN_POSITION_W-1:0] left_reg;

  always @(posedge clk) begin
    if (!rst_n) left_reg <= {`DGN_POSITION_W{1'b0}};
    else if (s_frame_valid) left_reg <= last_position - s_frame_position;
  end

  assign frames_left = left_reg;
  assign writing_period = period_reg;

  // banks, the writer owns the port of the filling bank
  wire [31:0] bank_data[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      // no access in reset, where the write register may still hold its power-up value
      wire writing = rst_n && write_reg && (write_bank_reg == bank);
      wire reading = rst_n && read_enable && (read_bank == bank);

      dgn_ram_1p #(
          .DEPTH (WORDS),
          .WIDTH (32),
          .ADDR_W(WORD_W)
      ) u_bank (
          .clk  (clk),
          .en   (writing || reading),
          .we   (writing),
          .addr (writing ? write_address_reg : read_address),
          .wdata(word_reg),
          .rdata(bank_data[bank])
      );
    end
  endgenerate

  reg read_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) read_bank_reg <= 1'b0;
    else if (read_enable) read_bank_reg <= read_bank;
  end

  assign read_data = bank_data[read_bank_reg];

endmodule
