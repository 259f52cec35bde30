// Shared constants of the switching element, included inside each module body.
// Bit positions follow the routing-byte layout of the specification (assumption A1).
// Each unit uses a subset of these shared constants, so unused ones are expected here.
// verilator lint_off UNUSEDPARAM

// Link geometry
localparam integer UCS_PORTS = 4;
localparam integer UCS_PORT_W = 2;
localparam integer UCS_BYTE_W = 8;
localparam integer UCS_BUS_W = UCS_PORTS * UCS_BYTE_W;
localparam integer UCS_GRANT_W = UCS_PORTS * UCS_PORTS;
localparam [UCS_BYTE_W-1:0] UCS_IDLE_BYTE = 8'h00;

// Routing byte: active bit in the byte, priority and route inside the selected nibble
localparam integer UCS_ACTIVE_BIT = 0;
localparam integer UCS_NIBBLE_W = 4;
localparam integer UCS_NIB_PRIO_BIT = 1;
localparam integer UCS_NIB_ROUTE_LSB = 2;
localparam integer UCS_NIB_ROUTE_MSB = 3;
localparam [UCS_PORT_W-1:0] UCS_SWAP_MASK = 2'b10;

// Frame FSM state codes; the fourth code is illegal and decays to idle
localparam integer UCS_TIM_STATE_W = 2;
localparam [UCS_TIM_STATE_W-1:0] UCS_TIM_IDLE = 2'd0;
localparam [UCS_TIM_STATE_W-1:0] UCS_TIM_WAIT = 2'd1;
localparam [UCS_TIM_STATE_W-1:0] UCS_TIM_DECIDED = 2'd2;

// Cycles since ta (cycle numbering of the specification's pipeline table)
localparam integer UCS_SINCE_TA_W = 2;
localparam [UCS_SINCE_TA_W-1:0] UCS_SINCE_TA_MAX = 2'd3;
localparam [UCS_SINCE_TA_W-1:0] UCS_COMMIT_CYCLE = 2'd2;
localparam [UCS_SINCE_TA_W-1:0] UCS_WINDOW_OPEN_STRIP = 2'd3;
localparam [UCS_SINCE_TA_W-1:0] UCS_WINDOW_OPEN_FORWARD = 2'd1;

// Round-robin pointer reset: last winner is input 3, so input 0 goes first
localparam [UCS_PORT_W-1:0] UCS_ARB_LAST_RESET = 2'd3;

// Variant parameters
localparam integer UCS_FS_DELAY_ORIGINAL = 0;
localparam integer UCS_FS_DELAY_FRONT = 5;
localparam integer UCS_FS_DELAY_BACK = 8;
localparam integer UCS_NIBBLE_FIRST = 0;
localparam integer UCS_NIBBLE_SECOND = 1;
localparam integer UCS_STRIP_ROUTE_DEFAULT = 1;
localparam integer UCS_ROUTE_SWAP_EN_DEFAULT = 0;
// verilator lint_on UNUSEDPARAM
