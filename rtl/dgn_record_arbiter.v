`include "dgn_defs.vh"

module dgn_record_arbiter #(
    parameter SOURCES = 3
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [            SOURCES-1:0] s_rec_valid,
    output wire [            SOURCES-1:0] s_rec_ready,
    input  wire [SOURCES*`DGN_DATA_W-1:0] s_rec_data,
    input  wire [            SOURCES-1:0] s_rec_last,
    input  wire [   `DGN_OUT_LEVEL_W-1:0] fifo_room,
    output wire                           fifo_write,
    output wire [        `DGN_DATA_W-1:0] fifo_write_data,
    output wire                           record_drop
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_HEADER = 2'd1;
  localparam [1:0] STATE_BODY = 2'd2;

  localparam SEQUENCE_W = 16;
  localparam LENGTH_W = 7;

  reg     [            1:0] state_reg;
  reg     [            1:0] state_next;
  reg     [    SOURCES-1:0] grant_reg;
  reg     [    SOURCES-1:0] grant_next;
  reg                       dropping_reg;
  reg                       dropping_next;
  reg     [ SEQUENCE_W-1:0] sequence_reg;
  reg     [ SEQUENCE_W-1:0] sequence_next;

  // write stage
  reg                       write_reg;
  reg                       write_next;
  reg                       drop_reg;
  reg                       drop_next;
  reg     [`DGN_DATA_W-1:0] write_data_n_reg;
  reg     [`DGN_DATA_W-1:0] write_data_next;

  wire    [    SOURCES-1:0] after_last;
  wire    [    SOURCES-1:0] later_requests;
  wire    [    SOURCES-1:0] candidates;
  wire    [    SOURCES-1:0] choice;
  reg     [`DGN_DATA_W-1:0] word;
  wire                      word_valid;
  wire                      word_last;
  wire                      accept;
  wire                      in_record;
  wire    [   LENGTH_W-1:0] length;
  wire                      fits;

  integer                   source;

  // round robin, starting after the last grant, which is held through idle
  assign after_last     = ~(grant_reg | (grant_reg - 1'b1));
  assign later_requests = s_rec_valid & after_last;
  assign candidates     = (later_requests != {SOURCES{1'b0}}) ? later_requests : s_rec_valid;
  assign choice         = candidates & (~candidates + 1'b1);

  always @(*) begin
    word = {`DGN_DATA_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (grant_reg[source]) begin
        word = word | s_rec_data[source*`DGN_DATA_W+:`DGN_DATA_W];
      end
    end
  end

  assign word_valid  = |(s_rec_valid & grant_reg);
  assign word_last   = |(s_rec_last & grant_reg);
  assign in_record   = (state_reg == STATE_HEADER) || (state_reg == STATE_BODY);
  assign s_rec_ready = in_record ? grant_reg : {SOURCES{1'b0}};
  assign accept      = in_record && word_valid;

  // room check on the header, which the granted source holds until it is taken
  assign length      = word[`DGN_RECORD_LENGTH];
  assign fits        = fifo_room > {{(`DGN_OUT_LEVEL_W - LENGTH_W) {1'b0}}, length};

  always @(*) begin
    state_next      = state_reg;
    grant_next      = grant_reg;
    dropping_next   = dropping_reg;
    sequence_next   = sequence_reg;
    write_next      = 1'b0;
    drop_next       = 1'b0;
    write_data_next = word;

    case (state_reg)
      STATE_IDLE: begin
        if (s_rec_valid != {SOURCES{1'b0}}) begin
          grant_next = choice;
          state_next = STATE_HEADER;
        end
      end

      STATE_HEADER: begin
        write_data_next = {word[`DGN_DATA_W-1:SEQUENCE_W], sequence_reg};
        if (accept) begin
          dropping_next = !fits;
          write_next    = fits;
          drop_next     = !fits;
          if (fits) begin
            sequence_next = sequence_reg + 1'b1;
          end
          state_next = word_last ? STATE_IDLE : STATE_BODY;
        end
      end

      STATE_BODY: begin
        if (accept) begin
          write_next = !dropping_reg;
          if (word_last) begin
            state_next = STATE_IDLE;
          end
        end
      end

      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= STATE_IDLE;
      grant_reg    <= {1'b1, {(SOURCES - 1) {1'b0}}};
      dropping_reg <= 1'b0;
      sequence_reg <= {SEQUENCE_W{1'b0}};
      write_reg    <= 1'b0;
      drop_reg     <= 1'b0;
    end else begin
      state_reg    <= state_next;
      grant_reg    <= grant_next;
      dropping_reg <= dropping_next;
      sequence_reg <= sequence_next;
      write_reg    <= write_next;
      drop_reg     <= drop_next;
    end
  end

  // data only, write_reg says when it is valid, and held inverted so that the
  // flops' inverted outputs drive the fifo without an inverter on every bit
  always @(posedge clk) begin
    write_data_n_reg <= ~write_data_next;
  end

  assign fifo_write      = write_reg;
  assign fifo_write_data = ~write_data_n_reg;
  assign record_drop     = drop_reg;

endmodule
