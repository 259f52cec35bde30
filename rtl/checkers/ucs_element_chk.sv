// Bound pin-level checker of the switching element: the frame-interval table of the
// specification, with its own frame start delay, frame model, decode and round-robin
// pointers. It never reads the design's state: expected values come from the pins only.
module ucs_element_chk #(
    parameter integer FS_DELAY      = 0,
    parameter integer NIBBLE_SEL    = 0,
    parameter integer STRIP_ROUTE   = 1,
    parameter integer ROUTE_SWAP_EN = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        frame_start,
    input logic [31:0] data_in,
    input logic        route_swap,
    input logic [ 3:0] ack_from_output,
    input logic [31:0] data_out,
    input logic [ 3:0] ack_to_input
);
  `include "ucs_defs.vh"

  localparam integer LineW = (FS_DELAY > 0) ? FS_DELAY : 1;
  localparam [UCS_SINCE_TA_W-1:0] PreWindowDist = 2'd2;

  // Model state, each describing the edge being sampled.
  logic [LineW-1:0] el_chk_fs_line_q;  // own frame start delay line
  logic el_chk_started_q;  // a delayed frame start has been seen
  logic el_chk_ta_q;  // the current frame has had its ta
  logic [UCS_SINCE_TA_W-1:0] el_chk_dist_q;  // edges since ta, saturating
  logic el_chk_tail_q;  // edge te+1 of an active frame
  logic el_chk_fs_prev_q;
  logic [UCS_BUS_W-1:0] el_chk_din_q1;  // data inputs one edge ago
  logic [1:0] el_chk_age_q;  // edges since the first frame start
  logic [UCS_PORTS*UCS_PORT_W-1:0] el_chk_ptr_q;  // own round-robin pointer per output
  logic [UCS_PORTS-1:0] el_chk_ptr_known_q;
  logic [UCS_PORTS*UCS_PORT_W-1:0] el_chk_win_idx_q;  // winner per output of the decision
  logic [UCS_PORTS-1:0] el_chk_win_valid_q;
  logic [UCS_PORTS-1:0] el_chk_win_known_q;

  // Expected pins, two edges ahead of the sampled ones (_q1, then _q2 at the pin's edge).
  logic [UCS_BUS_W-1:0] el_chk_exp_data_q1;
  logic [UCS_BUS_W-1:0] el_chk_exp_data_q2;
  logic [UCS_PORTS-1:0] el_chk_data_win_q1;
  logic [UCS_PORTS-1:0] el_chk_data_win_q2;
  logic [UCS_PORTS-1:0] el_chk_data_chk_q1;
  logic [UCS_PORTS-1:0] el_chk_data_chk_q2;
  logic [UCS_PORTS-1:0] el_chk_exp_ack_q1;
  logic [UCS_PORTS-1:0] el_chk_exp_ack_q2;
  logic el_chk_ack_win_q1;
  logic el_chk_ack_win_q2;
  logic el_chk_ack_chk_q1;
  logic el_chk_ack_chk_q2;
  // Before-window flags, three edges ahead of the pins they constrain.
  logic [2:0] el_chk_pre_strip_q;
  logic [2:0] el_chk_pre_strip_vld_q;
  logic [2:0] el_chk_pre_fwd_q;
  logic [2:0] el_chk_pre_fwd_vld_q;

  logic [LineW:0] el_chk_fs_taps;  // line input and flop outputs
  logic el_chk_fs;
  logic el_chk_active;
  logic el_chk_decide;
  logic el_chk_commit;
  logic el_chk_cut;
  logic el_chk_strip_win;
  logic el_chk_fwd_win;
  logic el_chk_data_win;
  logic el_chk_strip_vld;
  logic el_chk_fwd_vld;
  logic el_chk_pre_strip;
  logic el_chk_pre_fwd;
  logic [UCS_BUS_W-1:0] el_chk_src;
  logic [UCS_PORTS-1:0] el_chk_req[UCS_PORTS];
  logic [UCS_PORTS-1:0] el_chk_eligible[UCS_PORTS];
  logic [UCS_PORT_W-1:0] el_chk_pick_idx[UCS_PORTS];
  logic [UCS_PORTS-1:0] el_chk_pick_valid;
  logic [UCS_PORTS-1:0] el_chk_pick_known;
  logic [UCS_PORTS-1:0] el_chk_mixed_prio;
  logic [UCS_BUS_W-1:0] el_chk_exp_data;
  logic [UCS_PORTS-1:0] el_chk_exp_ack;

  logic el_chk_armed;
  logic el_chk_out_of_reset_q;  // low at the first edge after a reset
  logic el_chk_pre_data_chk;

  // The checker starts with an empty delay line and no frame seen, in every run.
  initial begin
    el_chk_fs_line_q       = '0;
    el_chk_age_q           = 2'd0;
    el_chk_ptr_known_q     = '0;
    el_chk_started_q       = 1'b0;
    el_chk_win_valid_q     = '0;
    el_chk_win_known_q     = '0;
    // No check is pending before the model has seen a frame start or a reset.
    el_chk_data_chk_q1     = '0;
    el_chk_data_chk_q2     = '0;
    el_chk_ack_chk_q1      = 1'b0;
    el_chk_ack_chk_q2      = 1'b0;
    el_chk_pre_strip_vld_q = '0;
    el_chk_pre_fwd_vld_q   = '0;
    el_chk_out_of_reset_q  = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) el_chk_out_of_reset_q <= 1'b0;
    else el_chk_out_of_reset_q <= 1'b1;
  end

  assign el_chk_fs_taps = {el_chk_fs_line_q, frame_start};
  assign el_chk_fs = (FS_DELAY > 0) ? el_chk_fs_taps[LineW] : frame_start;

  always_comb begin
    el_chk_active = 1'b0;
    for (int in_idx = 0; in_idx < UCS_PORTS; in_idx++) begin
      el_chk_active = el_chk_active | data_in[in_idx*UCS_BYTE_W+UCS_ACTIVE_BIT];
    end
  end

  assign el_chk_decide = el_chk_started_q & ~el_chk_fs & ~el_chk_ta_q & el_chk_active;
  assign el_chk_commit = el_chk_ta_q & (el_chk_dist_q == UCS_COMMIT_CYCLE) & ~el_chk_fs;
  assign el_chk_cut = el_chk_fs & el_chk_ta_q & (el_chk_dist_q < UCS_WINDOW_OPEN_STRIP);
  assign el_chk_strip_win = el_chk_ta_q & (el_chk_dist_q >= UCS_WINDOW_OPEN_STRIP);
  assign el_chk_fwd_win = el_chk_ta_q | el_chk_tail_q;
  assign el_chk_data_win = (STRIP_ROUTE != 0) ? el_chk_strip_win : el_chk_fwd_win;
  assign el_chk_src = (STRIP_ROUTE != 0) ? data_in : el_chk_din_q1;
  // Without a reset the model holds from the first frame start; the forward tail one later.
  assign el_chk_strip_vld = (el_chk_age_q != 2'd0);
  assign el_chk_fwd_vld = (el_chk_age_q >= 2'd2);
  // Frame of this edge has no ta two or more edges back: its pin three edges on is 0x00.
  assign el_chk_pre_strip = el_chk_fs | ~(el_chk_ta_q & (el_chk_dist_q >= PreWindowDist));
  // Frame of the previous edge has no ta up to this edge: its forward pin is 0x00.
  assign el_chk_pre_fwd = el_chk_fs ? ~el_chk_ta_q : ~(el_chk_ta_q | el_chk_decide);

  // Armed by a reset or by the first delayed frame start; each check has its own start.
  assign el_chk_armed = (el_chk_age_q != 2'd0);
  assign el_chk_pre_data_chk = (STRIP_ROUTE != 0) ?
      (el_chk_pre_strip_vld_q[2] & el_chk_pre_strip_q[2]) :
      (el_chk_pre_fwd_vld_q[2] & el_chk_pre_fwd_q[2]);

  // Data history needs no reset: it only feeds the forward variant's expected bytes.
  always @(posedge clk) el_chk_din_q1 <= data_in;

  // Decode and arbitration from the routing bytes at this edge and the own pointers.
  always_comb begin
    logic [UCS_BYTE_W-1:0] route_byte;
    logic [UCS_NIBBLE_W-1:0] nibble;
    logic [UCS_PORT_W-1:0] route;
    logic [UCS_PORT_W-1:0] candidate;
    logic [UCS_PORTS-1:0] high;
    logic [UCS_PORTS-1:0] active;
    int eligible_count;
    for (int out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin
      el_chk_req[out_idx] = '0;
    end
    high   = '0;
    active = '0;
    for (int in_idx = 0; in_idx < UCS_PORTS; in_idx++) begin
      route_byte = data_in[in_idx*UCS_BYTE_W+:UCS_BYTE_W];
      nibble = (NIBBLE_SEL != 0) ? route_byte[2*UCS_NIBBLE_W-1:UCS_NIBBLE_W] :
          route_byte[UCS_NIBBLE_W-1:0];
      route = nibble[UCS_NIB_ROUTE_MSB:UCS_NIB_ROUTE_LSB];
      if (ROUTE_SWAP_EN != 0 && route_swap) route = route ^ UCS_SWAP_MASK;
      active[in_idx] = route_byte[UCS_ACTIVE_BIT];
      high[in_idx] = nibble[UCS_NIB_PRIO_BIT];
      el_chk_req[route][in_idx] = active[in_idx];
    end
    for (int out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin
      el_chk_mixed_prio[out_idx] = (|(el_chk_req[out_idx] & high)) &&
          (|(el_chk_req[out_idx] & ~high));
      el_chk_eligible[out_idx] = (|(el_chk_req[out_idx] & high)) ?
          (el_chk_req[out_idx] & high) : el_chk_req[out_idx];
      eligible_count = $countones(el_chk_eligible[out_idx]);
      el_chk_pick_valid[out_idx] = (eligible_count != 0);
      el_chk_pick_known[out_idx] = el_chk_ptr_known_q[out_idx] || (eligible_count <= 1);
      el_chk_pick_idx[out_idx] = '0;
      for (int step = UCS_PORTS; step >= 1; step--) begin
        candidate = el_chk_ptr_q[out_idx*UCS_PORT_W+:UCS_PORT_W] + step[UCS_PORT_W-1:0];
        if (el_chk_eligible[out_idx][candidate]) el_chk_pick_idx[out_idx] = candidate;
      end
    end
  end

  // Pins two edges on: the winner's byte in the window, the won output's ack to the winner.
  always_comb begin
    logic [UCS_PORT_W-1:0] winner;
    el_chk_exp_data = '0;
    el_chk_exp_ack  = '0;
    for (int out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin
      winner = el_chk_win_idx_q[out_idx*UCS_PORT_W+:UCS_PORT_W];
      if (el_chk_data_win && el_chk_win_valid_q[out_idx]) begin
        el_chk_exp_data[out_idx*UCS_BYTE_W+:UCS_BYTE_W] = el_chk_src[winner*UCS_BYTE_W+:UCS_BYTE_W];
      end
      if (el_chk_strip_win && el_chk_win_valid_q[out_idx] && ack_from_output[out_idx]) begin
        el_chk_exp_ack[winner] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_chk_fs_line_q       <= '0;
      el_chk_started_q       <= 1'b0;
      el_chk_ta_q            <= 1'b0;
      el_chk_dist_q          <= '0;
      el_chk_tail_q          <= 1'b0;
      el_chk_fs_prev_q       <= 1'b0;
      el_chk_age_q           <= 2'd3;
      el_chk_ptr_known_q     <= '1;
      el_chk_win_valid_q     <= '0;
      el_chk_win_known_q     <= '1;
      el_chk_win_idx_q       <= '0;
      el_chk_exp_data_q1     <= '0;
      el_chk_exp_data_q2     <= '0;
      el_chk_data_win_q1     <= '0;
      el_chk_data_win_q2     <= '0;
      el_chk_data_chk_q1     <= '1;
      el_chk_data_chk_q2     <= '1;
      el_chk_exp_ack_q1      <= '0;
      el_chk_exp_ack_q2      <= '0;
      el_chk_ack_win_q1      <= 1'b0;
      el_chk_ack_win_q2      <= 1'b0;
      el_chk_ack_chk_q1      <= 1'b1;
      el_chk_ack_chk_q2      <= 1'b1;
      el_chk_pre_strip_q     <= '1;
      el_chk_pre_strip_vld_q <= '1;
      el_chk_pre_fwd_q       <= '1;
      el_chk_pre_fwd_vld_q   <= '1;
      for (int out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin
        el_chk_ptr_q[out_idx*UCS_PORT_W+:UCS_PORT_W] <= UCS_ARB_LAST_RESET;
      end
    end else begin
      el_chk_fs_line_q <= el_chk_fs_taps[LineW-1:0];
      el_chk_fs_prev_q <= el_chk_fs;
      el_chk_tail_q    <= el_chk_fs & el_chk_ta_q;
      if (el_chk_fs) begin
        el_chk_started_q <= 1'b1;
        el_chk_ta_q      <= 1'b0;
        el_chk_dist_q    <= '0;
      end else if (el_chk_decide) begin
        el_chk_ta_q   <= 1'b1;
        el_chk_dist_q <= 2'd1;
      end else if (el_chk_ta_q && el_chk_dist_q != UCS_SINCE_TA_MAX) begin
        el_chk_dist_q <= el_chk_dist_q + 2'd1;
      end
      if (el_chk_age_q != 2'd0 || el_chk_fs) begin
        el_chk_age_q <= (el_chk_age_q == 2'd3) ? 2'd3 : el_chk_age_q + 2'd1;
      end
      if (el_chk_decide) begin
        for (int out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin
          el_chk_win_idx_q[out_idx*UCS_PORT_W+:UCS_PORT_W] <= el_chk_pick_idx[out_idx];
        end
        el_chk_win_valid_q <= el_chk_pick_valid;
        el_chk_win_known_q <= el_chk_pick_known;
      end
      // The pointer moves to the winner only when the decision commits; before the first
      // frame start of a run without reset the model has no frame to commit.
      if (el_chk_commit && el_chk_armed) begin
        for (int out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin
          if (el_chk_win_valid_q[out_idx]) begin
            el_chk_ptr_q[out_idx*UCS_PORT_W+:UCS_PORT_W] <=
                el_chk_win_idx_q[out_idx*UCS_PORT_W+:UCS_PORT_W];
            el_chk_ptr_known_q[out_idx] <= el_chk_win_known_q[out_idx];
          end
        end
      end
      el_chk_exp_data_q1 <= el_chk_exp_data;
      el_chk_exp_data_q2 <= el_chk_exp_data_q1;
      el_chk_data_win_q1 <= {UCS_PORTS{el_chk_data_win}} & el_chk_win_valid_q;
      el_chk_data_win_q2 <= el_chk_data_win_q1;
      el_chk_data_chk_q1 <= {UCS_PORTS{(STRIP_ROUTE != 0) ? el_chk_strip_vld : el_chk_fwd_vld}} &
          (~{UCS_PORTS{el_chk_data_win}} | el_chk_win_known_q);
      el_chk_data_chk_q2 <= el_chk_data_chk_q1;
      el_chk_exp_ack_q1 <= el_chk_exp_ack;
      el_chk_exp_ack_q2 <= el_chk_exp_ack_q1;
      el_chk_ack_win_q1 <= el_chk_strip_win;
      el_chk_ack_win_q2 <= el_chk_ack_win_q1;
      el_chk_ack_chk_q1 <= el_chk_strip_vld & (~el_chk_strip_win | (&el_chk_win_known_q));
      el_chk_ack_chk_q2 <= el_chk_ack_chk_q1;
      el_chk_pre_strip_q <= {el_chk_pre_strip_q[1:0], el_chk_pre_strip};
      el_chk_pre_strip_vld_q <= {el_chk_pre_strip_vld_q[1:0], el_chk_strip_vld | el_chk_fs};
      el_chk_pre_fwd_q <= {el_chk_pre_fwd_q[1:0], el_chk_pre_fwd};
      el_chk_pre_fwd_vld_q <= {el_chk_pre_fwd_vld_q[1:0], el_chk_strip_vld};
    end
  end

  default clocking el_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !el_chk_armed);
  // verilator lint_on SYNCASYNCNET

  a_el_reset :
  assert property (!el_chk_out_of_reset_q |-> data_out == '0 && ack_to_input == '0)
  else $error("element outputs not at their reset values after reset");

  // Interval form: 0x00 over [ts+3, ta+5) (forward [ts+4, ta+3)), all of an inactive frame.
  a_el_data_before_window :
  assert property (el_chk_pre_data_chk |-> data_out == '0)
  else $error("data output %h not 0x00 before the frame's data window", data_out);

  a_el_ack_before_window :
  assert property (el_chk_pre_strip_vld_q[2] && el_chk_pre_strip_q[2] |-> ack_to_input == '0)
  else $error("acknowledgement %b not 0 before the frame's ack window", ack_to_input);

  a_el_ack_outside_window :
  assert property (el_chk_ack_chk_q2 && !el_chk_ack_win_q2 |-> ack_to_input == '0)
  else $error("acknowledgement %b outside the ack window", ack_to_input);

  a_el_ack_in_window :
  assert property (el_chk_ack_chk_q2 && el_chk_ack_win_q2 |-> ack_to_input == el_chk_exp_ack_q2)
  else
    $error(
        "acknowledgements %b, expected %b (won output's ack two edges earlier)",
        ack_to_input,
        el_chk_exp_ack_q2
    );

  a_el_cut_acks_zero :
  assert property (el_chk_strip_vld && el_chk_cut |-> ##1 (ack_to_input == '0) [* 5])
  else $error("a frame cut in the decision window produced a positive acknowledgement");

  for (genvar out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin : g_out
    a_el_data_outside_window :
    assert property (el_chk_data_chk_q2[out_idx] && !el_chk_data_win_q2[out_idx] |->
                     data_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W] == UCS_IDLE_BYTE)
    else $error("output %0d not 0x00 outside its data window or without a winner", out_idx);

    a_el_data_in_window :
    assert property (el_chk_data_chk_q2[out_idx] && el_chk_data_win_q2[out_idx] |->
                     data_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W] ==
                     el_chk_exp_data_q2[out_idx*UCS_BYTE_W+:UCS_BYTE_W])
    else
      $error(
          "output %0d carries %h, expected the winner's byte %h",
          out_idx,
          data_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W],
          el_chk_exp_data_q2[out_idx*UCS_BYTE_W+:UCS_BYTE_W]
      );

    c_el_high_beats_low :
    cover property (el_chk_decide && el_chk_mixed_prio[out_idx]);

    for (genvar in_idx = 0; in_idx < UCS_PORTS; in_idx++) begin : g_in
      c_el_won :
      cover property (el_chk_decide && el_chk_pick_valid[out_idx] &&
                                 el_chk_pick_idx[out_idx] == in_idx);
    end
  end

  c_el_cut_at_ta1 :
  cover property (el_chk_cut && el_chk_dist_q == 2'd1);
  c_el_cut_at_ta2 :
  cover property (el_chk_cut && el_chk_dist_q == 2'd2);
  c_el_fs_held_high :
  cover property (el_chk_fs && el_chk_fs_prev_q);
  c_el_swap_high :
  cover property (el_chk_decide && route_swap);
endmodule
