// Bound checker of the trace replay engine: the read-ahead FIFO never over- or underflows and
// its occupancy accounts for the read in flight, the stream has no gap once it has begun, and
// the drive outputs are quiet whenever no vector is driven.
module ucs_trc_rpl_chk #(
    parameter int RPL_AW = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rpl_run_q,
    input logic              rpl_valid_q,
    input logic [      37:0] rpl_drv_q,
    input logic              rpl_rd_en,
    input logic              rpl_rd_pend_q,
    input logic              rpl_pop,
    input logic              rpl_stop_s1,
    input logic              rpl_end,
    input logic              rpl_fetch_done_q,
    input logic [       2:0] rpl_occ_q,
    input logic [       2:0] rpl_fifo_cnt_q,
    input logic [RPL_AW-1:0] rpl_rd_ptr_q,
    input logic [RPL_AW-1:0] rpl_last_q
);
  `include "ucs_trace_defs.vh"

  // History checks pause after a reset pulse that no edge sampled.
  logic trc_rpl_chk_history_ok;
  ucs_chk_pulse_guard u_rpl_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(trc_rpl_chk_history_ok)
  );

  default clocking trc_rpl_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !trc_rpl_chk_history_ok);
  // verilator lint_on SYNCASYNCNET

  a_fifo_bound :
  assert property (rpl_fifo_cnt_q <= UCS_TRC_FIFO_FULL && rpl_occ_q <= UCS_TRC_FIFO_FULL)
  else $error("replay: FIFO occupancy beyond its depth");

  a_fifo_no_overflow :
  assert property ((rpl_rd_pend_q && !rpl_pop) |-> rpl_fifo_cnt_q < UCS_TRC_FIFO_FULL)
  else $error("replay: FIFO write into a full FIFO");

  a_fifo_no_underflow :
  assert property (rpl_pop |-> rpl_fifo_cnt_q != 0)
  else $error("replay: pop of an empty FIFO");

  a_occupancy :
  assert property (rpl_run_q |-> rpl_occ_q == rpl_fifo_cnt_q + {2'd0, rpl_rd_pend_q})
  else $error("replay: occupancy is not FIFO count plus the read in flight");

  // The read-ahead argument: once the first vector is out, every clock drives one.
  a_no_gap :
  assert property ((rpl_run_q && rpl_valid_q && !rpl_stop_s1 && !rpl_end) |=> rpl_valid_q)
  else $error("replay: gap in the replay stream");

  a_quiet_drive :
  assert property (!rpl_valid_q |-> rpl_drv_q == '0)
  else $error("replay: drive outputs not quiet without a vector");

  a_idle_no_vector :
  assert property (!rpl_run_q |-> !rpl_valid_q && !rpl_rd_en)
  else $error("replay: vector or RAM read while idle");

  a_read_in_range :
  assert property (rpl_rd_en |-> rpl_rd_ptr_q <= rpl_last_q)
  else $error("replay: read beyond RPL_LEN");

  a_no_read_after_fetch :
  assert property (rpl_fetch_done_q |-> !rpl_rd_en)
  else $error("replay: read after the last entry was fetched");

  c_fifo_full :
  cover property (rpl_fifo_cnt_q == UCS_TRC_FIFO_FULL);
  c_pop_every_clock :
  cover property (rpl_pop ##1 rpl_pop ##1 rpl_pop ##1 rpl_pop);
  c_loop_wrap :
  cover property (rpl_rd_en && rpl_rd_ptr_q == rpl_last_q && !rpl_fetch_done_q ##1 rpl_rd_en);
endmodule
