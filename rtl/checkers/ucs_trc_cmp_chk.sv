// Bound checker of the trace comparator: counters move only up by one or to zero on a clear,
// a mismatch is always a compared vector, and the record loads only on a mismatch.
module ucs_trc_cmp_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rpl_busy,
    input logic        cmp_check_s2,
    input logic        cmp_mism_s2,
    input logic        cmp_record,
    input logic        apb_clr_vectors,
    input logic        apb_clr_mismatches,
    input logic [31:0] cmp_vectors_q,
    input logic [31:0] cmp_mismatches_q,
    input logic [31:0] cmp_first_idx_q
);

  // History checks pause after a reset pulse that no edge sampled.
  logic trc_cmp_chk_history_ok;
  ucs_chk_pulse_guard u_cmp_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(trc_cmp_chk_history_ok)
  );

  default clocking trc_cmp_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !trc_cmp_chk_history_ok);
  // verilator lint_on SYNCASYNCNET
  // A vector is counted only inside its run's busy window, never after it.
  a_count_in_run :
  assert property (cmp_check_s2 |-> rpl_busy)
  else $error("compare: vector counted while the replay is not busy");

  a_mismatch_is_compared :
  assert property (cmp_mism_s2 |-> cmp_check_s2)
  else $error("compare: mismatch on a vector not compared");

  a_record_on_mismatch :
  assert property (cmp_record |-> cmp_mism_s2)
  else $error("compare: record without a mismatch");

  a_vectors_step :
  assert property (!$past(
      apb_clr_vectors
  ) |-> (cmp_vectors_q == $past(
      cmp_vectors_q
  ) || cmp_vectors_q == $past(
      cmp_vectors_q
  ) + 32'd1))
  else $error("compare: vector count jumped");

  a_mismatches_step :
  assert property (!$past(
      apb_clr_mismatches
  ) |-> (cmp_mismatches_q == $past(
      cmp_mismatches_q
  ) || cmp_mismatches_q == $past(
      cmp_mismatches_q
  ) + 32'd1))
  else $error("compare: mismatch count jumped");

  a_record_stable :
  assert property (!$past(cmp_record) |-> $stable(cmp_first_idx_q))
  else $error("compare: first mismatch record changed without a mismatch");

  c_mismatch :
  cover property (cmp_mism_s2);
  c_record_rearmed :
  cover property (cmp_record && cmp_first_idx_q != 0);
endmodule
