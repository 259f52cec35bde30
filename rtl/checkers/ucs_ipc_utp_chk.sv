// Bound checker of the input port controller's UTOPIA receive side: the enable count stays
// within a cell, an octet is taken exactly one edge after a low enable and pushed at the next,
// the enable falls only on a cell available at a cell boundary or on a start flag (which starts
// a cell wherever it comes) and rises only at a cell boundary.
module ucs_ipc_utp_chk (
    input logic       line_clk,
    input logic       line_rst_n,
    input logic       utp_en,
    input logic       utp_rx_soc,
    input logic       utp_rx_clav,
    input logic       utp_rx_enb_n,
    input logic       utp_exp_q,
    input logic [5:0] utp_cnt_q,
    input logic       utp_wr_en
);
  // History checks pause after a reset pulse that no edge sampled.
  logic ipc_utp_chk_history_ok;
  ucs_chk_pulse_guard u_utp_pulse_guard (
      .clk           (line_clk),
      .rst_n         (line_rst_n),
      .chk_history_ok(ipc_utp_chk_history_ok)
  );

  // A start flag taken at this edge, and a cell boundary of the enable count
  logic ipc_utp_chk_soc_taken;
  logic ipc_utp_chk_boundary;
  assign ipc_utp_chk_soc_taken = utp_exp_q && utp_rx_soc;
  assign ipc_utp_chk_boundary  = (utp_cnt_q == 6'd0) || (utp_cnt_q == 6'd53);

  default clocking ipc_utp_chk_cb @(posedge line_clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!line_rst_n || !ipc_utp_chk_history_ok);
  // verilator lint_on SYNCASYNCNET

  a_utp_cnt_range :
  assert property (utp_cnt_q <= 6'd53)
  else $error("ipc: UTOPIA enable count %0d beyond a cell", utp_cnt_q);

  a_utp_enable_has_count :
  assert property (!utp_rx_enb_n |-> (utp_cnt_q != 6'd0))
  else $error("ipc: UTOPIA enable low outside a cell");

  a_utp_octet_after_enable :
  assert property (##1 (utp_exp_q == !$past(utp_rx_enb_n)))
  else $error("ipc: octet taken at an edge that no enable announced");

  a_utp_push_after_octet :
  assert property (##1 (utp_wr_en == $past(utp_exp_q)))
  else $error("ipc: FIFO push not one edge after its octet");

  // A start flag restarts the enables whatever utp_rx_clav and the enable bit show.
  a_utp_start_on_clav :
  assert property ($fell(
      utp_rx_enb_n
  ) |-> $past(
      ipc_utp_chk_soc_taken || (ipc_utp_chk_boundary && utp_rx_clav && utp_en)
  ))
  else $error("ipc: transfer started without a cell available or a start flag");

  a_utp_stop_at_boundary :
  assert property ($rose(
      utp_rx_enb_n
  ) |-> $past(
      (utp_cnt_q == 6'd53) && !(utp_exp_q && utp_rx_soc)
  ))
  else $error("ipc: UTOPIA enable raised inside a cell");

  c_utp_back_to_back :
  cover property ((utp_cnt_q == 6'd53) && !utp_rx_enb_n ##1 (utp_cnt_q == 6'd1) && !utp_rx_enb_n);
  c_utp_realign :
  cover property (utp_exp_q && utp_rx_soc && (utp_cnt_q != 6'd53) && (utp_cnt_q != 6'd0));
endmodule
