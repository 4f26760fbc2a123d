`include "dgn_defs.vh"
`include "dgn_loop_defs.vh"

module dgn_loop_rows #(
    parameter RATE_W = 32,
    parameter ROW_W = 5,
    parameter GEN_W = 4,
    parameter MOMENT2_W = 31,
    parameter MOMENT4_W = 54,
    parameter COUNT_W = 8,
    parameter RUN_W = 6,
    parameter [ROW_W-1:0] GENERATION_ROW = 5'd13,
    parameter [ROW_W-1:0] ACTIVE_CARRIER_ROW = 5'd14,
    parameter [ROW_W-1:0] ACTIVE_CODE_ROW = 5'd15
) (
    input wire [`DGN_LOOP_STATE_W-1:0] state_reg,
    input wire is_fll,
    input wire is_costas,
    input wire [RATE_W-1:0] saturated,
    input wire [GEN_W-1:0] generation,
    input wire h_reg,
    input wire [MOMENT2_W-1:0] moment2_reg,
    input wire [MOMENT4_W-1:0] moment4_reg,
    input wire locked_reg,
    input wire [RUN_W-1:0] run_reg,
    input wire [COUNT_W-1:0] count_reg,
    input wire [`DGN_CN0_W-1:0] cn0_reg,

    output reg ram_request,
    output reg ram_write,
    output reg [ROW_W-1:0] ram_row,
    output reg [RATE_W-1:0] ram_wdata,
    output reg [`DGN_LOOP_DEST_W-1:0] ram_dest
);

  localparam STATE_W = `DGN_LOOP_STATE_W;
  localparam DEST_W = `DGN_LOOP_DEST_W;
  localparam MOMENT4_HIGH_W = MOMENT4_W - RATE_W;

  // loop state rows, then the host registers at their window offsets
  localparam [ROW_W-1:0] W1C_ROW = 5'd0;
  localparam [ROW_W-1:0] W2C_ROW = 5'd1;
  localparam [ROW_W-1:0] W1D_ROW = 5'd2;
  localparam [ROW_W-1:0] GP_ROW = 5'd3;
  localparam [ROW_W-1:0] GN_ROW = 5'd4;
  localparam [ROW_W-1:0] LOCK_ROW = 5'd5;
  localparam [ROW_W-1:0] S2_ROW = 5'd6;
  localparam [ROW_W-1:0] S4_LOW_ROW = 5'd7;
  localparam [ROW_W-1:0] S4_HIGH_ROW = 5'd8;

  localparam OFFSET_W = 7;
  localparam [OFFSET_W-1:0] CARRIER_COEF0_OFFSET = `DGN_CH_CARRIER_COEF0;
  localparam [OFFSET_W-1:0] CARRIER_COEF1_OFFSET = `DGN_CH_CARRIER_COEF1;
  localparam [OFFSET_W-1:0] CARRIER_COEF2_OFFSET = `DGN_CH_CARRIER_COEF2;
  localparam [OFFSET_W-1:0] CODE_COEF0_OFFSET = `DGN_CH_CODE_COEF0;
  localparam [OFFSET_W-1:0] CODE_COEF1_OFFSET = `DGN_CH_CODE_COEF1;
  localparam [OFFSET_W-1:0] CUSUM_DRIFT_OFFSET = `DGN_CH_CUSUM_DRIFT;
  localparam [OFFSET_W-1:0] CUSUM_THRESHOLD_OFFSET = `DGN_CH_CUSUM_THRESHOLD;
  localparam [OFFSET_W-1:0] LOCK_CONFIG_OFFSET = `DGN_CH_LOCK_CONFIG;
  localparam [OFFSET_W-1:0] FLL_COEF_OFFSET = `DGN_CH_FLL_COEF;
  localparam [OFFSET_W-1:0] PULLIN_COEF0_OFFSET = `DGN_CH_PULLIN_COEF0;
  localparam [OFFSET_W-1:0] PULLIN_COEF1_OFFSET = `DGN_CH_PULLIN_COEF1;
  localparam [OFFSET_W-1:0] CN0_CONFIG_OFFSET = `DGN_CH_CN0_CONFIG;
  localparam [ROW_W-1:0] CARRIER_COEF0_ROW = CARRIER_COEF0_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CARRIER_COEF1_ROW = CARRIER_COEF1_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CARRIER_COEF2_ROW = CARRIER_COEF2_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CODE_COEF0_ROW = CODE_COEF0_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CODE_COEF1_ROW = CODE_COEF1_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CUSUM_DRIFT_ROW = CUSUM_DRIFT_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CUSUM_THRESHOLD_ROW = CUSUM_THRESHOLD_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] LOCK_CONFIG_ROW = LOCK_CONFIG_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] FLL_COEF_ROW = FLL_COEF_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] PULLIN_COEF0_ROW = PULLIN_COEF0_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] PULLIN_COEF1_ROW = PULLIN_COEF1_OFFSET[ROW_W+1:2];
  localparam [ROW_W-1:0] CN0_CONFIG_ROW = CN0_CONFIG_OFFSET[ROW_W+1:2];

  localparam [DEST_W-1:0] DEST_CARRIER_AIDING = `DGN_LOOP_DEST_CARRIER_AIDING;
  localparam [DEST_W-1:0] DEST_CODE_AIDING = `DGN_LOOP_DEST_CODE_AIDING;
  localparam [DEST_W-1:0] DEST_COEF = `DGN_LOOP_DEST_COEF;
  localparam [DEST_W-1:0] DEST_GN = `DGN_LOOP_DEST_GN;
  localparam [DEST_W-1:0] DEST_GP = `DGN_LOOP_DEST_GP;
  localparam [DEST_W-1:0] DEST_LOCK = `DGN_LOOP_DEST_LOCK;
  localparam [DEST_W-1:0] DEST_NONE = `DGN_LOOP_DEST_NONE;
  localparam [DEST_W-1:0] DEST_S2 = `DGN_LOOP_DEST_S2;
  localparam [DEST_W-1:0] DEST_S4_HIGH = `DGN_LOOP_DEST_S4_HIGH;
  localparam [DEST_W-1:0] DEST_S4_LOW = `DGN_LOOP_DEST_S4_LOW;

  localparam [STATE_W-1:0] INIT_STORE_W1C = `DGN_LOOP_INIT_STORE_W1C;
  localparam [STATE_W-1:0] INIT_STORE_W1D = `DGN_LOOP_INIT_STORE_W1D;
  localparam [STATE_W-1:0] READ_C0 = `DGN_LOOP_READ_C0;
  localparam [STATE_W-1:0] READ_C1 = `DGN_LOOP_READ_C1;
  localparam [STATE_W-1:0] READ_C2 = `DGN_LOOP_READ_C2;
  localparam [STATE_W-1:0] READ_CARRIER_AIDING = `DGN_LOOP_READ_CARRIER_AIDING;
  localparam [STATE_W-1:0] READ_CN0_CONFIG = `DGN_LOOP_READ_CN0_CONFIG;
  localparam [STATE_W-1:0] READ_CODE_AIDING = `DGN_LOOP_READ_CODE_AIDING;
  localparam [STATE_W-1:0] READ_DRIFT = `DGN_LOOP_READ_DRIFT;
  localparam [STATE_W-1:0] READ_GENERATION = `DGN_LOOP_READ_GENERATION;
  localparam [STATE_W-1:0] READ_GN = `DGN_LOOP_READ_GN;
  localparam [STATE_W-1:0] READ_GP = `DGN_LOOP_READ_GP;
  localparam [STATE_W-1:0] READ_K0 = `DGN_LOOP_READ_K0;
  localparam [STATE_W-1:0] READ_K1 = `DGN_LOOP_READ_K1;
  localparam [STATE_W-1:0] READ_LOCK = `DGN_LOOP_READ_LOCK;
  localparam [STATE_W-1:0] READ_LOCK_CONFIG = `DGN_LOOP_READ_LOCK_CONFIG;
  localparam [STATE_W-1:0] READ_S2 = `DGN_LOOP_READ_S2;
  localparam [STATE_W-1:0] READ_S4_HIGH = `DGN_LOOP_READ_S4_HIGH;
  localparam [STATE_W-1:0] READ_S4_LOW = `DGN_LOOP_READ_S4_LOW;
  localparam [STATE_W-1:0] READ_THRESHOLD = `DGN_LOOP_READ_THRESHOLD;
  localparam [STATE_W-1:0] READ_W1C = `DGN_LOOP_READ_W1C;
  localparam [STATE_W-1:0] READ_W1C_NEW = `DGN_LOOP_READ_W1C_NEW;
  localparam [STATE_W-1:0] READ_W1D = `DGN_LOOP_READ_W1D;
  localparam [STATE_W-1:0] READ_W1D_NEW = `DGN_LOOP_READ_W1D_NEW;
  localparam [STATE_W-1:0] READ_W2C = `DGN_LOOP_READ_W2C;
  localparam [STATE_W-1:0] READ_W2C_NEW = `DGN_LOOP_READ_W2C_NEW;
  localparam [STATE_W-1:0] STORE_W1C = `DGN_LOOP_STORE_W1C;
  localparam [STATE_W-1:0] STORE_W1D = `DGN_LOOP_STORE_W1D;
  localparam [STATE_W-1:0] STORE_W2C = `DGN_LOOP_STORE_W2C;
  localparam [STATE_W-1:0] WRITE_GENERATION = `DGN_LOOP_WRITE_GENERATION;
  localparam [STATE_W-1:0] WRITE_GN = `DGN_LOOP_WRITE_GN;
  localparam [STATE_W-1:0] WRITE_GP = `DGN_LOOP_WRITE_GP;
  localparam [STATE_W-1:0] WRITE_LOCK = `DGN_LOOP_WRITE_LOCK;
  localparam [STATE_W-1:0] WRITE_S2 = `DGN_LOOP_WRITE_S2;
  localparam [STATE_W-1:0] WRITE_S4_HIGH = `DGN_LOOP_WRITE_S4_HIGH;
  localparam [STATE_W-1:0] WRITE_S4_LOW = `DGN_LOOP_WRITE_S4_LOW;
  localparam [STATE_W-1:0] WRITE_W2C = `DGN_LOOP_WRITE_W2C;

  // row, destination and write data of each memory step
  always @(*) begin
    ram_request = 1'b1;
    ram_write   = 1'b0;
    ram_row     = W1C_ROW;
    ram_wdata   = saturated;
    ram_dest    = DEST_COEF;
    case (state_reg)
      READ_CARRIER_AIDING: begin
        ram_row  = ACTIVE_CARRIER_ROW;
        ram_dest = DEST_CARRIER_AIDING;
      end
      READ_CODE_AIDING: begin
        ram_row  = ACTIVE_CODE_ROW;
        ram_dest = DEST_CODE_AIDING;
      end
      READ_GENERATION: begin
        ram_row  = GENERATION_ROW;
        ram_dest = DEST_NONE;
      end
      WRITE_GENERATION: begin
        ram_write = 1'b1;
        ram_row   = GENERATION_ROW;
        ram_wdata = {{(RATE_W - GEN_W) {1'b0}}, generation};
      end
      READ_W1C, READ_W1C_NEW: ram_dest = DEST_NONE;
      READ_W2C, READ_W2C_NEW: begin
        ram_row  = W2C_ROW;
        ram_dest = DEST_NONE;
      end
      READ_W1D, READ_W1D_NEW: begin
        ram_row  = W1D_ROW;
        ram_dest = DEST_NONE;
      end
      READ_LOCK: begin
        ram_row  = LOCK_ROW;
        ram_dest = DEST_LOCK;
      end
      READ_GP: begin
        ram_row  = GP_ROW;
        ram_dest = DEST_GP;
      end
      READ_GN: begin
        ram_row  = GN_ROW;
        ram_dest = DEST_GN;
      end
      READ_DRIFT: ram_row = CUSUM_DRIFT_ROW;
      READ_THRESHOLD: ram_row = CUSUM_THRESHOLD_ROW;
      READ_C2: ram_row = CARRIER_COEF2_ROW;
      READ_C1: ram_row = is_fll ? FLL_COEF_ROW : is_costas ? PULLIN_COEF1_ROW : CARRIER_COEF1_ROW;
      READ_C0: ram_row = is_costas ? PULLIN_COEF0_ROW : CARRIER_COEF0_ROW;
      READ_K1: ram_row = CODE_COEF1_ROW;
      READ_K0: ram_row = CODE_COEF0_ROW;
      READ_LOCK_CONFIG: begin
        ram_row  = LOCK_CONFIG_ROW;
        ram_dest = DEST_CARRIER_AIDING;
      end
      READ_CN0_CONFIG: begin
        ram_row  = CN0_CONFIG_ROW;
        ram_dest = DEST_CODE_AIDING;
      end
      READ_S2: begin
        ram_row  = S2_ROW;
        ram_dest = DEST_S2;
      end
      READ_S4_LOW: begin
        ram_row  = S4_LOW_ROW;
        ram_dest = DEST_S4_LOW;
      end
      READ_S4_HIGH: begin
        ram_row  = S4_HIGH_ROW;
        ram_dest = DEST_S4_HIGH;
      end
      STORE_W1C, INIT_STORE_W1C: ram_write = 1'b1;
      STORE_W2C: begin
        ram_write = 1'b1;
        ram_row   = W2C_ROW;
      end
      WRITE_W2C: begin
        ram_write = 1'b1;
        ram_row   = W2C_ROW;
        ram_wdata = {RATE_W{1'b0}};
      end
      STORE_W1D, INIT_STORE_W1D: begin
        ram_write = 1'b1;
        ram_row   = W1D_ROW;
      end
      WRITE_GP: begin
        ram_write = 1'b1;
        ram_row   = GP_ROW;
        ram_wdata = {h_reg, moment2_reg};
      end
      WRITE_GN: begin
        ram_write = 1'b1;
        ram_row   = GN_ROW;
        ram_wdata = {1'b0, moment4_reg[MOMENT2_W-1:0]};
      end
      WRITE_LOCK: begin
        ram_write = 1'b1;
        ram_row   = LOCK_ROW;
        ram_wdata = {1'b0, locked_reg, run_reg, count_reg, cn0_reg};
      end
      WRITE_S2: begin
        ram_write = 1'b1;
        ram_row   = S2_ROW;
        ram_wdata = {1'b0, moment2_reg};
      end
      WRITE_S4_LOW: begin
        ram_write = 1'b1;
        ram_row   = S4_LOW_ROW;
        ram_wdata = moment4_reg[RATE_W-1:0];
      end
      WRITE_S4_HIGH: begin
        ram_write = 1'b1;
        ram_row   = S4_HIGH_ROW;
        ram_wdata = {{(RATE_W - MOMENT4_HIGH_W) {1'b0}}, moment4_reg[MOMENT4_W-1:RATE_W]};
      end
      default: ram_request = 1'b0;
    endcase
  end

endmodule
