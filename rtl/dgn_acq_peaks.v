`include "dgn_defs.vh"

module dgn_acq_peaks #(
    parameter TAG_W    = 20,
    parameter ENERGY_W = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `DGN_CHIP_W-1:0] code_length,
    input  wire                     job_start,
    input  wire [             31:0] job_threshold,
    input  wire                     job_stop_enable,
    input  wire [              3:0] job_number,
    input  wire [              4:0] source,
    input  wire [             14:0] offset_base,
    input  wire                     cancel,
    input  wire                     running,
    input  wire                     s_cell_valid,
    input  wire [              5:0] s_cell_offset,
    input  wire [        TAG_W-1:0] s_cell_tag,
    input  wire [     ENERGY_W-1:0] s_cell_energy,
    input  wire                     s_cell_last,
    output reg                      stop,
    output wire                     detected,
    output wire [              7:0] best_bin,
    output wire [             15:0] best_offset,
    input  wire                     record_start,
    input  wire [`DGN_PERIOD_W-1:0] group_period,
    input  wire [`DGN_PERIOD_W-1:0] captures,
    output reg                      record_done,
    output wire                     m_rec_valid,
    input  wire                     m_rec_ready,
    output wire [  `DGN_DATA_W-1:0] m_rec_data,
    output wire                     m_rec_last
);

  localparam PEAKS = 4;

  // offsets are kept below 2L, at most 32,766, and a job counts at most 255
  // bins of 2L cells, below 2^23, because the duplicates are left out
  localparam OFFSET_W = 15;
  localparam PLACE_W = 8 + OFFSET_W;
  localparam COUNT_W = 23;
  localparam [3:0] WORD_LAST = 4'd12;

  // job settings held for the record
  reg stop_enable_reg;
  reg [3:0] number_reg;
  reg closed_reg;

  // cell in, counted from the job's first cell; a cell 2L or more above it
  // is a duplicate, and the offset is kept modulo 2L
  wire [15:0] offset = {s_cell_tag[9:0], s_cell_offset};
  wire duplicate = (offset >= {1'b0, code_length, 1'b0});
  wire [16:0] offset_sum = {1'b0, offset} + {2'b00, offset_base};
  wire [16:0] offset_less = offset_sum - {2'b00, code_length, 1'b0};
  wire [OFFSET_W-1:0] offset_code = offset_less[16] ? offset_sum[OFFSET_W-1:0] :
      offset_less[OFFSET_W-1:0];
  wire [2:0] unused_offset_top = {offset_sum[16:OFFSET_W], offset_less[OFFSET_W]};
  wire ignore = s_cell_tag[TAG_W-2];
  wire group_end = s_cell_tag[TAG_W-1] && s_cell_last;
  wire take = s_cell_valid && running && !closed_reg && !ignore && !duplicate;

  // top four in rank order, highest first; empty ranks are always below the
  // full ones and hold the threshold as their energy, so they compare as it
  reg [ENERGY_W-1:0] energy_reg[0:PEAKS-1];
  reg [PLACE_W-1:0] place_reg[0:PEAKS-1];
  reg [PEAKS-1:0] full_reg;

  // a taken cell waits a clock as the candidate, then climbs from the lowest
  // rank, one comparison a clock; the drain leaves four clocks between cells,
  // so the next candidate loads as the last step places this one
  reg climbing_reg;
  reg [1:0] step_reg;
  reg [ENERGY_W-1:0] candidate_energy_reg;
  reg [PLACE_W-1:0] candidate_place_reg;

  // the threshold passes through the candidate into every rank in the clock
  // after the job start, and no cell can arrive that early
  reg filling_reg;

  wire beats = candidate_energy_reg > energy_reg[step_reg];
  wire climb = climbing_reg && beats;
  wire settle = climbing_reg && !beats;
  wire top = climb && (step_reg == 2'd0);
  wire [PEAKS:0] below = {{(PEAKS - 1) {1'b0}}, 2'b10} << step_reg;

  assign detected = |full_reg;
  assign best_bin = place_reg[0][PLACE_W-1:OFFSET_W];
  assign best_offset = {{(16 - OFFSET_W) {1'b0}}, place_reg[0][OFFSET_W-1:0]};

  // noise floor sum and count
  reg     [       31:0] sum_low_reg;
  reg                   carry_reg;
  reg     [COUNT_W-1:0] sum_high_reg;
  reg     [COUNT_W-1:0] cells_reg;
  reg                   check_reg;

  // floor division and record
  reg     [        5:0] divide_reg;
  reg                   sending_reg;
  reg     [        3:0] word_reg;

  wire    [  COUNT_W:0] remainder_double = {sum_high_reg, sum_low_reg[31]};
  wire    [  COUNT_W:0] remainder_less = remainder_double - {1'b0, cells_reg};
  wire                  dividing = (divide_reg != 6'd0);

  integer               index;

  always @(posedge clk) begin
    if (job_start) candidate_energy_reg <= job_threshold;
    else if (take) candidate_energy_reg <= s_cell_energy;
    if (take) candidate_place_reg <= {s_cell_tag[17:10], offset_code};

    if (filling_reg) begin
      for (index = 0; index < PEAKS; index = index + 1) energy_reg[index] <= candidate_energy_reg;
    end else begin
      for (index = 1; index < PEAKS; index = index + 1) begin
        if (climb && below[index]) begin
          energy_reg[index] <= energy_reg[index-1];
          place_reg[index]  <= place_reg[index-1];
        end else if (settle && below[index]) begin
          energy_reg[index] <= candidate_energy_reg;
          place_reg[index]  <= candidate_place_reg;
        end
      end
      if (top) begin
        energy_reg[0] <= candidate_energy_reg;
        place_reg[0]  <= candidate_place_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      closed_reg   <= 1'b1;
      stop         <= 1'b0;
      check_reg    <= 1'b0;
      carry_reg    <= 1'b0;
      sum_low_reg  <= 32'd0;
      sum_high_reg <= {COUNT_W{1'b0}};
      cells_reg    <= {COUNT_W{1'b0}};
      divide_reg   <= 6'd0;
      sending_reg  <= 1'b0;
      word_reg     <= 4'd0;
      record_done  <= 1'b0;
      full_reg     <= {PEAKS{1'b0}};
      climbing_reg <= 1'b0;
      step_reg     <= 2'd0;
      filling_reg  <= 1'b0;
    end else begin
      stop        <= 1'b0;
      record_done <= 1'b0;
      filling_reg <= job_start;
      if (s_cell_valid && running && !closed_reg && group_end) check_reg <= 1'b1;
      else if (!climbing_reg) check_reg <= 1'b0;

      if (job_start) begin
        stop_enable_reg <= job_stop_enable;
        number_reg      <= job_number;
        closed_reg      <= 1'b0;
        carry_reg       <= 1'b0;
        sum_low_reg     <= 32'd0;
        sum_high_reg    <= {COUNT_W{1'b0}};
        cells_reg       <= {COUNT_W{1'b0}};
        full_reg        <= {PEAKS{1'b0}};
        climbing_reg    <= 1'b0;
        check_reg       <= 1'b0;
      end else begin
        // insertion: the lowest rank drops out when the candidate beats it,
        // every rank it beats moves down, and it settles below the first
        // rank it does not beat, or drops out itself
        if (take) begin
          climbing_reg <= 1'b1;
          step_reg     <= 2'd3;
        end else if (climbing_reg) begin
          step_reg <= step_reg - 1'b1;
          if (settle || top) climbing_reg <= 1'b0;
        end

        for (index = 1; index < PEAKS; index = index + 1) begin
          if (climb && below[index]) full_reg[index] <= full_reg[index-1];
          else if (settle && below[index]) full_reg[index] <= 1'b1;
        end
        if (top) full_reg[0] <= 1'b1;

        // the high word takes the carry a clock later
        carry_reg <= 1'b0;
        if (take) begin
          {carry_reg, sum_low_reg} <= {1'b0, sum_low_reg} + {1'b0, s_cell_energy};
          cells_reg <= cells_reg + 1'b1;
        end
        if (carry_reg) sum_high_reg <= sum_high_reg + 1'b1;

        // detection at the end of a group
        if (check_reg && !climbing_reg && stop_enable_reg && detected) begin
          stop       <= 1'b1;
          closed_reg <= 1'b1;
        end
        if (cancel) closed_reg <= 1'b1;

        // floor = sum / cells, one quotient bit a clock into the low word
        if (record_start) begin
          closed_reg <= 1'b1;
          divide_reg <= 6'd32;
        end
        if (dividing) begin
          divide_reg <= divide_reg - 1'b1;
          if (cells_reg == {COUNT_W{1'b0}}) begin
            sum_low_reg  <= 32'd0;
            sum_high_reg <= {COUNT_W{1'b0}};
          end else begin
            sum_low_reg <= {sum_low_reg[30:0], !remainder_less[COUNT_W]};
            sum_high_reg <= remainder_less[COUNT_W] ? remainder_double[COUNT_W-1:0] :
                remainder_less[COUNT_W-1:0];
          end
          if (divide_reg == 6'd1) begin
            sending_reg <= 1'b1;
            word_reg    <= 4'd0;
          end
        end

        if (sending_reg && m_rec_ready) begin
          word_reg <= word_reg + 1'b1;
          if (word_reg == WORD_LAST) begin
            sending_reg <= 1'b0;
            record_done <= 1'b1;
          end
        end
      end
    end
  end

  // record words, each peak its place and then its energy from words 5 and 6 on
  wire [3:0] peak_word = word_reg - 4'd5;
  wire [1:0] rank = peak_word[2:1];
  wire [1:0] unused_peak_word = {peak_word[3], peak_word[0]};
  wire [PLACE_W-1:0] rank_place = place_reg[rank];
  wire [`DGN_DATA_W-1:0] head_peak = !full_reg[rank] ? {`DGN_DATA_W{1'b0}} :
      word_reg[0] ? {8'd0, rank_place[PLACE_W-1:OFFSET_W], 1'b0, rank_place[OFFSET_W-1:0]} :
      energy_reg[rank];

  reg [`DGN_DATA_W-1:0] word;

  always @(*) begin
    case (word_reg)
      4'd0: word = {`DGN_RECORD_PEAKS, source, `DGN_LENGTH_PEAKS, {`DGN_PERIOD_LOW_W{1'b0}}};
      4'd1: word = {27'd0, detected, number_reg};
      4'd2: word = group_period;
      4'd3: word = sum_low_reg;
      4'd4: word = captures;
      default: word = head_peak;
    endcase
  end

  assign m_rec_valid = sending_reg;
  assign m_rec_data  = word;
  assign m_rec_last  = sending_reg && (word_reg == WORD_LAST);

endmodule
