`ifndef DGN_DEFS_VH
`define DGN_DEFS_VH

// sizes
`define DGN_LANES            2
`define DGN_LANE_CHANNELS    8
`define DGN_CHANNELS         16
`define DGN_CHANNEL_W        4
`define DGN_SLOT_W           3
`define DGN_FRAME_CLOCKS     10

// samples and counters
`define DGN_SAMPLE_W         4
`define DGN_POSITION_W       16
`define DGN_PERIOD_W         32
`define DGN_PERIOD_LOW_W     16

// code
`define DGN_LFSR_W           13
`define DGN_CHIP_W           14
`define DGN_SEC_W            20
`define DGN_SEC_INDEX_W      5
`define DGN_SEC_LENGTH_W     5
`define DGN_SYMBOL_W         16
`define DGN_MAX_LENGTH       10230

// nco and correlators
`define DGN_PHASE_W          32
`define DGN_RATE_W           32
`define DGN_CYCLES_W         32
`define DGN_CARRIER_STATE_W  3
`define DGN_WIPED_W          6
`define DGN_SPACING_W        5
`define DGN_SUM_W            22
`define DGN_SUMS             12
`define DGN_DUMP_SUMS_W      264
`define DGN_COHERENT_W       32
`define DGN_COHERENT_SUMS_W  384
`define DGN_GEN_W            4
`define DGN_TP_W             7

// sum order within a dump or a loop job, lowest slice first
`define DGN_SUM_PEI          0
`define DGN_SUM_PEQ          1
`define DGN_SUM_PPI          2
`define DGN_SUM_PPQ          3
`define DGN_SUM_PLI          4
`define DGN_SUM_PLQ          5
`define DGN_SUM_DEI          6
`define DGN_SUM_DEQ          7
`define DGN_SUM_DPI          8
`define DGN_SUM_DPQ          9
`define DGN_SUM_DLI          10
`define DGN_SUM_DLQ          11

// loop numerics
`define DGN_ANGLE_W          32
`define DGN_CORDIC_STEPS     16
`define DGN_CODE_PER_CARRIER 32'd37347542

// apb and configuration bus
`define DGN_ADDR_W           12
`define DGN_DATA_W           32
`define DGN_ID_VALUE         32'h4447_4E01

// global registers
`define DGN_REG_ID             12'h000
`define DGN_REG_CAPABILITY     12'h004
`define DGN_REG_DATA_TAPS      12'h010
`define DGN_REG_PILOT_TAPS     12'h014
`define DGN_REG_CODE_LENGTH    12'h018
`define DGN_REG_SEC_DATA       12'h01C
`define DGN_REG_SEC_PILOT      12'h020
`define DGN_REG_CODE_NOMINAL   12'h024
`define DGN_REG_SAMPLE_POS     12'h030
`define DGN_REG_PERIOD_COUNT   12'h034
`define DGN_REG_IRQ_STATUS     12'h040
`define DGN_REG_IRQ_ENABLE     12'h044
`define DGN_REG_FIFO_THRESHOLD 12'h048
`define DGN_REG_FIFO_DATA      12'h050
`define DGN_REG_FIFO_LEVEL     12'h054
`define DGN_REG_RECORD_DROPS   12'h058
`define DGN_REG_SAMPLE_DROPS   12'h05C
`define DGN_REG_DUMP_LOSSES    12'h060

// front-end and search windows
`define DGN_REG_BLANK_CONFIG   12'h100
`define DGN_REG_BLANK_COUNT    12'h104
`define DGN_REG_HIST_WINDOW    12'h108
`define DGN_REG_HIST_I0        12'h140
`define DGN_REG_HIST_Q0        12'h170
`define DGN_REG_JOB_BASE       12'h200
`define DGN_REG_REACQ_CONFIG   12'h240
`define DGN_REG_REACQ_THRESHOLD 12'h244
`define DGN_REACQ_CONFIG_RESET 32'h000A_0102
`define DGN_ARM_TIME_W         32
`define DGN_ARM_LEAD_PERIODS   8

// channel window, offsets within a channel
`define DGN_CHANNEL_BASE       12'h800
`define DGN_CHANNEL_STRIDE     12'h080
`define DGN_CH_COMMAND         7'h00
`define DGN_CH_CONFIG          7'h04
`define DGN_CH_STATUS_INTERVAL 7'h08
`define DGN_CH_ARM_TIME        7'h0C
`define DGN_CH_INIT_CARRIER    7'h10
`define DGN_CH_INIT_CODE_RATE  7'h14
`define DGN_CH_INIT_CODE_PHASE 7'h18
`define DGN_CH_INIT_DATA       7'h1C
`define DGN_CH_INIT_PILOT      7'h20
`define DGN_CH_INIT_SECONDARY  7'h24
`define DGN_CH_RATE_CARRIER    7'h28
`define DGN_CH_RATE_CODE       7'h2C
`define DGN_CH_STATUS          7'h30
`define DGN_CH_CARRIER_COEF0   7'h40
`define DGN_CH_CARRIER_COEF1   7'h44
`define DGN_CH_CARRIER_COEF2   7'h48
`define DGN_CH_CODE_COEF0      7'h4C
`define DGN_CH_CODE_COEF1      7'h50
`define DGN_CH_CODE_COEF2      7'h54
`define DGN_CH_CARRIER_AIDING  7'h58
`define DGN_CH_CODE_AIDING     7'h5C
`define DGN_CH_AIDING_COMMIT   7'h60
`define DGN_CH_CUSUM_DRIFT     7'h64
`define DGN_CH_CUSUM_THRESHOLD 7'h68
`define DGN_CH_LOCK_CONFIG     7'h6C
`define DGN_CH_FLL_COEF        7'h70
`define DGN_CH_PULLIN_COEF0    7'h74
`define DGN_CH_PULLIN_COEF1    7'h78
`define DGN_CH_CN0_CONFIG      7'h7C
`define DGN_CH_PULLIN_CONFIG   7'h34
`define DGN_CH_SYNC_CONFIG     7'h38
`define DGN_CH_SYNC_THRESHOLD  7'h3C
`define DGN_CH_LOOP_FIRST      7'h40

// channel commands
`define DGN_COMMAND_HANDOFF    2'd1
`define DGN_COMMAND_STOP       2'd2
`define DGN_COMMAND_MODE       2'd3

// channel config fields
`define DGN_CONFIG_SPACING     4:0
`define DGN_CONFIG_TP          14:8
`define DGN_CONFIG_TRACK_MODE  17:16
`define DGN_CONFIG_START_PULLIN 19
`define DGN_CONFIG_RECORDS     20
`define DGN_CONFIG_LOOP        21
`define DGN_CONFIG_CARRIER_AIDED 22
`define DGN_CONFIG_CARRIER_ORDER3 23
`define DGN_CONFIG_CODE_ORDER2 24
`define DGN_CONFIG_SYMBOLS     25

// fallback policies
`define DGN_FALLBACK_PULLIN    2'd0
`define DGN_FALLBACK_CODE_ONLY 2'd1
`define DGN_FALLBACK_REACQUIRE 2'd2
`define DGN_FALLBACK_STOP      2'd3

// track modes
`define DGN_TRACK_PILOT_PLL    2'd0
`define DGN_TRACK_DUAL_CUSUM   2'd1
`define DGN_TRACK_CODE_ONLY    2'd2

// channel states
`define DGN_STATE_W            3
`define DGN_STATE_IDLE         3'd0
`define DGN_STATE_ARMED        3'd1
`define DGN_STATE_PULLIN       3'd2
`define DGN_STATE_NH_SYNC      3'd3
`define DGN_STATE_TRACK        3'd4
`define DGN_STATE_REACQUIRE    3'd5

// record header
`define DGN_RECORD_TYPE        31:28
`define DGN_RECORD_SOURCE      27:23
`define DGN_RECORD_LENGTH      22:16
`define DGN_RECORD_SEQUENCE    15:0
`define DGN_RECORD_CORRELATION 4'd1
`define DGN_RECORD_SYMBOL      4'd2
`define DGN_RECORD_OBSERVABLES 4'd3
`define DGN_RECORD_STATUS      4'd4
`define DGN_RECORD_PEAKS       4'd5
`define DGN_LENGTH_CORRELATION 7'd14
`define DGN_LENGTH_SYMBOL      7'd2
`define DGN_LENGTH_OBSERVABLES 7'd6
`define DGN_LENGTH_STATUS      7'd4
`define DGN_LENGTH_PEAKS       7'd12
`define DGN_SOURCE_HOST_JOB    5'd31

// output fifo
`define DGN_OUT_FIFO_DEPTH     1024
`define DGN_OUT_LEVEL_W        12

// interrupt status bits
`define DGN_IRQ_W              14
`define DGN_IRQ_FIFO_LEVEL     0
`define DGN_IRQ_FIFO_OVERFLOW  1
`define DGN_IRQ_SEARCH_DONE    2
`define DGN_IRQ_TIC_LATCHED    3
`define DGN_IRQ_LOCK_CHANGE    4
`define DGN_IRQ_STATE_CHANGE   5
`define DGN_IRQ_SAMPLE_OVERFLOW 6
`define DGN_IRQ_SAMPLE_GAP     7
`define DGN_IRQ_DUMP_OVERRUN   8
`define DGN_IRQ_LOOP_LATE      9
`define DGN_IRQ_TIC_OVERRUN    10
`define DGN_IRQ_MISSED_ARM     11
`define DGN_IRQ_SEARCH_SKIP    12
`define DGN_IRQ_JOB_REFUSED    13

// lane control operations
`define DGN_LANE_OP_W          3
`define DGN_LANE_OP_ARM        3'd0
`define DGN_LANE_OP_STOP       3'd1
`define DGN_LANE_OP_RATE       3'd2
`define DGN_LANE_OP_HALF_DUMP  3'd3
`define DGN_LANE_OP_SECONDARY  3'd4

// lane events to the sequencer
`define DGN_LANE_EVENT_W       2
`define DGN_LANE_EVENT_START   2'd0
`define DGN_LANE_EVENT_MISSED  2'd1
`define DGN_LANE_EVENT_LATE    2'd2

// loop job flags
`define DGN_JOB_FLAGS_W        5
`define DGN_JOB_CARRIER_AIDED  0
`define DGN_JOB_CARRIER_ORDER3 1
`define DGN_JOB_CODE_ORDER2    2
`define DGN_JOB_TRACK_MODE     4:3

// loop job types
`define DGN_JOB_TYPE_W         3
`define DGN_JOB_TRACK          3'd0
`define DGN_JOB_INIT           3'd1
`define DGN_JOB_STOP           3'd2
`define DGN_JOB_FLL            3'd3
`define DGN_JOB_COSTAS         3'd4
`define DGN_JOB_RESUME         3'd5
`define DGN_JOB_COAST          3'd6

// first-half prompt sums of a FLL job, lowest slice first
`define DGN_HALF_SUMS_W        128
`define DGN_HALF_PI            0
`define DGN_HALF_PQ            1
`define DGN_HALF_DI            2
`define DGN_HALF_DQ            3
`define DGN_CN0_W              16

// word streams between units: 32-bit words, header first, last on the final word
`define DGN_WORD_W             32

// lane control stream header
`define DGN_CTL_OP             2:0
`define DGN_CTL_SLOT           5:3
`define DGN_CTL_GENERATION     9:6
`define DGN_CTL_HALF_DUMP      10
`define DGN_CTL_SECONDARY_MASK 12:11
`define DGN_CTL_SPACING        17:13
`define DGN_CTL_PERIOD         31:16
`define DGN_LANE_OP_SPACING    3'd5
`define DGN_CTL_ARM_WORDS      8
`define DGN_CTL_RATE_WORDS     3
`define DGN_CTL_SECONDARY_WORDS 2

// loop job stream header
`define DGN_JOB_HDR_TYPE       2:0
`define DGN_JOB_HDR_CHANNEL    6:3
`define DGN_JOB_HDR_GENERATION 10:7
`define DGN_JOB_HDR_FLAGS      15:11
`define DGN_JOB_HDR_PERIOD     31:16
`define DGN_JOB_SUM_WORDS      13
`define DGN_JOB_FLL_WORDS      17
`define DGN_JOB_INIT_WORDS     3

// reacquisition request stream header
`define DGN_REACQ_HDR_CHANNEL     3:0
`define DGN_REACQ_HDR_GENERATION  7:4
`define DGN_REACQ_HDR_PILOT_INDEX 12:8
`define DGN_REACQ_HDR_PERIOD      31:16
`define DGN_REACQ_WORDS           5

// drain of one tap-sum bank through the squarer, in clocks
`define DGN_DRAIN_CLOCKS_DUAL  264
`define DGN_DRAIN_CLOCKS_PILOT 264
`define DGN_REPLAY_SETUP       64

`endif
