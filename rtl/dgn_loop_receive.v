`include "dgn_defs.vh"

module dgn_loop_receive #(
    parameter ADDR_W = 9
) (
    input wire clk,
    input wire rst_n,

    input  wire                   s_job_valid,
    output wire                   s_job_ready,
    input  wire [`DGN_WORD_W-1:0] s_job_data,
    input  wire                   s_job_last,

    output wire                   ram_write,
    output wire [     ADDR_W-1:0] ram_addr,
    output wire [`DGN_WORD_W-1:0] ram_wdata,

    output wire job_queued,
    output wire job_slot,
    input  wire job_done,
    output wire busy
);

  localparam WORD_W = `DGN_WORD_W;
  localparam INDEX_W = 5;

  reg [INDEX_W-1:0] index_reg;
  reg receiving_reg;
  reg write_slot_reg;
  reg read_slot_reg;
  reg [1:0] reserved_reg;
  reg [1:0] complete_reg;
  reg ready_reg;
  reg write_reg;
  reg last_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [WORD_W-1:0] data_reg;

  wire take = s_job_valid && ready_reg;
  wire take_header = take && !receiving_reg;
  wire take_last = take && s_job_last;
  wire [INDEX_W-1:0] index = receiving_reg ? index_reg : {INDEX_W{1'b0}};

  // slot s word k is job-area word {s, k}, rows 12 to 15 of every channel
  wire [5:0] area_word = {write_slot_reg, index};
  wire [ADDR_W-1:0] area_addr = {area_word[5:2], 3'b011, area_word[1:0]};

  reg [1:0] reserved_next;
  reg [1:0] complete_next;
  wire receiving_next = take ? !s_job_last : receiving_reg;

  always @(*) begin
    reserved_next = reserved_reg;
    complete_next = complete_reg;
    if (take_header) reserved_next[write_slot_reg] = 1'b1;
    if (last_reg) complete_next[~write_slot_reg] = 1'b1;
    if (job_done) begin
      reserved_next[read_slot_reg] = 1'b0;
      complete_next[read_slot_reg] = 1'b0;
    end
  end

  // words are written one clock after they are taken
  always @(posedge clk) begin
    addr_reg <= area_addr;
    data_reg <= s_job_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg      <= {INDEX_W{1'b0}};
      receiving_reg  <= 1'b0;
      write_slot_reg <= 1'b0;
      read_slot_reg  <= 1'b0;
      reserved_reg   <= 2'b00;
      complete_reg   <= 2'b00;
      ready_reg      <= 1'b0;
      write_reg      <= 1'b0;
      last_reg       <= 1'b0;
    end else begin
      if (take) index_reg <= index + 1'b1;
      if (take_last) write_slot_reg <= !write_slot_reg;
      if (job_done) read_slot_reg <= !read_slot_reg;
      receiving_reg <= receiving_next;
      reserved_reg  <= reserved_next;
      complete_reg  <= complete_next;
      ready_reg     <= !(&reserved_next) || receiving_next;
      write_reg     <= take;
      last_reg      <= take_last;
    end
  end

  assign s_job_ready = ready_reg;
  assign ram_write   = write_reg;
  assign ram_addr    = addr_reg;
  assign ram_wdata   = data_reg;
  assign job_queued  = complete_reg[read_slot_reg];
  assign job_slot    = read_slot_reg;
  assign busy        = |reserved_reg;

endmodule
