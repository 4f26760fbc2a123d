`include "dgn_defs.vh"
`include "dgn_seq_context.vh"

module dgn_seq_words (
    input wire [4:0] kind,
    input wire [4:0] index,

    input wire [31:0] memory_word,
    input wire [31:0] header,
    input wire [31:0] word_a,
    input wire [31:0] word_b,
    input wire [31:0] word_c,
    input wire [31:0] word_d,

    output reg  [ 4:0] length,
    output wire [ 1:0] target,
    output wire        next_from_memory,
    output wire [ 6:0] next_word,
    output reg  [31:0] next_held,
    output wire [31:0] data
);

  localparam [1:0] SHAPE_PLAIN = 2'd0;
  localparam [1:0] SHAPE_LFSR = 2'd1;
  localparam [1:0] SHAPE_SECONDARY = 2'd2;
  localparam [1:0] SHAPE_ZERO = 2'd3;

  // {from memory, word, shape, temporary} of word i of a stream
  function [11:0] source;
    input [4:0] k;
    input [4:0] i;
    reg m;
    reg [6:0] w;
    reg [1:0] s;
    reg [1:0] t;
    begin
      m = 1'b0;
      w = 7'd0;
      s = SHAPE_PLAIN;
      t = 2'd0;
      case (k)
        `SEQ_STREAM_JOB_SUMS, `SEQ_STREAM_JOB_FLL: begin
          m = 1'b1;
          w = `SEQ_W_SUMS + {2'd0, i} - 7'd1;
        end
        `SEQ_STREAM_JOB_ZERO: s = SHAPE_ZERO;
        `SEQ_STREAM_JOB_INIT, `SEQ_STREAM_CTL_RATE: t = (i == 5'd1) ? 2'd0 : 2'd1;
        `SEQ_STREAM_CTL_ARM: begin
          m = 1'b1;
          case (i)
            5'd1: w = `SEQ_W_INIT_CARRIER;
            5'd2: w = `SEQ_W_INIT_CODE;
            5'd3: w = `SEQ_W_INIT_PHASE;
            5'd4: begin
              w = `SEQ_W_INIT_DATA;
              s = SHAPE_LFSR;
            end
            5'd5: begin
              w = `SEQ_W_INIT_PILOT;
              s = SHAPE_LFSR;
            end
            5'd6: begin
              w = `SEQ_W_INIT_SECONDARY;
              s = SHAPE_SECONDARY;
            end
            default: w = `SEQ_W_ARM_TIME;
          endcase
        end
        `SEQ_STREAM_CTL_SECONDARY: t = 2'd2;
        `SEQ_STREAM_REACQ: begin
          case (i)
            5'd1: begin
              m = 1'b1;
              w = `SEQ_W_RECORDED_CARRIER;
            end
            5'd2: t = 2'd2;
            5'd3: begin
              m = 1'b1;
              w = `SEQ_W_INIT_DATA;
              s = SHAPE_LFSR;
            end
            default: begin
              m = 1'b1;
              w = `SEQ_W_INIT_PILOT;
              s = SHAPE_LFSR;
            end
          endcase
        end
        `SEQ_STREAM_REC_CORR: begin
          if (i == 5'd1) begin
            t = 2'd2;
          end else if (i == 5'd2) begin
            t = 2'd3;
          end else begin
            m = 1'b1;
            w = `SEQ_W_SUMS + {2'd0, i} - 7'd3;
          end
        end
        `SEQ_STREAM_REC_SYMBOL: begin
          if (i == 5'd1) begin
            t = 2'd2;
          end else begin
            m = 1'b1;
            w = `SEQ_W_SYMBOL;
          end
        end
        `SEQ_STREAM_REC_STATUS: begin
          case (i)
            5'd1: t = 2'd2;
            5'd2: t = 2'd0;
            5'd3: t = 2'd1;
            default: t = 2'd3;
          endcase
        end
        default: s = SHAPE_ZERO;
      endcase
      source = {m, w, s, t};
    end
  endfunction

  wire from_memory;
  wire [6:0] this_word_unused;
  wire [1:0] shape;
  wire [1:0] this_temp_unused;
  wire [1:0] next_shape;
  wire [1:0] next_temp;
  reg [31:0] memory_data;

  assign {from_memory, this_word_unused, shape, this_temp_unused} = source(kind, index);
  assign {next_from_memory, next_word, next_shape, next_temp} = source(kind, index + 5'd1);
  assign target = kind[4:3];

  always @(*) begin
    case (kind)
      `SEQ_STREAM_JOB_SUMS, `SEQ_STREAM_JOB_ZERO: length = 5'd13;
      `SEQ_STREAM_JOB_FLL: length = 5'd17;
      `SEQ_STREAM_JOB_INIT, `SEQ_STREAM_CTL_RATE: length = 5'd3;
      `SEQ_STREAM_CTL_ARM: length = 5'd8;
      `SEQ_STREAM_CTL_SECONDARY: length = 5'd2;
      `SEQ_STREAM_REACQ: length = 5'd5;
      `SEQ_STREAM_REC_CORR: length = 5'd15;
      `SEQ_STREAM_REC_SYMBOL: length = 5'd3;
      `SEQ_STREAM_REC_STATUS: length = 5'd5;
      default: length = 5'd1;
    endcase
  end

  // a word not read from memory is held in the header temporary from the move before it
  always @(*) begin
    case (next_temp)
      2'd0: next_held = word_a;
      2'd1: next_held = word_b;
      2'd2: next_held = word_c;
      default: next_held = word_d;
    endcase
    if (next_shape == SHAPE_ZERO) next_held = 32'd0;
  end

  always @(*) begin
    case (shape)
      SHAPE_LFSR: memory_data = {6'd0, memory_word[28:16], memory_word[12:0]};
      SHAPE_SECONDARY: memory_data = {22'd0, memory_word[12:8], memory_word[4:0]};
      default: memory_data = memory_word;
    endcase
  end

  assign data = (from_memory && (index != 5'd0)) ? memory_data : header;

endmodule
