// Bound checker of one output arbiter: one winner, requesters only, priority, round robin,
// pointer moves. The expected winner is the checker's own priority filter and rotation.
module ucs_arbiter_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] dec_req_s1,
    input logic [3:0] dec_high_s1,
    input logic       tim_decide_s1,
    input logic       tim_commit_s1,
    input logic [3:0] arb_grant_q,
    input logic       arb_grant_valid_q,
    input logic [1:0] arb_last_q
);
  `include "ucs_defs.vh"

  // First eligible input in the order last+1, last+2, last+3, last; high priority first.
  function automatic logic [UCS_PORTS-1:0] arb_chk_pick(input logic [UCS_PORTS-1:0] req,
                                                        input logic [UCS_PORTS-1:0] high,
                                                        input logic [UCS_PORT_W-1:0] last);
    logic [ UCS_PORTS-1:0] eligible;
    logic [UCS_PORT_W-1:0] candidate;
    eligible = (|(req & high)) ? (req & high) : req;
    arb_chk_pick = '0;
    for (int step = 1; step <= UCS_PORTS; step++) begin
      candidate = last + step[UCS_PORT_W-1:0];
      if (eligible[candidate] && arb_chk_pick == '0) arb_chk_pick[candidate] = 1'b1;
    end
  endfunction

  function automatic logic [UCS_PORT_W-1:0] arb_chk_index(input logic [UCS_PORTS-1:0] onehot);
    arb_chk_index = '0;
    for (int i = 0; i < UCS_PORTS; i++) begin
      if (onehot[i]) arb_chk_index = i[UCS_PORT_W-1:0];
    end
  endfunction

  logic [ UCS_PORTS-1:0] arb_chk_pick_s1;
  logic [ UCS_PORTS-1:0] arb_chk_win_q;  // the checker's winner of the latest decision
  logic [UCS_PORT_W-1:0] arb_chk_win_idx_q;
  logic                  arb_chk_armed_q;
  logic                  arb_chk_out_of_reset_q;  // low at the first edge after a reset

  // Unarmed until a reset or a first decision overwrites the power-up grant.
  initial begin
    arb_chk_armed_q        = 1'b0;
    arb_chk_out_of_reset_q = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_chk_out_of_reset_q <= 1'b0;
    else arb_chk_out_of_reset_q <= 1'b1;
  end

  assign arb_chk_pick_s1 = arb_chk_pick(dec_req_s1, dec_high_s1, arb_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_chk_win_q     <= '0;
      arb_chk_win_idx_q <= '0;
      arb_chk_armed_q   <= 1'b1;
    end else if (tim_decide_s1) begin
      arb_chk_win_q     <= arb_chk_pick_s1;
      arb_chk_win_idx_q <= arb_chk_index(arb_chk_pick_s1);
      arb_chk_armed_q   <= 1'b1;
    end
  end

  // History checks pause after a reset pulse that no edge sampled.
  logic arb_chk_history_ok;
  ucs_chk_pulse_guard u_arb_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(arb_chk_history_ok)
  );

  default clocking arb_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off; the
  // reset-state check keeps its own condition, without the pulse guard.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !arb_chk_armed_q || !arb_chk_history_ok);

  // The reset state, as the first edge after reset samples it.
  a_arb_reset :
  assert property (disable iff (!rst_n || !arb_chk_armed_q) !arb_chk_out_of_reset_q |->
                   arb_grant_q == '0 && !arb_grant_valid_q && arb_last_q == UCS_ARB_LAST_RESET)
  else $error("arbiter not in its reset state after reset");
  // verilator lint_on SYNCASYNCNET

  a_arb_one_winner :
  assert property ($onehot0(arb_grant_q))
  else $error("more than one grant for one output: %b", arb_grant_q);

  a_arb_valid_is_or :
  assert property (arb_grant_valid_q == (|arb_grant_q))
  else $error("grant valid %b does not match grant %b", arb_grant_valid_q, arb_grant_q);

  a_arb_grant_to_requester :
  assert property (tim_decide_s1 |=> (arb_grant_q & ~$past(dec_req_s1)) == '0)
  else $error("grant %b to an input that did not request this output", arb_grant_q);

  a_arb_grant_if_request :
  assert property (tim_decide_s1 |=> arb_grant_valid_q == $past(|dec_req_s1))
  else $error("grant valid %b does not follow the requests at ta", arb_grant_valid_q);

  a_arb_priority :
  assert property (tim_decide_s1 && (|(dec_req_s1 & dec_high_s1)) |=> (arb_grant_q & ~$past(
      dec_high_s1
  )) == '0)
  else $error("a low-priority request beat a high-priority one: grant %b", arb_grant_q);

  a_arb_round_robin :
  assert property (tim_decide_s1 |=> arb_grant_q == $past(arb_chk_pick_s1))
  else $error("grant %b, round robin expects %b", arb_grant_q, $past(arb_chk_pick_s1));

  a_arb_grant_held :
  assert property (!tim_decide_s1 |=> $stable(arb_grant_q) && $stable(arb_grant_valid_q))
  else $error("grant changed without a decision");

  a_arb_ptr_only_on_commit :
  assert property (!tim_commit_s1 |=> $stable(arb_last_q))
  else $error("round-robin pointer moved without a commit");

  a_arb_ptr_to_winner :
  assert property (tim_commit_s1 && (|arb_chk_win_q) |=> arb_last_q == $past(arb_chk_win_idx_q))
  else $error("round-robin pointer %0d did not move to the winner", arb_last_q);

  a_arb_ptr_kept_without_winner :
  assert property (tim_commit_s1 && !(|arb_chk_win_q) |=> $stable(arb_last_q))
  else $error("round-robin pointer moved on a commit without a winner");

  // Round-robin bound: an input that is eligible (it requests, and no higher-priority input
  // competes) in consecutive committed decisions wins within four of them. The streak of
  // lost decisions restarts when the input wins or is not eligible in a committed decision.
  localparam integer ArbChkLostW = 3;
  localparam logic [ArbChkLostW-1:0] ArbChkLostMax = 3'd7;
  localparam logic [ArbChkLostW-1:0] ArbChkMaxLost = 3'd3;
  logic [UCS_PORTS-1:0] arb_chk_eligible_q;  // eligible inputs of the latest decision
  logic [ArbChkLostW-1:0] arb_chk_lost_q[UCS_PORTS];

  initial begin
    arb_chk_eligible_q = '0;
    for (int i = 0; i < UCS_PORTS; i++) arb_chk_lost_q[i] = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_chk_eligible_q <= '0;
    end else if (tim_decide_s1) begin
      arb_chk_eligible_q <= (|(dec_req_s1 & dec_high_s1)) ? (dec_req_s1 & dec_high_s1) : dec_req_s1;
    end
  end

  for (genvar input_idx = 0; input_idx < UCS_PORTS; input_idx++) begin : g_rr_bound
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arb_chk_lost_q[input_idx] <= '0;
      end else if (tim_commit_s1) begin
        if (!arb_chk_eligible_q[input_idx] || arb_grant_q[input_idx]) begin
          arb_chk_lost_q[input_idx] <= '0;
        end else if (arb_chk_lost_q[input_idx] != ArbChkLostMax) begin
          arb_chk_lost_q[input_idx] <= arb_chk_lost_q[input_idx] + 1'b1;
        end
      end
    end

    a_arb_rr_bound :
    assert property (arb_chk_lost_q[input_idx] <= ArbChkMaxLost)
    else
      $error(
          "input %0d lost %0d committed decisions in a row while eligible",
          input_idx,
          arb_chk_lost_q[input_idx]
      );
  end

  c_arb_high_beats_low :
  cover property (tim_decide_s1 && (|(dec_req_s1 & dec_high_s1)) && (|(dec_req_s1 & ~dec_high_s1)));
  c_arb_commit_with_winner :
  cover property (tim_commit_s1 && (|arb_chk_win_q));

  for (genvar input_idx = 0; input_idx < UCS_PORTS; input_idx++) begin : g_won
    c_arb_won_by :
    cover property (tim_decide_s1 ##1 arb_grant_q[input_idx]);
  end
endmodule
