// Register layout common to every companion block's APB3 slave, included in the module body.
// Each block's register file uses the common words and adds its own from UCS_APB_BLOCK_BASE.
// verilator lint_off UNUSEDPARAM
localparam integer UCS_APB_ADDR_W = 12;
localparam integer UCS_APB_DATA_W = 32;
localparam [UCS_APB_ADDR_W-1:0] UCS_APB_ID = 12'h000;
localparam [UCS_APB_ADDR_W-1:0] UCS_APB_CTRL = 12'h004;
localparam [UCS_APB_ADDR_W-1:0] UCS_APB_STATUS = 12'h008;
localparam [UCS_APB_ADDR_W-1:0] UCS_APB_IRQ_EN = 12'h00C;
localparam [UCS_APB_ADDR_W-1:0] UCS_APB_BLOCK_BASE = 12'h010;
// Identifier word: block code in 31:16, major version in 15:8, minor version in 7:0.
localparam [15:0] UCS_APB_BLOCK_IPC = 16'h1C01;
localparam [15:0] UCS_APB_BLOCK_OPC = 16'h1C02;
localparam [15:0] UCS_APB_BLOCK_FSGEN = 16'h1C03;
localparam [15:0] UCS_APB_BLOCK_TGEN = 16'h1C04;
localparam [15:0] UCS_APB_BLOCK_TCHK = 16'h1C05;
localparam [15:0] UCS_APB_BLOCK_TRACE = 16'h1C06;
localparam [31:0] UCS_APB_COUNTER_MAX = 32'hFFFF_FFFF;
// verilator lint_on UNUSEDPARAM
