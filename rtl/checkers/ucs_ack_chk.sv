// Bound checker of the acknowledgement unit: input register, selection of the won output's
// acknowledgement, window gate and output register, from the unit's pins' own history.
module ucs_ack_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] ack_from_output,
    input logic [15:0] arb_grant_q,
    input logic        tim_ack_en_q,
    input logic [ 3:0] ack_to_input,
    input logic [ 3:0] ack_from_output_s1
);
  `include "ucs_defs.vh"

  logic [  UCS_PORTS-1:0] ack_chk_from_q1;
  logic [  UCS_PORTS-1:0] ack_chk_from_q2;
  logic                   ack_chk_out_of_reset_q;  // low at the first edge after a reset
  logic                   ack_chk_en_q1;
  logic [UCS_GRANT_W-1:0] ack_chk_grant_q1;
  logic [            1:0] ack_chk_hist_q;  // edges of history, saturating at 3
  logic                   ack_chk_armed;
  logic [  UCS_PORTS-1:0] ack_chk_exp;
  logic [  UCS_PORTS-1:0] ack_chk_won_any;

  // History is empty at power-up in every run.
  initial begin
    ack_chk_hist_q         = 2'd0;
    ack_chk_out_of_reset_q = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_chk_out_of_reset_q <= 1'b0;
    else ack_chk_out_of_reset_q <= 1'b1;
  end

  // Sampled every edge, in reset too: the relation below reads what the registers saw.
  always @(posedge clk) begin
    ack_chk_from_q1  <= ack_from_output;
    ack_chk_from_q2  <= ack_chk_from_q1;
    ack_chk_en_q1    <= tim_ack_en_q;
    ack_chk_grant_q1 <= arb_grant_q;
    if (ack_chk_hist_q != 2'd3) ack_chk_hist_q <= ack_chk_hist_q + 2'd1;
  end

  assign ack_chk_armed = (ack_chk_hist_q == 2'd3);

  // Input i gets the acknowledgement of every output it holds (one at most when grants are legal).
  always_comb begin
    ack_chk_exp     = '0;
    ack_chk_won_any = '0;
    for (int in_idx = 0; in_idx < UCS_PORTS; in_idx++) begin
      for (int out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin
        if (ack_chk_grant_q1[out_idx*UCS_PORTS+in_idx]) begin
          ack_chk_won_any[in_idx] = 1'b1;
          if (ack_chk_en_q1 && ack_chk_from_q2[out_idx]) ack_chk_exp[in_idx] = 1'b1;
        end
      end
    end
  end

  // History checks pause after a reset pulse that no edge sampled.
  logic ack_chk_history_ok;
  ucs_chk_pulse_guard u_ack_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(ack_chk_history_ok)
  );

  default clocking ack_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off; the
  // reset-state check keeps its own condition, without the pulse guard.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !ack_chk_armed || !ack_chk_history_ok);

  // The reset state, as the first edge after a reset samples it.
  a_ack_reset :
  assert property (disable iff (!rst_n || !ack_chk_armed) !ack_chk_out_of_reset_q |-> ack_to_input == '0 && ack_from_output_s1 == '0)
  else $error("acknowledgement registers not 0 after reset");
  // verilator lint_on SYNCASYNCNET

  a_ack_input_reg :
  assert property (ack_chk_out_of_reset_q |-> ack_from_output_s1 == ack_chk_from_q1)
  else $error("ack input register does not hold the pins of one edge ago");

  a_ack_zero_outside_window :
  assert property (!ack_chk_en_q1 |-> ack_to_input == '0)
  else $error("acknowledgement %b outside the ack window", ack_to_input);

  a_ack_zero_for_losers :
  assert property ((ack_to_input & ~ack_chk_won_any) == '0)
  else $error("positive acknowledgement %b to an input without a grant", ack_to_input);

  a_ack_won_output :
  assert property (ack_to_input == ack_chk_exp)
  else $error("acknowledgements %b, expected %b", ack_to_input, ack_chk_exp);
endmodule
