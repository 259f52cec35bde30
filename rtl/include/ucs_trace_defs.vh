// Constants of the trace capture and replay block, included inside each module body.
// Vector bit order, entry layout and register map follow the trace specification.
// verilator lint_off UNUSEDPARAM

// Tapped vector: data_in 31:0, data_out 63:32, frame_start 64, route_swap 65,
// ack_from_output 69:66, ack_to_input 73:70.
localparam integer UCS_TRC_VEC_W = 74;
localparam integer UCS_TRC_IN_W = 38;
localparam integer UCS_TRC_OUT_W = 36;
localparam integer UCS_TRC_DIN_LSB = 0;
localparam integer UCS_TRC_DOUT_LSB = 32;
localparam integer UCS_TRC_FS_BIT = 64;
localparam integer UCS_TRC_SWAP_BIT = 65;
localparam integer UCS_TRC_AFO_LSB = 66;
localparam integer UCS_TRC_ATI_LSB = 70;
localparam integer UCS_TRC_BUS_W = 32;
localparam integer UCS_TRC_ACK_W = 4;
// The memory word seen through APB: three 32-bit words per entry.
localparam integer UCS_TRC_APB_WORDS = 3;
localparam integer UCS_TRC_APB_WORD_W = 96;
localparam integer UCS_TRC_REPEAT_MAX_W = 22;

// Trigger kinds (CAP_CFG.KIND)
localparam integer UCS_TRC_KIND_W = 2;
localparam [UCS_TRC_KIND_W-1:0] UCS_TRC_KIND_IMM = 2'd0;
localparam [UCS_TRC_KIND_W-1:0] UCS_TRC_KIND_NTH_FS = 2'd1;
localparam [UCS_TRC_KIND_W-1:0] UCS_TRC_KIND_PATTERN = 2'd2;
localparam [UCS_TRC_KIND_W-1:0] UCS_TRC_KIND_SOFTWARE = 2'd3;

// Capture engine states; the fourth code is illegal and decays to idle.
localparam integer UCS_TRC_CAP_STATE_W = 2;
localparam [UCS_TRC_CAP_STATE_W-1:0] UCS_TRC_CAP_IDLE = 2'd0;
localparam [UCS_TRC_CAP_STATE_W-1:0] UCS_TRC_CAP_ARMED = 2'd1;
localparam [UCS_TRC_CAP_STATE_W-1:0] UCS_TRC_CAP_POST = 2'd2;

// Replay read-ahead FIFO: three entries cover the read latency with runs of one; four keep
// the pointers a power of two.
localparam integer UCS_TRC_FIFO_DEPTH = 4;
localparam integer UCS_TRC_FIFO_PTR_W = 2;
localparam integer UCS_TRC_FIFO_CNT_W = 3;
localparam [UCS_TRC_FIFO_CNT_W-1:0] UCS_TRC_FIFO_FULL = 3'd4;

// Comparator alignment delay and the replay drain: the last vector is counted D + 3 edges
// after its drive register stops.
localparam integer UCS_TRC_DELAY_W = 4;
localparam integer UCS_TRC_DELAY_MAX = 15;
localparam [UCS_TRC_DELAY_W-1:0] UCS_TRC_DELAY_MAX_FIELD = 4'd15;
localparam integer UCS_TRC_DRAIN_W = 5;
localparam [UCS_TRC_DRAIN_W-1:0] UCS_TRC_CMP_LATENCY = 5'd3;

// APB indirect memory access phases
localparam integer UCS_TRC_MEM_PHASE_W = 2;
localparam [UCS_TRC_MEM_PHASE_W-1:0] UCS_TRC_MEM_IDLE = 2'd0;
localparam [UCS_TRC_MEM_PHASE_W-1:0] UCS_TRC_MEM_ISSUE = 2'd1;
localparam [UCS_TRC_MEM_PHASE_W-1:0] UCS_TRC_MEM_DATA = 2'd2;

// Identifier: block code, major and minor version
localparam [7:0] UCS_TRC_VERSION_MAJOR = 8'd1;
localparam [7:0] UCS_TRC_VERSION_MINOR = 8'd0;

// Register offsets from UCS_APB_BLOCK_BASE on
localparam [11:0] UCS_TRC_REG_STATE = 12'h010;
localparam [11:0] UCS_TRC_REG_PARAMS = 12'h014;
localparam [11:0] UCS_TRC_REG_CAP_CFG = 12'h020;
localparam [11:0] UCS_TRC_REG_CAP_PRE = 12'h024;
localparam [11:0] UCS_TRC_REG_CAP_POST = 12'h028;
localparam [11:0] UCS_TRC_REG_CAP_TRIG_N = 12'h02C;
localparam [11:0] UCS_TRC_REG_CAP_PAT0 = 12'h030;
localparam [11:0] UCS_TRC_REG_CAP_PAT1 = 12'h034;
localparam [11:0] UCS_TRC_REG_CAP_PAT2 = 12'h038;
localparam [11:0] UCS_TRC_REG_CAP_MASK0 = 12'h03C;
localparam [11:0] UCS_TRC_REG_CAP_MASK1 = 12'h040;
localparam [11:0] UCS_TRC_REG_CAP_MASK2 = 12'h044;
localparam [11:0] UCS_TRC_REG_CAP_START = 12'h048;
localparam [11:0] UCS_TRC_REG_CAP_COUNT = 12'h04C;
localparam [11:0] UCS_TRC_REG_CAP_TRIG_IDX = 12'h050;
localparam [11:0] UCS_TRC_REG_RPL_CFG = 12'h060;
localparam [11:0] UCS_TRC_REG_RPL_LEN = 12'h064;
localparam [11:0] UCS_TRC_REG_RPL_LOOPS = 12'h068;
localparam [11:0] UCS_TRC_REG_CMP_DELAY = 12'h080;
localparam [11:0] UCS_TRC_REG_CMP_SKIP = 12'h084;
localparam [11:0] UCS_TRC_REG_CMP_MASK0 = 12'h088;
localparam [11:0] UCS_TRC_REG_CMP_MASK1 = 12'h08C;
localparam [11:0] UCS_TRC_REG_CMP_VECTORS = 12'h090;
localparam [11:0] UCS_TRC_REG_CMP_MISMATCHES = 12'h094;
localparam [11:0] UCS_TRC_REG_CMP_FIRST_IDX = 12'h098;
localparam [11:0] UCS_TRC_REG_CMP_FIRST_EXP0 = 12'h09C;
localparam [11:0] UCS_TRC_REG_CMP_FIRST_EXP1 = 12'h0A0;
localparam [11:0] UCS_TRC_REG_CMP_FIRST_ACT0 = 12'h0A4;
localparam [11:0] UCS_TRC_REG_CMP_FIRST_ACT1 = 12'h0A8;
localparam [11:0] UCS_TRC_REG_MEM_ADDR = 12'h0C0;
localparam [11:0] UCS_TRC_REG_MEM_DATA0 = 12'h0C4;
localparam [11:0] UCS_TRC_REG_MEM_DATA1 = 12'h0C8;
localparam [11:0] UCS_TRC_REG_MEM_DATA2 = 12'h0CC;

// CTRL command bits
localparam integer UCS_TRC_CTRL_CAP_START = 0;
localparam integer UCS_TRC_CTRL_CAP_STOP = 1;
localparam integer UCS_TRC_CTRL_CAP_TRIG = 2;
localparam integer UCS_TRC_CTRL_RPL_START = 4;
localparam integer UCS_TRC_CTRL_RPL_STOP = 5;

// STATUS bits (sticky, write 1 to clear) and their count
localparam integer UCS_TRC_STATUS_W = 8;
localparam integer UCS_TRC_ST_CAP_TRIGGERED = 0;
localparam integer UCS_TRC_ST_CAP_DONE = 1;
localparam integer UCS_TRC_ST_CAP_FULL = 2;
localparam integer UCS_TRC_ST_RPL_DONE = 3;
localparam integer UCS_TRC_ST_CMP_MISMATCH = 4;
localparam integer UCS_TRC_ST_ERR_BUSY = 5;
localparam integer UCS_TRC_ST_ERR_LEN = 6;
localparam integer UCS_TRC_ST_ERR_ZERO = 7;

// STATE bits
localparam integer UCS_TRC_STATE_CAP_ARMED = 0;
localparam integer UCS_TRC_STATE_CAP_POST = 1;
localparam integer UCS_TRC_STATE_CAP_MEM_BUSY = 2;
localparam integer UCS_TRC_STATE_RPL_RUN = 4;
localparam integer UCS_TRC_STATE_RPL_BUSY = 5;

// Field positions inside configuration registers
localparam integer UCS_TRC_CAP_CFG_LOOP = 4;
localparam integer UCS_TRC_RPL_CFG_CONT = 0;
localparam integer UCS_TRC_RPL_CFG_CMP_EN = 4;
localparam integer UCS_TRC_MEM_ADDR_SEL = 31;
localparam integer UCS_TRC_PARAMS_RPL_AW_LSB = 8;
localparam integer UCS_TRC_PARAMS_REPEAT_W_LSB = 16;
localparam integer UCS_TRC_PARAMS_DELAY_MAX_LSB = 24;
// verilator lint_on UNUSEDPARAM
