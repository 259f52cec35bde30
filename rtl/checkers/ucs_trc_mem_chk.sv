// Bound checker of the trace top: each one-port memory has one source per cycle, and the
// drive outputs and irq are always known.
module ucs_trc_mem_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        cap_wr_vld_q,
    input logic        apb_cap_mem_en,
    input logic        rpl_rd_en,
    input logic        apb_rpl_mem_en,
    input logic        drv_valid,
    input logic [31:0] drv_data_in,
    input logic        drv_frame_start,
    input logic        drv_route_swap,
    input logic [ 3:0] drv_ack_from_output,
    input logic        irq
);

  // History checks pause after a reset pulse that no edge sampled.
  logic trc_mem_chk_history_ok;
  ucs_chk_pulse_guard u_mem_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(trc_mem_chk_history_ok)
  );

  default clocking trc_mem_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !trc_mem_chk_history_ok);
  // verilator lint_on SYNCASYNCNET
  a_capture_port_one_source :
  assert property (!(cap_wr_vld_q && apb_cap_mem_en))
  else $error("trace: capture RAM driven by the engine and the APB in one cycle");

  a_replay_port_one_source :
  assert property (!(rpl_rd_en && apb_rpl_mem_en))
  else $error("trace: replay RAM driven by the engine and the APB in one cycle");

  a_outputs_known :
  assert property (!$isunknown(
      {drv_valid, drv_data_in, drv_frame_start, drv_route_swap, drv_ack_from_output, irq}
  ))
  else $error("trace: unknown drive output or irq");
endmodule
