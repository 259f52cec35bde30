// One-port RAM wrapper: one clock, read latency 1, no write mask. Behavioural model for
// simulation; with UCS_RAM_MACROS defined (the layout flow) an array over 4,096 bits tiles
// ASAP7 256x32 macros. Read data is defined only in the cycle after a read.
module ucs_lib_ram_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);
`ifdef UCS_RAM_MACROS
  // Arrays up to this size stay flops in the layout too: a macro would cost more area.
  localparam integer MACRO_MIN_BITS = 4096;
  localparam integer USE_MACROS = (WIDTH * DEPTH > MACRO_MIN_BITS) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  if (USE_MACROS != 0) begin : g_macros
    // Macro tiling: columns of 32 bits, rows of 256 words; the row of a read is registered
    // so that the output mux selects the macro that was read one cycle earlier.
    localparam integer MACRO_W = 32;
    localparam integer MACRO_D = 256;
    localparam integer MACRO_AW = 8;
    localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam integer PAD_W = COLS * MACRO_W;
    localparam integer ADDR_PAD_W = (ADDR_W > MACRO_AW) ? ADDR_W : MACRO_AW;

    wire [     PAD_W-1:0] ram_wdata_pad;
    wire [     PAD_W-1:0] ram_rdata_row [0:ROWS-1];
    reg  [ADDR_PAD_W-1:0] ram_addr_pad;
    wire [     ROW_W-1:0] ram_row_sel;
    reg  [     ROW_W-1:0] ram_row_q;
    genvar row;
    genvar col;

    assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};

    // An array shallower than one macro uses the macro's low words.
    always @(*) begin
      ram_addr_pad             = {ADDR_PAD_W{1'b0}};
      ram_addr_pad[ADDR_W-1:0] = ram_addr;
    end

    if (ROWS > 1) begin : g_rows
      assign ram_row_sel = ram_addr_pad[ADDR_PAD_W-1:MACRO_AW];
    end else begin : g_one_row
      assign ram_row_sel = 1'b0;
    end

    // Data-path select register; it only steers which macro's output is seen.
    always @(posedge clk) begin
      if (ram_en) begin
        ram_row_q <= ram_row_sel;
      end
    end

    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ram_en && (ram_row_sel == row)),
            .we_in  (ram_we),
            .addr_in(ram_addr_pad[MACRO_AW-1:0]),
            .wd_in  (ram_wdata_pad[col*MACRO_W+:MACRO_W]),
            .rd_out (ram_rdata_row[row][col*MACRO_W+:MACRO_W])
        );
      end
    end
    assign ram_rdata = ram_rdata_row[ram_row_q][WIDTH-1:0];
  end else begin : g_model
    // Storage is pure data and is not reset.
    reg [WIDTH-1:0] ram_mem     [0:DEPTH-1];
    reg [WIDTH-1:0] ram_rdata_q;

    always @(posedge clk) begin
      if (ram_en) begin
        if (ram_we) begin
          ram_mem[ram_addr] <= ram_wdata;
          // Read-during-write is undefined; X (random under --x-assign unique) exposes reliance.
          ram_rdata_q       <= {WIDTH{1'bx}};
        end else begin
          ram_rdata_q <= ram_mem[ram_addr];
        end
      end else begin
        // Read data is defined only in the cycle after a read, as a macro with its enable low.
        ram_rdata_q <= {WIDTH{1'bx}};
      end
    end
    assign ram_rdata = ram_rdata_q;
  end

endmodule
