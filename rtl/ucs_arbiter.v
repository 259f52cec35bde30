// Arbiter of one output: priority filter, round robin from the last winner, a grant register
// loaded at the decision and held until the next one, and a last-winner pointer that moves
// only when the decision commits.
module ucs_arbiter (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [3:0] dec_req_s1,
    input  wire [3:0] dec_high_s1,
    input  wire       tim_decide_s1,
    input  wire       tim_commit_s1,
    output reg  [3:0] arb_grant_q,
    output reg        arb_grant_valid_q
);
  `include "ucs_defs.vh"

  reg     [UCS_PORT_W-1:0] arb_last_q;
  wire    [ UCS_PORTS-1:0] arb_high_req_s1;
  wire    [ UCS_PORTS-1:0] arb_eligible_s1;
  reg     [ UCS_PORTS-1:0] arb_grant_d;
  reg     [UCS_PORT_W-1:0] arb_candidate_s1;
  reg                      arb_found_s1;
  reg     [UCS_PORT_W-1:0] arb_held_winner_s2;
  integer                  offset;
  integer                  k;

  // Priority filter: any high-priority requester shuts out every low-priority one.
  assign arb_high_req_s1 = dec_req_s1 & dec_high_s1;
  assign arb_eligible_s1 = (|arb_high_req_s1) ? arb_high_req_s1 : dec_req_s1;

  // Round robin: first eligible input in the order last+1, last+2, last+3, last (mod 4).
  // The loop unrolls into a four-way rotating priority select, one-hot by construction.
  always @(*) begin
    arb_grant_d  = {UCS_PORTS{1'b0}};
    arb_found_s1 = 1'b0;
    for (offset = 1; offset <= UCS_PORTS; offset = offset + 1) begin
      arb_candidate_s1 = arb_last_q + offset[UCS_PORT_W-1:0];
      if (!arb_found_s1 && arb_eligible_s1[arb_candidate_s1]) begin
        arb_grant_d[arb_candidate_s1] = 1'b1;
        arb_found_s1                  = 1'b1;
      end
    end
  end

  // The grant is held until the next decision, and the window enables alone make it
  // visible, so a late grant can never act in the next frame. A grant exists exactly
  // when some input requests this output, which keeps the valid bit off the round robin.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_grant_q       <= {UCS_PORTS{1'b0}};
      arb_grant_valid_q <= 1'b0;
    end else if (tim_decide_s1) begin
      arb_grant_q       <= arb_grant_d;
      arb_grant_valid_q <= |dec_req_s1;
    end
  end

  // Index of the held winner; any power-up pattern still encodes to a legal pointer.
  always @(*) begin
    arb_held_winner_s2 = {UCS_PORT_W{1'b0}};
    for (k = 0; k < UCS_PORTS; k = k + 1) begin
      if (arb_grant_q[k]) begin
        arb_held_winner_s2 = k[UCS_PORT_W-1:0];
      end
    end
  end

  // The pointer moves only on commit, so a frame cut in the decision window leaves it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_q <= UCS_ARB_LAST_RESET;
    end else if (tim_commit_s1 && arb_grant_valid_q) begin
      arb_last_q <= arb_held_winner_s2;
    end
  end

endmodule
