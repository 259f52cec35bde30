// Bound checker of the frame timing unit: decide and commit strobes, window enables, FSM.
// The expected strobes and enables come from a frame model of the checker's own, fed only
// by the delayed frame start and the stage-1 active bits, never by the unit's state.
module ucs_timing_chk #(
    parameter integer STRIP_ROUTE = 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic       fsd_frame_start_dly,
    input logic [3:0] dsw_active_s1,
    input logic       tim_decide_s1,
    input logic       tim_commit_s1,
    input logic       tim_data_en_q,
    input logic       tim_ack_en_q,
    input logic       tim_frame_start_s1,
    input logic [1:0] tim_state_q,
    input logic [1:0] tim_since_ta_q
);
  `include "ucs_defs.vh"

  // Every value below describes the cycle whose registers the current edge samples.
  logic                      tim_chk_fs_q;  // delayed frame start of that cycle, own copy
  logic                      tim_chk_started_q;  // a frame start has been seen
  logic                      tim_chk_ta_q;  // the current frame has had its ta
  logic [UCS_SINCE_TA_W-1:0] tim_chk_dist_q;  // cycles since ta, saturating
  logic                      tim_chk_tail_q;  // last cycle of a forward window after te
  logic [               1:0] tim_chk_arm_q;  // cycles of model history after a frame start
  logic                      tim_chk_armed;

  logic                      tim_chk_active;
  logic                      tim_chk_exp_decide;
  logic                      tim_chk_exp_commit;
  logic                      tim_chk_exp_strip_win;
  logic                      tim_chk_exp_fwd_win;
  logic                      tim_chk_exp_data_en;
  logic                      tim_chk_exp_ack_en;
  logic                      tim_chk_cut;

  // The model starts unarmed and with no frame start seen in every run, with or without a
  // reset, so that power-up contents of the unit's input flop never arm it.
  initial begin
    tim_chk_arm_q = 2'd0;
    tim_chk_fs_q  = 1'b0;
  end

  assign tim_chk_active = |dsw_active_s1;
  assign tim_chk_exp_decide = tim_chk_started_q & ~tim_chk_fs_q & ~tim_chk_ta_q & tim_chk_active;
  assign tim_chk_exp_commit = tim_chk_ta_q & (tim_chk_dist_q == UCS_COMMIT_CYCLE) & ~tim_chk_fs_q;
  assign tim_chk_exp_strip_win = tim_chk_ta_q & (tim_chk_dist_q >= UCS_WINDOW_OPEN_STRIP);
  assign tim_chk_exp_fwd_win = tim_chk_ta_q | tim_chk_tail_q;
  assign tim_chk_exp_data_en = (STRIP_ROUTE != 0) ? tim_chk_exp_strip_win : tim_chk_exp_fwd_win;
  assign tim_chk_exp_ack_en = tim_chk_exp_strip_win;
  // A frame start one or two cycles after ta cuts the frame in its decision window.
  assign tim_chk_cut = tim_chk_fs_q & tim_chk_ta_q & (tim_chk_dist_q < UCS_WINDOW_OPEN_STRIP);
  assign tim_chk_armed = (tim_chk_arm_q >= 2'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_chk_fs_q      <= 1'b0;
      tim_chk_started_q <= 1'b0;
      tim_chk_ta_q      <= 1'b0;
      tim_chk_dist_q    <= '0;
      tim_chk_tail_q    <= 1'b0;
      tim_chk_arm_q     <= 2'd3;
    end else begin
      tim_chk_fs_q   <= fsd_frame_start_dly;
      tim_chk_tail_q <= tim_chk_fs_q & tim_chk_ta_q;
      if (tim_chk_fs_q) begin
        tim_chk_started_q <= 1'b1;
        tim_chk_ta_q      <= 1'b0;
        tim_chk_dist_q    <= '0;
      end else if (tim_chk_exp_decide) begin
        tim_chk_ta_q   <= 1'b1;
        tim_chk_dist_q <= 2'd1;
      end else if (tim_chk_ta_q && (tim_chk_dist_q != UCS_SINCE_TA_MAX)) begin
        tim_chk_dist_q <= tim_chk_dist_q + 2'd1;
      end
      // Without a reset the model is complete two cycles after its first frame start
      // (the forward tail needs one cycle of history).
      if (tim_chk_arm_q != 2'd0 || tim_chk_fs_q) begin
        tim_chk_arm_q <= (tim_chk_arm_q == 2'd3) ? 2'd3 : tim_chk_arm_q + 2'd1;
      end
    end
  end

  // History checks pause after a reset pulse that no edge sampled.
  logic tim_chk_history_ok;
  ucs_chk_pulse_guard u_tim_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(tim_chk_history_ok)
  );

  default clocking tim_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !tim_chk_armed || !tim_chk_history_ok);
  // verilator lint_on SYNCASYNCNET

  a_tim_state_legal :
  assert property (tim_state_q == UCS_TIM_IDLE || tim_state_q == UCS_TIM_WAIT ||
                   tim_state_q == UCS_TIM_DECIDED)
  else $error("frame FSM in illegal state %0d", tim_state_q);

  a_tim_state_model :
  assert property (tim_state_q ==
                   (!tim_chk_started_q ? UCS_TIM_IDLE :
                    (tim_chk_ta_q ? UCS_TIM_DECIDED : UCS_TIM_WAIT)))
  else $error("frame FSM state %0d differs from the frame model", tim_state_q);

  a_tim_since_ta :
  assert property (tim_chk_ta_q |-> tim_since_ta_q == tim_chk_dist_q)
  else $error("cycles-since-ta counter reads %0d, model %0d", tim_since_ta_q, tim_chk_dist_q);

  a_tim_fs_input_flop :
  assert property (tim_frame_start_s1 == tim_chk_fs_q)
  else $error("frame start input flop does not hold the delayed frame start of one edge ago");

  a_tim_decide_only_at_ta :
  assert property (tim_decide_s1 |-> tim_chk_exp_decide)
  else $error("decide strobe outside cycle ta");

  a_tim_decide_at_every_ta :
  assert property (tim_chk_exp_decide |-> tim_decide_s1)
  else $error("no decide strobe in cycle ta");

  a_tim_commit_only_at_ta2 :
  assert property (tim_commit_s1 |-> tim_chk_exp_commit)
  else $error("commit strobe outside cycle ta+2 of an uncut frame");

  a_tim_commit_at_ta2 :
  assert property (tim_chk_exp_commit |-> tim_commit_s1)
  else $error("no commit strobe in cycle ta+2 of an uncut frame");

  // The same rule from the unit's own strobes: two cycles after decide, no frame start between.
  a_tim_commit_after_decide :
  assert property (tim_decide_s1 ##1 !tim_frame_start_s1 [* 2] |-> tim_commit_s1)
  else $error("decide not followed by commit two cycles later in an uncut frame");

  a_tim_commit_needs_decide :
  assert property (tim_commit_s1 |-> $past(
      tim_decide_s1, 2
  ) && !$past(
      tim_frame_start_s1
  ) && !tim_frame_start_s1)
  else $error("commit without a decide two cycles earlier, or across a frame start");

  a_tim_commit_code :
  assert property (tim_commit_s1 |-> tim_since_ta_q == UCS_COMMIT_CYCLE)
  else $error("commit strobe while the cycles-since-ta counter reads %0d", tim_since_ta_q);

  a_tim_data_en_inside :
  assert property (tim_data_en_q |-> tim_chk_exp_data_en)
  else $error("data window enable outside its frame interval");

  a_tim_data_en_open :
  assert property (tim_chk_exp_data_en |-> tim_data_en_q)
  else $error("data window enable closed inside its frame interval");

  a_tim_data_en_opens_on_time :
  assert property ($rose(
      tim_data_en_q
  ) |-> tim_chk_ta_q &&
      tim_chk_dist_q == ((STRIP_ROUTE != 0) ? UCS_WINDOW_OPEN_STRIP : UCS_WINDOW_OPEN_FORWARD))
  else $error("data window enable opened at the wrong cycle after ta");

  a_tim_ack_en_inside :
  assert property (tim_ack_en_q |-> tim_chk_exp_ack_en)
  else $error("ack window enable outside its frame interval");

  a_tim_ack_en_open :
  assert property (tim_chk_exp_ack_en |-> tim_ack_en_q)
  else $error("ack window enable closed inside its frame interval");

  a_tim_ack_en_opens_on_time :
  assert property ($rose(tim_ack_en_q) |-> tim_chk_ta_q && tim_chk_dist_q == UCS_WINDOW_OPEN_STRIP)
  else $error("ack window enable opened at the wrong cycle after ta");

  a_tim_cut_no_commit :
  // The next frame can commit three cycles after te at the earliest, and open its ack window
  // one cycle later.
  assert property (tim_chk_cut |-> !tim_commit_s1 ##1 !tim_ack_en_q [* 3])
  else $error("frame cut in the decision window still commits or opens the ack window");

  c_tim_cut_at_ta1 :
  cover property (tim_chk_cut && tim_chk_dist_q == 2'd1);
  c_tim_cut_at_ta2 :
  cover property (tim_chk_cut && tim_chk_dist_q == 2'd2);
  c_tim_fs_held_high :
  cover property (tim_chk_fs_q && tim_frame_start_s1 ##1 tim_chk_fs_q);
  c_tim_commit :
  cover property (tim_commit_s1);
endmodule
