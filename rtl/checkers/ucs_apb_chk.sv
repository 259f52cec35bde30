// AMBA APB3 protocol checker, bound to the slave port of every companion block: the
// master's phase sequence and stability (driven by the bench) and the slave's responses. A
// reset pulse between two edges ends a transfer unseen by the clock, so a check that looks
// back across such a pulse is not judged.
// Shared by several checker lists, so one simulation may read this file more than once.
`ifndef UCS_APB_CHK_SV
`define UCS_APB_CHK_SV
module ucs_apb_chk #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32
) (
    input logic              pclk,
    input logic              presetn,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [DATA_W-1:0] pwdata,
    input logic [DATA_W-1:0] prdata,
    input logic              pready,
    input logic              pslverr
);
  wire apb_access = psel && penable;
  wire apb_done = apb_access && pready;
  wire [ADDR_W+DATA_W+1:0] apb_controls = {penable, pwrite, paddr, pwdata};

  // The longest history of a check is one edge (|=> and $stable).
  localparam int ApbHistoryDepth = 1;
  logic apb_chk_history_ok;
  ucs_chk_pulse_guard #(
      .HISTORY_DEPTH(ApbHistoryDepth)
  ) u_apb_pulse_guard (
      .clk           (pclk),
      .rst_n         (presetn),
      .chk_history_ok(apb_chk_history_ok)
  );
  wire apb_history_lost = !apb_chk_history_ok;

  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET

  // Master side: a transfer is a setup cycle, then access cycles until PREADY.
  a_enable_needs_sel :
  assert property (@(posedge pclk) disable iff (!presetn) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn)
      (psel && !penable) |=> apb_access || apb_history_lost);
  a_wait_holds_access :
  assert property (@(posedge pclk) disable iff (!presetn)
      (apb_access && !pready) |=> apb_access || apb_history_lost);
  a_wait_holds_controls :
  assert property (@(posedge pclk) disable iff (!presetn) (apb_access && !pready) |=> $stable(
      apb_controls
  ) || apb_history_lost);
  a_done_ends_enable :
  assert property (@(posedge pclk) disable iff (!presetn)
      apb_done |=> !penable || apb_history_lost);
  a_controls_known :
  assert property (@(posedge pclk) disable iff (!presetn) psel |-> !$isunknown(apb_controls));

  // Slave side: defined responses in the completing cycle, no error outside one.
  a_ready_known :
  assert property (@(posedge pclk) disable iff (!presetn) apb_access |-> !$isunknown(pready));
  a_response_known :
  assert property (@(posedge pclk) disable iff (!presetn) apb_done |-> !$isunknown(pslverr));
  wire apb_read_ok = apb_done && !pwrite && !pslverr;
  a_read_data_known :
  assert property (@(posedge pclk) disable iff (!presetn) apb_read_ok |-> !$isunknown(prdata));

  c_wait_state :
  cover property (@(posedge pclk) disable iff (!presetn) apb_access && !pready);
  c_error_response :
  cover property (@(posedge pclk) disable iff (!presetn) apb_done && pslverr);
  c_read :
  cover property (@(posedge pclk) disable iff (!presetn) apb_done && !pwrite);
  c_write :
  cover property (@(posedge pclk) disable iff (!presetn) apb_done && pwrite);
  // verilator lint_on SYNCASYNCNET
endmodule
`endif
