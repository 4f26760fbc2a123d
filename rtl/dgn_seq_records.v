`include "dgn_defs.vh"

module dgn_seq_records #(
    parameter STATUS_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire                      s_status_valid,
    output wire                      s_status_ready,
    input  wire [`DGN_CHANNEL_W-1:0] s_status_channel,
    input  wire [   `DGN_DATA_W-1:0] s_status_word,
    input  wire [   `DGN_RATE_W-1:0] s_status_carrier,
    input  wire [   `DGN_RATE_W-1:0] s_status_code,
    input  wire [    `DGN_CN0_W-1:0] s_status_cn0,

    input  wire                            s_corr_valid,
    output wire                            s_corr_ready,
    output wire                            s_corr_locked,
    input  wire [      `DGN_CHANNEL_W-1:0] s_corr_channel,
    input  wire [         `DGN_DATA_W-1:0] s_corr_epoch,
    input  wire [         `DGN_DATA_W-1:0] s_corr_indices,
    input  wire [`DGN_COHERENT_SUMS_W-1:0] s_corr_sums,

    input  wire                      s_symbol_valid,
    output wire                      s_symbol_ready,
    output wire                      s_symbol_locked,
    input  wire [`DGN_CHANNEL_W-1:0] s_symbol_channel,
    input  wire [   `DGN_DATA_W-1:0] s_symbol_word,
    input  wire [   `DGN_DATA_W-1:0] s_symbol_value,

    output wire                   m_rec_valid,
    input  wire                   m_rec_ready,
    output reg  [`DGN_DATA_W-1:0] m_rec_data,
    output wire                   m_rec_last,

    input wire                      job_valid,
    input wire [`DGN_CHANNEL_W-1:0] job_channel,
    input wire [    `DGN_GEN_W-1:0] job_generation
);

  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_STATUS = 2'd1;
  localparam [1:0] OWNER_CORR = 2'd2;
  localparam [1:0] OWNER_SYMBOL = 2'd3;

  localparam integer CORR_SUMS_FIRST = 3;
  localparam POINTER_W = $clog2(STATUS_DEPTH);
  localparam ENTRY_W = `DGN_CHANNEL_W + `DGN_DATA_W + 2 * `DGN_RATE_W + `DGN_CN0_W;
  localparam [POINTER_W:0] STATUS_FULL = STATUS_DEPTH;
  localparam [`DGN_GEN_W-1:0] HALF_GENERATIONS = 1 << (`DGN_GEN_W - 1);

  // status record queue. The head is read from the memory's output, which holds while the
  // head is valid because no other read is issued until it is popped.
  reg [POINTER_W-1:0] write_pointer_reg;
  reg [POINTER_W-1:0] read_pointer_reg;
  reg [POINTER_W:0] stored_reg;
  reg fetch_reg;
  reg head_valid_reg;
  wire [ENTRY_W-1:0] head_entry;

  wire push = s_status_valid && s_status_ready;
  wire pop;
  wire fetch = (stored_reg != 0) && !head_valid_reg && !fetch_reg;

  assign s_status_ready = stored_reg != STATUS_FULL;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg <= {POINTER_W{1'b0}};
      stored_reg <= {(POINTER_W + 1) {1'b0}};
      fetch_reg <= 1'b0;
      head_valid_reg <= 1'b0;
    end else begin
      fetch_reg <= fetch;
      if (push) write_pointer_reg <= write_pointer_reg + 1'b1;
      if (fetch) read_pointer_reg <= read_pointer_reg + 1'b1;
      if (push && !fetch) stored_reg <= stored_reg + 1'b1;
      else if (fetch && !push) stored_reg <= stored_reg - 1'b1;
      if (fetch_reg) head_valid_reg <= 1'b1;
      else if (pop) head_valid_reg <= 1'b0;
    end
  end

  // a macro, where flops with their read mux cost about 12,000 cells
  dgn_ram_1r1w #(
      .DEPTH (STATUS_DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(POINTER_W),
      .MACROS(1)
  ) u_status_queue (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(read_pointer_reg),
      .rd_data(head_entry),
      .wr_en  (push),
      .wr_addr(write_pointer_reg),
      .wr_data({s_status_cn0, s_status_code, s_status_carrier, s_status_word, s_status_channel}),
      .wr_mask({ENTRY_W{1'b1}})
  );

  wire [`DGN_CHANNEL_W-1:0] head_channel = head_entry[0+:`DGN_CHANNEL_W];
  wire [`DGN_DATA_W-1:0] head_word = head_entry[`DGN_CHANNEL_W+:`DGN_DATA_W];
  wire [`DGN_RATE_W-1:0] head_carrier = head_entry[`DGN_CHANNEL_W+`DGN_DATA_W+:`DGN_RATE_W];
  wire [`DGN_RATE_W-1:0] head_code = head_entry[`DGN_CHANNEL_W+`DGN_DATA_W+`DGN_RATE_W+:`DGN_RATE_W];
  wire [`DGN_CN0_W-1:0] head_cn0 = head_entry[ENTRY_W-1-:`DGN_CN0_W];
  wire [`DGN_GEN_W-1:0] head_generation = head_word[4+:`DGN_GEN_W];
  wire [`DGN_GEN_W-1:0] job_age = job_generation - head_generation;

  // an Armed record waits while a loop job of an older generation of its channel is still
  // on the job port, so no older job follows it
  wire head_held = (head_word[`DGN_STATE_W-1:0] == `DGN_STATE_ARMED) && job_valid &&
      (job_channel == head_channel) && (job_age >= HALF_GENERATIONS);
  wire status_valid = head_valid_reg && !head_held;

  // record output
  reg [1:0] owner_reg;
  reg [1:0] owner_next;
  reg [3:0] word_reg;
  reg [3:0] word_next;

  wire transfer = m_rec_valid && m_rec_ready;
  wire [6:0] last_word = (owner_reg == OWNER_CORR) ? `DGN_LENGTH_CORRELATION :
      (owner_reg == OWNER_SYMBOL) ? `DGN_LENGTH_SYMBOL : `DGN_LENGTH_STATUS;
  wire at_last = {3'd0, word_reg} == last_word;

  always @(*) begin
    owner_next = owner_reg;
    word_next  = word_reg;
    if (owner_reg == OWNER_NONE) begin
      word_next = 4'd0;
      if (status_valid) owner_next = OWNER_STATUS;
      else if (s_corr_valid) owner_next = OWNER_CORR;
      else if (s_symbol_valid) owner_next = OWNER_SYMBOL;
    end else if (transfer) begin
      word_next = word_reg + 1'b1;
      if (at_last) owner_next = OWNER_NONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg <= OWNER_NONE;
      word_reg  <= 4'd0;
    end else begin
      owner_reg <= owner_next;
      word_reg  <= word_next;
    end
  end

  // record words
  wire [`DGN_DATA_W-1:0] sum_table[0:15];

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_sum_table
      if ((g >= CORR_SUMS_FIRST) && (g < CORR_SUMS_FIRST + `DGN_SUMS)) begin : g_sum
        assign sum_table[g] = s_corr_sums[(g-CORR_SUMS_FIRST)*`DGN_COHERENT_W+:`DGN_COHERENT_W];
      end else begin : g_header
        assign sum_table[g] = {`DGN_DATA_W{1'b0}};
      end
    end
  endgenerate

  always @(*) begin
    m_rec_data = {`DGN_DATA_W{1'b0}};
    if (owner_reg == OWNER_STATUS) begin
      case (word_reg)
        4'd0: begin
          m_rec_data[`DGN_RECORD_TYPE]   = `DGN_RECORD_STATUS;
          m_rec_data[`DGN_RECORD_SOURCE] = {1'b0, head_channel};
          m_rec_data[`DGN_RECORD_LENGTH] = `DGN_LENGTH_STATUS;
        end
        4'd1: m_rec_data = head_word;
        4'd2: m_rec_data = head_carrier;
        4'd3: m_rec_data = head_code;
        4'd4: m_rec_data = {{(`DGN_DATA_W - `DGN_CN0_W) {1'b0}}, head_cn0};
        default: ;
      endcase
    end else if (owner_reg == OWNER_CORR) begin
      case (word_reg)
        4'd0: begin
          m_rec_data[`DGN_RECORD_TYPE]   = `DGN_RECORD_CORRELATION;
          m_rec_data[`DGN_RECORD_SOURCE] = {1'b0, s_corr_channel};
          m_rec_data[`DGN_RECORD_LENGTH] = `DGN_LENGTH_CORRELATION;
        end
        4'd1: m_rec_data = s_corr_epoch;
        4'd2: m_rec_data = s_corr_indices;
        default: m_rec_data = sum_table[word_reg];
      endcase
    end else if (owner_reg == OWNER_SYMBOL) begin
      case (word_reg)
        4'd0: begin
          m_rec_data[`DGN_RECORD_TYPE]   = `DGN_RECORD_SYMBOL;
          m_rec_data[`DGN_RECORD_SOURCE] = {1'b0, s_symbol_channel};
          m_rec_data[`DGN_RECORD_LENGTH] = `DGN_LENGTH_SYMBOL;
        end
        4'd1: m_rec_data = s_symbol_word;
        default: m_rec_data = s_symbol_value;
      endcase
    end
  end

  assign m_rec_valid = owner_reg != OWNER_NONE;
  assign m_rec_last = at_last && (owner_reg != OWNER_NONE);
  assign pop = (owner_reg == OWNER_STATUS) && transfer && m_rec_last;
  assign s_corr_ready = (owner_reg == OWNER_CORR) && transfer && m_rec_last;
  assign s_corr_locked = owner_reg == OWNER_CORR;
  assign s_symbol_ready = (owner_reg == OWNER_SYMBOL) && transfer && m_rec_last;
  assign s_symbol_locked = owner_reg == OWNER_SYMBOL;

endmodule
