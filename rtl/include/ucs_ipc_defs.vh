// Constants of the input port controller: crossing word, pipeline entries, I.432 modes,
// register map, counter and status bit numbers; included in the module body. Each unit takes a subset, so unused ones are expected here.
// verilator lint_off UNUSEDPARAM

// Crossing word: {soc, last, octet}
localparam integer IPC_XW = 10;
localparam integer IPC_X_SOC_BIT = 9;
localparam integer IPC_X_LAST_BIT = 8;
localparam integer IPC_XFIFO_DEPTH = 16;
localparam integer IPC_SYNC_STAGES = 2;

// Octet count of a cell on the line side and in delineation
localparam integer IPC_CNT_W = 6;
localparam [IPC_CNT_W-1:0] IPC_CNT_ZERO = 6'd0;
localparam [IPC_CNT_W-1:0] IPC_CNT_ONE = 6'd1;
localparam [IPC_CNT_W-1:0] IPC_CNT_HDR_LAST = 6'd4;
localparam [IPC_CNT_W-1:0] IPC_CNT_HEC = 6'd5;
localparam [IPC_CNT_W-1:0] IPC_CNT_CELL = 6'd53;

// Pipeline entry kinds
localparam integer IPC_ENT_W = 3;
localparam [IPC_ENT_W-1:0] IPC_ENT_HDR = 3'd0;
localparam [IPC_ENT_W-1:0] IPC_ENT_DATA = 3'd1;
localparam [IPC_ENT_W-1:0] IPC_ENT_DATA_END = 3'd2;
localparam [IPC_ENT_W-1:0] IPC_ENT_END = 3'd3;
localparam [IPC_ENT_W-1:0] IPC_ENT_SHORT = 3'd4;
localparam [IPC_ENT_W-1:0] IPC_ENT_LONG = 3'd5;
localparam [IPC_ENT_W-1:0] IPC_ENT_ORPHAN = 3'd6;

// Slot geometry: 16 words of 32 bits, word 0 the header, words 1 .. 12 the payload
localparam integer IPC_WORD_IDX_W = 4;
localparam [IPC_WORD_IDX_W-1:0] IPC_WORD_HDR = 4'd0;
localparam [IPC_WORD_IDX_W-1:0] IPC_WORD_FIRST = 4'd1;
localparam [IPC_WORD_IDX_W-1:0] IPC_WORD_SECOND = 4'd2;
localparam [IPC_WORD_IDX_W-1:0] IPC_WORD_LAST = 4'd12;
localparam [IPC_WORD_IDX_W-1:0] IPC_WORD_DONE = 4'd13;

// HEC verdict classes
localparam integer IPC_HEC_W = 2;
localparam [IPC_HEC_W-1:0] IPC_HEC_OK = 2'd0;
localparam [IPC_HEC_W-1:0] IPC_HEC_SINGLE = 2'd1;
localparam [IPC_HEC_W-1:0] IPC_HEC_MULTI = 2'd2;
localparam integer IPC_HEC_CODE_BITS = 40;

// I.432 receiver modes
localparam IPC_MODE_CORRECTION = 1'b0;
localparam IPC_MODE_DETECTION = 1'b1;

// Table entry: 62 bits, DATA0 = bits 31:0, DATA1 = bits 61:32 (DATA1 bit 31 at bit 61)
localparam integer IPC_TBL_W = 62;
localparam integer IPC_TBL_MVCI_LSB = 0;
localparam integer IPC_TBL_MVPI_LSB = 16;
localparam integer IPC_TBL_DEST_LSB = 28;
localparam integer IPC_TBL_OVCI_LSB = 32;
localparam integer IPC_TBL_OVPI_LSB = 48;
localparam integer IPC_TBL_PRIO_BIT = 60;
localparam integer IPC_TBL_VALID_BIT = 61;
localparam integer IPC_VPI_W = 12;
localparam integer IPC_VCI_W = 16;
localparam integer IPC_DEST_W = 4;
// DATA1 word bits stored in the entry: 28:0 and 31
localparam integer IPC_D1_LOW_W = 29;
localparam integer IPC_D1_VALID_BIT = 31;

// Fill counts and thresholds, and the parameter limits they allow
localparam integer IPC_FILL_W = 8;
localparam integer IPC_SLOTS_MAX = 128;
localparam integer IPC_TBL_AW_MAX = 12;

// Register map (block registers from UCS_APB_BLOCK_BASE)
localparam [11:0] IPC_REG_LAUNCH = 12'h010;
localparam [11:0] IPC_REG_ACK = 12'h014;
localparam [11:0] IPC_REG_FRAME_LEN = 12'h018;
localparam [11:0] IPC_REG_RETRY_LIMIT = 12'h01C;
localparam [11:0] IPC_REG_CLP_TH = 12'h020;
localparam [11:0] IPC_REG_STATE = 12'h024;
localparam [11:0] IPC_REG_MISS_HDR = 12'h028;
localparam [11:0] IPC_REG_TBL_ADDR = 12'h02C;
localparam [11:0] IPC_REG_TBL_DATA0 = 12'h030;
localparam [11:0] IPC_REG_TBL_DATA1 = 12'h034;
localparam [11:0] IPC_REG_QRAM_ADDR = 12'h038;
localparam [11:0] IPC_REG_QRAM_DATA = 12'h03C;
localparam [11:0] IPC_REG_CNT_BASE = 12'h040;
localparam [11:0] IPC_REG_MAP_END = 12'h080;
localparam [7:0] IPC_ID_MAJOR = 8'd1;
localparam [7:0] IPC_ID_MINOR = 8'd0;

// CTRL bits
localparam integer IPC_CTRL_ENABLE_BIT = 0;
localparam integer IPC_CTRL_HEC_CORRECT_BIT = 1;
localparam integer IPC_CTRL_DEPLOY_BIT = 2;
localparam integer IPC_CTRL_PORT_LSB = 4;
localparam [31:0] IPC_CTRL_MASK = 32'h0000_00F7;
localparam [31:0] IPC_CTRL_RESET = 32'h0000_0006;

// Register resets: the 16x16 fabric defaults of the link, selective discard off
localparam [7:0] IPC_LAUNCH_RESET = 8'd6;
localparam [7:0] IPC_ACK_RESET = 8'd37;
localparam [15:0] IPC_FRAME_LEN_RESET = 16'd64;
localparam [7:0] IPC_RETRY_RESET = 8'd0;
localparam [15:0] IPC_CLP_TH_RESET = 16'hFFFF;
// The offer may change at t0 + 1 when LAUNCH is at least this in the registers at t0 - 3,
// t0 - 2 and t0 - 1, from which the frames that can start at t0 to t0 + 2 take theirs
localparam [7:0] IPC_LAUNCH_LATE_MIN = 8'd4;
localparam integer IPC_LAUNCH_DELAY = 4;

// Counters, in address order from IPC_REG_CNT_BASE
localparam integer IPC_CNT_NUM = 16;
localparam integer IPC_C_RX_CELLS = 0;
localparam integer IPC_C_RX_SHORT = 1;
localparam integer IPC_C_RX_LONG = 2;
localparam integer IPC_C_HEC_ERR = 3;
localparam integer IPC_C_HEC_CORR = 4;
localparam integer IPC_C_UNASSIGNED = 5;
localparam integer IPC_C_MISS = 6;
localparam integer IPC_C_QDROP_HI = 7;
localparam integer IPC_C_QDROP_LO = 8;
localparam integer IPC_C_CLP_DROP = 9;
localparam integer IPC_C_QUEUED = 10;
localparam integer IPC_C_LAUNCHED = 11;
localparam integer IPC_C_DELIVERED = 12;
localparam integer IPC_C_RETRIES = 13;
localparam integer IPC_C_RETRY_DROPS = 14;
localparam integer IPC_C_RX_ORPHAN = 15;

// STATUS bits
localparam integer IPC_ST_W = 11;
localparam integer IPC_ST_CFG_ERR = 0;
localparam integer IPC_ST_RX_LEN = 1;
localparam integer IPC_ST_HEC_ERR = 2;
localparam integer IPC_ST_HEC_CORR = 3;
localparam integer IPC_ST_MISS = 4;
localparam integer IPC_ST_QDROP = 5;
localparam integer IPC_ST_CLP_DROP = 6;
localparam integer IPC_ST_RETRY_DROP = 7;
localparam integer IPC_ST_CUT = 8;
localparam integer IPC_ST_LINE_OVF = 9;
localparam integer IPC_ST_ORPHAN = 10;
// verilator lint_on UNUSEDPARAM
