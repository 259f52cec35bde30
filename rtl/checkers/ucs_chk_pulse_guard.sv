// Reset-pulse guard of the unit checkers. A reset pulse that falls and rises between two clock
// edges resets the unit although no edge samples rst_n low, so checker history taken before it
// no longer describes the unit: history checks pause from that edge for HISTORY_DEPTH edges.
// Shared by several checker lists, so one simulation may read this file more than once.
`ifndef UCS_CHK_PULSE_GUARD_SV
`define UCS_CHK_PULSE_GUARD_SV
module ucs_chk_pulse_guard #(
    parameter int HISTORY_DEPTH = 3
) (
    input  logic clk,
    input  logic rst_n,
    output logic chk_history_ok
);
  logic guard_no_reset_since_edge_q;  // low from a fall of rst_n to the next edge
  logic guard_rst_n_q1;  // rst_n as the last edge sampled it
  logic guard_pulse;
  int   guard_edges_left_q;

  initial begin
    guard_no_reset_since_edge_q = 1'b1;
    guard_rst_n_q1 = 1'b1;
    guard_edges_left_q = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) guard_no_reset_since_edge_q <= 1'b0;
    else guard_no_reset_since_edge_q <= 1'b1;
  end

  // A reset since the last edge that neither that edge nor this one sampled.
  assign guard_pulse = !guard_no_reset_since_edge_q && guard_rst_n_q1 && rst_n;

  // The guard samples the asynchronous reset at the clock to tell a pulse between edges.
  // verilator lint_off SYNCASYNCNET
  always @(posedge clk) begin
    guard_rst_n_q1 <= rst_n;
    if (guard_pulse) guard_edges_left_q <= HISTORY_DEPTH - 1;
    else if (guard_edges_left_q != 0) guard_edges_left_q <= guard_edges_left_q - 1;
  end
  // verilator lint_on SYNCASYNCNET

  assign chk_history_ok = !guard_pulse && (guard_edges_left_q == 0);
endmodule
`endif
