// Test-mode sequencer: the single-frame command, and the frame start waveform at tap 0 with
// the held-high and extra (decision-window cut) frame starts; the taps travel with it.
// One register stage: the waveform in cycle c+1 describes timer position pos(c).
module ucs_fsg_testseq #(
    parameter integer NUM_OUTPUTS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     reg_single_q,
    input  wire                     tmr_busy_q,
    input  wire [             15:0] tmr_pos_q,
    input  wire [             15:0] tmr_len_m1_q,
    input  wire [4*NUM_OUTPUTS-1:0] tmr_taps_q,
    input  wire                     tmr_hold_en_q,
    input  wire [              7:0] tmr_hold_len_q,
    input  wire                     tmr_cut_en_q,
    input  wire [             10:0] tmr_cut_pos_q,
    output wire                     tsq_single_start,
    output wire                     tsq_single_err,
    output wire                     tsq_cut_err,
    output reg                      tsq_wave_q,
    output reg  [4*NUM_OUTPUTS-1:0] tsq_taps_q
);
  `include "ucs_fsgen_defs.vh"

  localparam [FSG_LEN_W-1:0] TSQ_POS_ZERO = 0;
  localparam [FSG_CUT_W-1:0] TSQ_CUT_ZERO = 0;

  wire                 tsq_frame_start;
  wire                 tsq_hold_hit;
  wire                 tsq_cut_valid;
  wire                 tsq_cut_hit;
  wire [FSG_LEN_W-1:0] tsq_cut_pos_ext;
  wire                 tsq_wave_d;

  // A single frame starts only from idle; while a frame runs the command is refused.
  assign tsq_single_start = reg_single_q & ~tmr_busy_q;
  assign tsq_single_err = reg_single_q & tmr_busy_q;

  assign tsq_frame_start = tmr_busy_q & (tmr_pos_q == TSQ_POS_ZERO);

  // Held high over positions below HOLD_LEN; the frame start itself covers HOLD_LEN 0 and 1.
  assign tsq_hold_hit = tmr_hold_en_q & ({8'h00, tmr_hold_len_q} > tmr_pos_q);

  // The cut position is a signed value; only positions 1 .. L-1 lie inside the frame, and
  // the timer never reaches a position beyond L-1, so the upper bound needs no compare here.
  assign tsq_cut_valid = ~tmr_cut_pos_q[FSG_CUT_W-1] & (tmr_cut_pos_q != TSQ_CUT_ZERO);
  assign tsq_cut_pos_ext = {{(FSG_LEN_W - FSG_CUT_W + 1) {1'b0}}, tmr_cut_pos_q[FSG_CUT_W-2:0]};
  assign tsq_cut_hit = tmr_cut_en_q & tsq_cut_valid & (tsq_cut_pos_ext == tmr_pos_q);

  // Checked once per frame, in the timer's position-0 cycle, when the settings are new.
  assign tsq_cut_err = tsq_frame_start & tmr_cut_en_q &
      (~tsq_cut_valid | (tsq_cut_pos_ext > tmr_len_m1_q));

  assign tsq_wave_d = tmr_busy_q & (tsq_frame_start | tsq_hold_hit | tsq_cut_hit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsq_wave_q <= 1'b0;
      tsq_taps_q <= {4 * NUM_OUTPUTS{1'b0}};
    end else begin
      tsq_wave_q <= tsq_wave_d;
      tsq_taps_q <= tmr_taps_q;
    end
  end

endmodule
