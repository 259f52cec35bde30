// Constants of the frame start generator, included in the module body of each of its units.
// Register offsets and fields follow the register map of the fsgen specification.
// Each unit uses a subset of these constants, so unused ones are expected here.
// verilator lint_off UNUSEDPARAM

// Parameter limits: the tap register holds eight 4-bit taps, the link masks 32 bits.
localparam integer FSG_MAX_OUTPUTS = 8;
localparam integer FSG_MAX_LINKS = 32;

// Frame timer
localparam integer FSG_LEN_W = 16;
localparam [FSG_LEN_W-1:0] FSG_LEN_MIN = 16'd57;
localparam [FSG_LEN_W-1:0] FSG_LEN_RESET = 16'd64;
localparam integer FSG_CNT_W = 32;
localparam [FSG_CNT_W-1:0] FSG_CNT_MAX = 32'hFFFF_FFFF;

// Output stage: 4-bit taps, a delay line of 16 stages per output (stage 0 is the output flop)
localparam integer FSG_TAP_W = 4;
localparam integer FSG_TAP_STAGES = 16;

// Test modes: held-high length, cut offset, launch point and the element's frame-start delay;
// the cut position LAUNCH - ELEM_FS_DELAY + CUT_N is signed, -15 .. 510.
localparam integer FSG_HOLD_W = 8;
localparam integer FSG_CUTN_W = 8;
localparam integer FSG_LAUNCH_W = 8;
localparam integer FSG_EFSD_W = 4;
localparam integer FSG_CUT_W = 11;
localparam [FSG_HOLD_W-1:0] FSG_HOLD_LEN_RESET = 8'd2;
localparam [FSG_CUTN_W-1:0] FSG_CUT_N_RESET = 8'd1;
localparam [FSG_LAUNCH_W-1:0] FSG_LAUNCH_RESET = 8'd6;
localparam [FSG_EFSD_W-1:0] FSG_EFSD_RESET = 4'd5;

// Skew measurement: 16-bit offsets, 8-bit tolerances, a 5-level reduction over 32 leaves
localparam integer FSG_OFF_W = 16;
localparam [FSG_OFF_W-1:0] FSG_OFF_NONE_MIN = 16'hFFFF;
localparam [FSG_OFF_W-1:0] FSG_OFF_NONE_MAX = 16'h0000;
localparam [FSG_OFF_W-1:0] FSG_EXPECT_RESET = 16'd6;
localparam integer FSG_TOL_W = 8;
localparam integer FSG_BYTE_W = 8;
localparam integer FSG_NUM_W = 6;
localparam integer FSG_TREE_LEVELS = 5;
localparam integer FSG_COMMIT_LATENCY = 8;

// Register offsets beyond the common layout
localparam [11:0] FSG_REG_FRAME_LEN = 12'h010;
localparam [11:0] FSG_REG_TAPS = 12'h014;
localparam [11:0] FSG_REG_TEST = 12'h018;
localparam [11:0] FSG_REG_LAUNCH = 12'h01C;
localparam [11:0] FSG_REG_EXPECT = 12'h020;
localparam [11:0] FSG_REG_TOL = 12'h024;
localparam [11:0] FSG_REG_FRAME_COUNT = 12'h028;
localparam [11:0] FSG_REG_MEAS_COUNT = 12'h02C;
localparam [11:0] FSG_REG_EDGE_COUNT = 12'h030;
localparam [11:0] FSG_REG_RES_FRAME = 12'h034;
localparam [11:0] FSG_REG_RES_SPAN = 12'h038;
localparam [11:0] FSG_REG_RES_SKEW = 12'h03C;
localparam [11:0] FSG_REG_RES_ARRIVED = 12'h040;
localparam [11:0] FSG_REG_RES_EDGE = 12'h044;
localparam [11:0] FSG_REG_LINK_SKEW_ERR = 12'h048;
localparam [11:0] FSG_REG_LINK_EXPECT_ERR = 12'h04C;
// Link k's block at FSG_REG_LINK_BASE + FSG_REG_LINK_STRIDE * k, three words each
localparam [11:0] FSG_REG_LINK_BASE = 12'h100;
localparam integer FSG_REG_LINK_STRIDE = 16;
localparam [1:0] FSG_LINK_WORD_LAST = 2'd0;
localparam [1:0] FSG_LINK_WORD_MINMAX = 2'd1;
localparam [1:0] FSG_LINK_WORD_COUNT = 2'd2;

// Identifier: block code, version 1.0
localparam [7:0] FSG_VERSION_MAJOR = 8'd1;
localparam [7:0] FSG_VERSION_MINOR = 8'd0;

// CTRL fields
localparam integer FSG_CTRL_ENABLE = 0;
localparam integer FSG_CTRL_SINGLE = 1;
localparam integer FSG_CTRL_CLEAR = 2;
localparam integer FSG_CTRL_HOLD_EN = 4;
localparam integer FSG_CTRL_CUT_EN = 5;
localparam integer FSG_CTRL_BUSY = 8;

// STATUS and IRQ_EN bits
localparam integer FSG_ST_W = 7;
localparam integer FSG_ST_FRAME_DONE = 0;
localparam integer FSG_ST_SKEW = 1;
localparam integer FSG_ST_EXPECT = 2;
localparam integer FSG_ST_EDGE = 3;
localparam integer FSG_ST_LEN_ERR = 4;
localparam integer FSG_ST_SINGLE_ERR = 5;
localparam integer FSG_ST_CUT_ERR = 6;

// Field positions of the multi-field registers
localparam integer FSG_TEST_HOLD_LSB = 0;
localparam integer FSG_TEST_CUTN_LSB = 8;
localparam integer FSG_LAUNCH_LAUNCH_LSB = 0;
localparam integer FSG_LAUNCH_EFSD_LSB = 8;
localparam integer FSG_TOL_SKEW_LSB = 0;
localparam integer FSG_TOL_EXPECT_LSB = 8;
localparam integer FSG_SPAN_LATEST_LSB = 16;
localparam integer FSG_RSKEW_ARRIVED_LSB = 16;
localparam integer FSG_RSKEW_EDGE_LSB = 24;
localparam integer FSG_LAST_BYTE_LSB = 16;
localparam integer FSG_LAST_ARRIVED_BIT = 24;
localparam integer FSG_MINMAX_MAX_LSB = 16;
// verilator lint_on UNUSEDPARAM
