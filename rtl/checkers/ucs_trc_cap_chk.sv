// Bound checker of the trace capture engine: one vector taken every clock while it runs, the
// kept window of the circular buffer, the pre-trigger bound, the saturating repeat count, and
// entries leaving the coder only while the engine runs.
module ucs_trc_cap_chk #(
    parameter int CAP_AW   = 10,
    parameter int REPEAT_W = 22
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] cap_state_q,
    input logic                cap_vld_s2,
    input logic                cap_active,
    input logic                cap_armed,
    input logic                cap_post,
    input logic                cap_take_s2,
    input logic                cap_new_run_s2,
    input logic                cap_emit_s2,
    input logic                cap_end_s2,
    input logic                cap_full_end_s2,
    input logic                cap_first_q,
    input logic [REPEAT_W-1:0] cap_run_rep_q,
    input logic [  CAP_AW-1:0] cap_wr_ptr_q,
    input logic [  CAP_AW-1:0] cap_start_ptr_q,
    input logic [    CAP_AW:0] cap_count_q,
    input logic [  CAP_AW-1:0] cfg_cap_pre,
    input logic                cap_wr_vld_q
);
  `include "ucs_trace_defs.vh"

  // History checks pause after a reset pulse that no edge sampled.
  logic trc_cap_chk_history_ok;
  ucs_chk_pulse_guard u_cap_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(trc_cap_chk_history_ok)
  );

  default clocking trc_cap_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !trc_cap_chk_history_ok);
  // verilator lint_on SYNCASYNCNET

  localparam int CAP_DEPTH = 1 << CAP_AW;

  a_state_legal :
  assert property (cap_state_q != 2'd3)
  else $error("capture: illegal state");

  // One vector per clock: from the second cycle of a run on, S2 always holds a vector.
  a_vector_every_clock :
  assert property ((cap_active && $past(cap_active)) |-> cap_vld_s2)
  else $error("capture: a clock without a vector while running");

  a_window :
  assert property (cap_wr_ptr_q == cap_start_ptr_q + cap_count_q[CAP_AW-1:0])
  else $error("capture: start pointer plus count is not the write pointer");

  a_count_bound :
  assert property (int'(cap_count_q) <= CAP_DEPTH)
  else $error("capture: more entries kept than the memory holds");

  a_pre_bound :
  assert property (cap_armed |-> cap_count_q <= {1'b0, cfg_cap_pre})
  else $error("capture: more pre-trigger entries kept than CAP_PRE");

  a_repeat_saturates :
  assert property ((cap_take_s2 && !cap_new_run_s2) |-> !(&cap_run_rep_q))
  else $error("capture: repeat count would wrap");

  a_emit_while_running :
  assert property (cap_emit_s2 |-> cap_active)
  else $error("capture: entry emitted while idle");

  a_first_has_no_entry :
  assert property (cap_first_q |-> !cap_emit_s2)
  else $error("capture: entry emitted before any vector");

  a_full_after_trigger :
  assert property (cap_full_end_s2 |-> cap_post && int'(cap_count_q) == CAP_DEPTH - 1)
  else $error("capture: full end outside the post-trigger part or below the depth");

  a_end_goes_idle :
  assert property (cap_end_s2 |=> cap_state_q == 2'd0)
  else $error("capture: still running after its end");

  a_write_follows_emit :
  assert property (cap_wr_vld_q == $past(cap_emit_s2))
  else $error("capture: RAM write without an emitted entry");

  c_full :
  cover property (cap_full_end_s2);
  c_saturated :
  cover property (cap_take_s2 && (&cap_run_rep_q));
  c_window_slides :
  cover property (cap_armed && cap_emit_s2 &&
      cap_count_q == {1'b0, cfg_cap_pre} && cap_count_q != 0);
endmodule
