// APB writes ended by a reset pulse between two clock edges, for the block benches of the
// traffic generator and traffic checker. Included in the bench module, which declares clk,
// HalfPeriod, rst_n, apb, apb_handle, pulses_made, fail, hit and check_reset_pins, and samples
// rst_n, psel and penable into in_rst_n, in_psel and in_penable at each rising edge, and the
// edge's time into last_edge_at.

// A reset pulse that falls and rises between two edges ends an APB write after its setup
// edge s, or after its first access edge s + 1 (pready 0 there, the first of two wait
// states). The master is reset with the block, PRESETn being the bus reset: psel and penable
// fall with rst_n, so the next edge samples an idle bus. With the benches' 2 ns period the
// pulse falls 110 to 400 ps after the edge and rises by 500 ps after it, before the falling
// edge at which the bench drives its inputs.
localparam realtime PulseFallFirst = 110ps, PulseFallLast = 400ps, PulseRiseLast = 500ps;

// A random value of the register's bits other than its reset value.
function automatic logic [31:0] other_than(logic [31:0] bits, logic [31:0] reset_value);
  logic [31:0] value;
  do value = $urandom() & bits; while (value == reset_value);
  return value;
endfunction

// An APB write to addr ended by a reset pulse after its setup edge or its first access edge.
// The run fails if the pulse did not land inside that clock period. The drawn delays are
// counted out in steps of 1 ps: a delay whose value Verilator cannot bound away from zero
// makes it schedule the design's flops apart and grows the build by a sixth.
task automatic pulse_in_transfer(bit in_access, logic [11:0] addr, logic [31:0] data);
  // in whole picoseconds after the edge, the fall at least 1 ps before the rise
  int fall_ps = int'($urandom_range(int'(PulseFallLast / 1ps), int'(PulseFallFirst / 1ps)));
  int rise_ps = int'($urandom_range(int'(PulseRiseLast / 1ps), fall_ps + 1));
  realtime setup_at, edge_at, fell_at, rose_at;
  @(negedge clk);
  setup_at = $realtime;
  apb_handle.psel = 1'b1;
  apb_handle.penable = 1'b0;
  apb_handle.pwrite = 1'b1;
  apb_handle.paddr = addr;
  apb_handle.pwdata = data;
  if (in_access) begin
    @(negedge clk);
    apb_handle.penable = 1'b1;
    // what the first access edge samples
    if (apb.pready !== 1'b0) fail("reset pulse not placed: pready high at the first access edge");
  end
  // the edge that the pulse follows comes half a period after this falling edge
  #(HalfPeriod);
  repeat (fall_ps) #1ps;
  // the edge before the pulse: the setup edge, or the first access edge one period later
  edge_at = last_edge_at;
  if (edge_at - setup_at != (in_access ? 3 : 1) * HalfPeriod || !in_rst_n || !in_psel ||
      in_penable != in_access)
    fail($sformatf(
         "reset pulse not placed: setup driven at %0t, the edge before the pulse at %0t sampled rst_n %b psel %b penable %b",
         setup_at,
         edge_at,
         in_rst_n,
         in_psel,
         in_penable
         ));
  rst_n = 1'b0;
  pulses_made++;
  apb_handle.psel = 1'b0;
  apb_handle.penable = 1'b0;
  fell_at = $realtime;
  repeat (rise_ps - fall_ps) #1ps;
  check_reset_pins();
  rst_n   = 1'b1;
  rose_at = $realtime;
  // after the edge that follows the pulse
  repeat (2) @(negedge clk);
  if (fell_at - edge_at < PulseFallFirst || fell_at - edge_at > PulseFallLast ||
      rose_at - edge_at > PulseRiseLast || last_edge_at - edge_at != 2 * HalfPeriod ||
      !in_rst_n || in_psel || in_penable)
    fail($sformatf(
         "reset pulse not placed: edge at %0t, rst_n low from %0t to %0t, next edge at %0t with rst_n %b psel %b penable %b",
         edge_at,
         fell_at,
         rose_at,
         last_edge_at,
         in_rst_n,
         in_psel,
         in_penable
         ));
  hit(in_access ? "pulse_after_access_edge" : "pulse_after_setup_edge");
endtask
