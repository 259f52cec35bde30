// Bench-side APB3 master for the companion blocks' register files: one transfer at a time,
// driven at the falling edge and sampled at the rising edge of pclk. A slave that holds
// PREADY low past wait_limit cycles, or answers with an unknown PREADY, stops the run.
interface ucs_apb_if (
    input logic pclk
);
  logic               psel = 1'b0;
  logic               penable = 1'b0;
  logic               pwrite = 1'b0;
  logic        [11:0] paddr = 12'h000;
  logic        [31:0] pwdata = 32'h0;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;

  int unsigned        wait_limit = 100000;
  int unsigned        last_wait_cycles = 0;
  int unsigned        transfers = 0;

  task automatic transfer(input bit is_write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err);
    int unsigned waited = 0;
    @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = addr;
    pwdata  = wdata;
    @(negedge pclk);
    penable = 1'b1;
    forever begin
      @(posedge pclk);
      if (pready === 1'b1) break;
      if (pready !== 1'b0) $fatal(1, "APB: PREADY unknown in the access phase at 0x%03h", addr);
      waited++;
      if (waited > wait_limit)
        $fatal(1, "APB: PREADY low for more than %0d cycles at 0x%03h", wait_limit, addr);
    end
    rdata = prdata;
    err = pslverr;
    last_wait_cycles = waited;
    transfers++;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] wdata, output logic err);
    logic [31:0] unused_rdata;
    transfer(1'b1, addr, wdata, unused_rdata, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata, output logic err);
    transfer(1'b0, addr, 32'h0, rdata, err);
  endtask
endinterface
