`include "dgn_defs.vh"

module dgn_irq #(
    parameter LANES = `DGN_LANES
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [`DGN_IRQ_W-1:0] events,
    input  wire                  status_write,
    input  wire                  enable_write,
    input  wire [`DGN_IRQ_W-1:0] write_data,
    output wire [`DGN_IRQ_W-1:0] status,
    output wire [`DGN_IRQ_W-1:0] enable,
    output wire                  irq,

    // event counters
    input  wire                   record_drop,
    input  wire                   sample_drop,
    input  wire [      LANES-1:0] dump_overrun,
    input  wire                   record_drops_clear,
    input  wire                   sample_drops_clear,
    input  wire                   dump_losses_clear,
    output wire [`DGN_DATA_W-1:0] record_drops,
    output wire [`DGN_DATA_W-1:0] sample_drops,
    output wire [`DGN_DATA_W-1:0] dump_losses
);

  localparam COUNT_W = `DGN_DATA_W;
  localparam STEP_W = 2;

  reg     [`DGN_IRQ_W-1:0] status_reg;
  reg     [`DGN_IRQ_W-1:0] status_next;
  reg     [`DGN_IRQ_W-1:0] enable_reg;
  reg     [`DGN_IRQ_W-1:0] enable_next;
  reg                      irq_reg;
  wire                     irq_next;

  reg     [   COUNT_W-1:0] record_drops_reg;
  reg     [   COUNT_W-1:0] record_drops_next;
  reg     [   COUNT_W-1:0] sample_drops_reg;
  reg     [   COUNT_W-1:0] sample_drops_next;
  reg     [   COUNT_W-1:0] dump_losses_reg;
  reg     [   COUNT_W-1:0] dump_losses_next;
  reg     [    STEP_W-1:0] dump_step;

  integer                  lane;

  function [COUNT_W-1:0] saturating_add;
    input [COUNT_W-1:0] count;
    input [STEP_W-1:0] step;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(COUNT_W + 1 - STEP_W) {1'b0}}, step};
      saturating_add = sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];
    end
  endfunction

  // status and enable, an event beats a clearing write
  always @(*) begin
    status_next = status_reg | events;
    enable_next = enable_reg;

    if (status_write) begin
      status_next = (status_reg & ~write_data) | events;
    end

    if (enable_write) begin
      enable_next = write_data;
    end
  end

  assign irq_next = |(status_next & enable_next);

  // counters, a write clears and an event in the same clock still counts
  always @(*) begin
    dump_step = {STEP_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      dump_step = dump_step + {{(STEP_W - 1) {1'b0}}, dump_overrun[lane]};
    end

    record_drops_next = saturating_add(record_drops_clear ? {COUNT_W{1'b0}} : record_drops_reg,
                                       {1'b0, record_drop});
    sample_drops_next = saturating_add(sample_drops_clear ? {COUNT_W{1'b0}} : sample_drops_reg,
                                       {1'b0, sample_drop});
    dump_losses_next =
        saturating_add(dump_losses_clear ? {COUNT_W{1'b0}} : dump_losses_reg, dump_step);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg       <= {`DGN_IRQ_W{1'b0}};
      enable_reg       <= {`DGN_IRQ_W{1'b0}};
      irq_reg          <= 1'b0;
      record_drops_reg <= {COUNT_W{1'b0}};
      sample_drops_reg <= {COUNT_W{1'b0}};
      dump_losses_reg  <= {COUNT_W{1'b0}};
    end else begin
      status_reg       <= status_next;
      enable_reg       <= enable_next;
      irq_reg          <= irq_next;
      record_drops_reg <= record_drops_next;
      sample_drops_reg <= sample_drops_next;
      dump_losses_reg  <= dump_losses_next;
    end
  end

  assign status       = status_reg;
  assign enable       = enable_reg;
  assign irq          = irq_reg;
  assign record_drops = record_drops_reg;
  assign sample_drops = sample_drops_reg;
  assign dump_losses  = dump_losses_reg;

endmodule
