// Bound checker of the frame timer: position inside the frame, the length minimum, start,
// back-to-back and stop transitions, settings stable inside a frame, the measurement
// strobes three cycles behind the timer, and the saturating frame counter.
module ucs_fsg_timer_chk #(
    parameter int NUM_OUTPUTS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     reg_enable_q,
    input logic                     tsq_single_start,
    input logic                     reg_frame_count_clr,
    input logic                     tmr_busy_q,
    input logic [             15:0] tmr_pos_q,
    input logic [             15:0] tmr_len_m1_q,
    input logic [4*NUM_OUTPUTS-1:0] tmr_taps_q,
    input logic                     tmr_hold_en_q,
    input logic [              7:0] tmr_hold_len_q,
    input logic                     tmr_cut_en_q,
    input logic [             10:0] tmr_cut_pos_q,
    input logic                     tmr_meas_fs_q,
    input logic                     tmr_meas_win_q,
    input logic                     tmr_meas_end_q,
    input logic [             15:0] tmr_meas_pos_q,
    input logic [             31:0] tmr_frame_count_q
);
  `include "ucs_fsgen_defs.vh"

  logic tmr_chk_fs;
  logic tmr_chk_last;
  // Edges since reset, saturating, cleared asynchronously also by a pulse between edges:
  // the edge after a reset checks nothing that spans it, and the pipeline comparisons look
  // four edges back, so they wait until that history is all from after the reset.
  logic [2:0] tmr_chk_age_q;
  logic tmr_chk_settled;
  logic [4*NUM_OUTPUTS+FSG_LEN_W+FSG_HOLD_W+FSG_CUT_W+1:0] tmr_chk_settings;

  assign tmr_chk_fs = tmr_busy_q && (tmr_pos_q == '0);
  assign tmr_chk_last = tmr_busy_q && (tmr_pos_q == tmr_len_m1_q);
  assign tmr_chk_settings = {
    tmr_len_m1_q, tmr_taps_q, tmr_hold_en_q, tmr_hold_len_q, tmr_cut_en_q, tmr_cut_pos_q
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tmr_chk_age_q <= '0;
    else if (tmr_chk_age_q != 3'd7) tmr_chk_age_q <= tmr_chk_age_q + 3'd1;
  end
  assign tmr_chk_settled = (tmr_chk_age_q >= 3'd4);

  default clocking tmr_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || tmr_chk_age_q == '0);
  // verilator lint_on SYNCASYNCNET

  a_tmr_pos_inside :
  assert property (tmr_busy_q |-> tmr_pos_q <= tmr_len_m1_q)
  else $error("frame position %0d beyond the frame's last position %0d", tmr_pos_q, tmr_len_m1_q);

  a_tmr_len_minimum :
  assert property (tmr_busy_q |-> tmr_len_m1_q >= FSG_LEN_MIN - 1)
  else $error("frame of %0d cycles, below the minimum", tmr_len_m1_q + 1);

  a_tmr_idle_pos :
  assert property (!tmr_busy_q |-> tmr_pos_q == '0)
  else $error("idle timer holds position %0d", tmr_pos_q);

  a_tmr_step :
  assert property (tmr_busy_q && !tmr_chk_last |=> tmr_busy_q && tmr_pos_q == $past(
      tmr_pos_q
  ) + 16'd1)
  else $error("frame position did not advance by one inside a frame");

  a_tmr_back_to_back :
  assert property (tmr_chk_last && reg_enable_q |=> tmr_chk_fs)
  else $error("enabled timer did not start the next frame back to back");

  a_tmr_stop_at_end :
  assert property (tmr_chk_last && !reg_enable_q |=> !tmr_busy_q)
  else $error("disabled timer started another frame");

  a_tmr_start_from_idle :
  assert property (!tmr_busy_q && (reg_enable_q || tsq_single_start) |=> tmr_chk_fs)
  else $error("idle timer did not start a requested frame");

  a_tmr_stay_idle :
  assert property (!tmr_busy_q && !reg_enable_q && !tsq_single_start |=> !tmr_busy_q)
  else $error("idle timer started a frame without a request");

  a_tmr_settings_stable :
  assert property (tmr_busy_q && !tmr_chk_last |=> $stable(tmr_chk_settings))
  else $error("frame settings changed inside a frame");

  // Measurement strobes in pin time: position 0 three cycles late, the end four cycles
  // after the last position, the arrival window and position three cycles late.
  a_tmr_meas_fs :
  assert property (tmr_chk_settled |-> tmr_meas_fs_q == $past(tmr_chk_fs, 3))
  else $error("measurement frame start not three cycles after the timer's position 0");

  a_tmr_meas_end :
  assert property (tmr_chk_settled |-> tmr_meas_end_q == $past(tmr_chk_last, 4))
  else $error("measurement frame end not four cycles after the timer's last position");

  a_tmr_meas_win :
  assert property (tmr_chk_settled |-> tmr_meas_win_q == $past(tmr_busy_q && tmr_pos_q != '0, 3))
  else $error("arrival window differs from the timer's positions 1 .. L-1, three cycles late");

  a_tmr_meas_pos :
  assert property (tmr_chk_settled && tmr_meas_win_q |-> tmr_meas_pos_q == $past(tmr_pos_q, 3))
  else
    $error(
        "measurement position %0d differs from the timer's position three cycles ago",
        tmr_meas_pos_q
    );

  a_tmr_count_step :
  assert property (##1 !$past(
      reg_frame_count_clr
  ) |-> tmr_frame_count_q == $past(
      tmr_frame_count_q
  ) + (($past(
      tmr_meas_fs_q
  ) && $past(
      tmr_frame_count_q
  ) != FSG_CNT_MAX) ? 32'd1 : 32'd0))
  else $error("frame counter did not step by the frame starts, saturating");

  a_tmr_count_clear :
  assert property (##1 $past(
      reg_frame_count_clr
  ) |-> tmr_frame_count_q == ($past(
      tmr_meas_fs_q
  ) ? 32'd1 : 32'd0))
  else $error("frame counter after a clear is %0d", tmr_frame_count_q);

  c_tmr_back_to_back :
  cover property (tmr_chk_last && reg_enable_q);
  c_tmr_stop :
  cover property (tmr_chk_last && !reg_enable_q);
  c_tmr_single :
  cover property (!tmr_busy_q && tsq_single_start && !reg_enable_q);
  c_tmr_count_clear_at_fs :
  cover property (reg_frame_count_clr && tmr_meas_fs_q);
endmodule
