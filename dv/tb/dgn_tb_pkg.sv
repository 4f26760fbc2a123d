`timescale 1ps / 1ps

package dgn_tb_pkg;

  localparam int KEYS = 512;
  localparam logic [31:0] FULL_MASK = 32'hffff_ffff;
  localparam int unsigned RECORD_CORRELATION = 1;
  localparam int unsigned RECORD_SYMBOL = 2;
  localparam int unsigned RECORD_STATUS = 4;

  // one record, from expect.txt or from the output fifo
  class dgn_record;
    int unsigned        record_type;
    int unsigned        source;
    int unsigned        length;
    int unsigned        sequence_number;
    int unsigned        line;
    int                 generation;
    bit                 optional;
    int                 group = -1;
    int                 branch;
    logic        [31:0] words           [$];
    logic        [31:0] masks           [$];

    function int unsigned key();
      return (record_type & 15) * 32 + (source & 31);
    endfunction

    function string header_text();
      return $sformatf("type %0d source %0d length %0d", record_type, source, length);
    endfunction

    function string words_text();
      string text = "";
      foreach (words[index]) begin
        if (index >= masks.size() || masks[index] == FULL_MASK)
          text = {text, $sformatf(" %08h", words[index])};
        else text = {text, $sformatf(" %08h/%08h", words[index] & masks[index], masks[index])};
      end
      return text;
    endfunction

    // first difference against an expected record, empty when they match
    function string compare(dgn_record expected);
      if (record_type != expected.record_type || source != expected.source ||
          length != expected.length)
        return $sformatf("header %s, expected %s", header_text(), expected.header_text());
      foreach (expected.words[index]) begin
        if (((words[index] ^ expected.words[index]) & expected.masks[index]) != 0)
          return $sformatf(
              "word %0d is %08h, expected %08h under mask %08h",
              index + 1,
              words[index],
              expected.words[index] & expected.masks[index],
              expected.masks[index]
          );
      end
      return "";
    endfunction
  endclass

  // one line of host.txt
  typedef enum int {
    OP_WRITE,
    OP_WRITE_ERROR,
    OP_READ,
    OP_READ_ERROR,
    OP_CORE_RESET,
    OP_CORE_RESET_READ,
    OP_READER,
    OP_WAIT,
    OP_POLL,
    OP_LIMIT
  } op_kind_t;

  typedef struct {
    longint      cycle;
    op_kind_t    kind;
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0]  strobe;
    int          count;
    int          line;
  } host_op_t;

  // text helpers

  function automatic void split_words(input string text, ref string words[$]);
    string word = "";
    words.delete();
    for (int index = 0; index < text.len(); index++) begin
      byte character = text.getc(index);
      if (character == " " || character == "\t" || character == "\n" || character == 8'd13) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit is_hex(input string word);
    if (word.len() == 0 || word.len() > 8) return 0;
    for (int index = 0; index < word.len(); index++) begin
      byte character = word.getc(index);
      if (!((character >= "0" && character <= "9") || (character >= "a" && character <= "f") ||
            (character >= "A" && character <= "F")))
        return 0;
    end
    return 1;
  endfunction

  function automatic bit is_decimal(input string word);
    if (word.len() == 0 || word.len() > 18) return 0;
    for (int index = 0; index < word.len(); index++) begin
      byte character = word.getc(index);
      if (character < "0" || character > "9") return 0;
    end
    return 1;
  endfunction

  // xorshift32, so that both simulators draw the same sequence from a seed
  function automatic int unsigned next_random(ref int unsigned state);
    if (state == 0) state = 32'h9e37_79b9;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned random_below(ref int unsigned state, input int unsigned limit);
    if (limit == 0) return 0;
    return next_random(state) % limit;
  endfunction

endpackage
