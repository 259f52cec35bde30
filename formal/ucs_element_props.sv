// Formal harness of the switching element: the specification's frame-timing, arbitration and
// reset properties in interval form, checked against monitor logic that recomputes frame
// timing, decode and round robin from the pins alone. RECOVERY = 0 starts from a reset in the
// first cycle (reset free afterwards); RECOVERY = 1 starts from arbitrary register contents
// with reset never asserted and checks from the first delayed frame start on.
module ucs_element_props #(
    parameter integer FS_DELAY      = 0,
    parameter integer NIBBLE_SEL    = 0,
    parameter integer STRIP_ROUTE   = 1,
    parameter integer ROUTE_SWAP_EN = 0,
    parameter integer RECOVERY      = 0
) (
    input wire        clk,
    // The harness samples reset to drop the frame it was monitoring; the design applies the
    // same pin asynchronously.
    // verilator lint_off SYNCASYNCNET
    input wire        rst_n,
    // verilator lint_on SYNCASYNCNET
    input wire        frame_start,
    input wire [31:0] data_in,
    input wire        route_swap,
    input wire [ 3:0] ack_from_output
);
  // Layout and reset figures typed from the specification rather than taken from the design's
  // shared constants, so that a wrong shared constant shows up as a failed property.
  localparam integer FV_PORTS = 4;
  localparam integer FV_NIB_LSB = (NIBBLE_SEL != 0) ? 4 : 0;
  localparam [1:0] FV_SWAP_MASK = 2'b10;
  localparam [1:0] FV_LAST_RESET = 2'd3;
  localparam integer FV_LINE_W = (FS_DELAY > 0) ? FS_DELAY : 1;
  // Phase of a byte's frame, as the strip data window and the ack window see it.
  localparam [1:0] FV_PH_NO_TA = 2'd0;
  localparam [1:0] FV_PH_BEFORE = 2'd1;
  localparam [1:0] FV_PH_WINDOW = 2'd2;

  wire [31:0] data_out;
  wire [ 3:0] ack_to_input;

  ucs_element #(
      .FS_DELAY     (FS_DELAY),
      .NIBBLE_SEL   (NIBBLE_SEL),
      .STRIP_ROUTE  (STRIP_ROUTE),
      .ROUTE_SWAP_EN(ROUTE_SWAP_EN)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (data_in),
      .route_swap     (route_swap),
      .ack_from_output(ack_from_output),
      .data_out       (data_out),
      .ack_to_input   (ack_to_input)
  );

  // ------------------------------------------------------------------------------------------
  // Decode and round robin of the specification's routing-byte and arbitration sections.

  // Returns {high-priority vector by input, request matrix with bit 4o+i}.
  function automatic [19:0] fv_decode(input [31:0] bytes, input swap);
    reg [1:0] route;
    integer in_idx;
    integer out_idx;
    begin
      fv_decode = 20'd0;
      for (in_idx = 0; in_idx < FV_PORTS; in_idx = in_idx + 1) begin
        // Nibble bit 1 is priority, nibble bits 3:2 the route; byte bit 0 is the active bit.
        route = bytes[8*in_idx+FV_NIB_LSB+2+:2] ^
            (((ROUTE_SWAP_EN != 0) && swap) ? FV_SWAP_MASK : 2'b00);
        fv_decode[16+in_idx] = bytes[8*in_idx] & bytes[8*in_idx+FV_NIB_LSB+1];
        for (out_idx = 0; out_idx < FV_PORTS; out_idx = out_idx + 1) begin
          fv_decode[4*out_idx+in_idx] = bytes[8*in_idx] && (route == out_idx[1:0]);
        end
      end
    end
  endfunction

  // Priority filter, then the first eligible input in the order last+1, last+2, last+3, last:
  // the rotation puts input last+1 at bit 0. One-hot winner, 0 when none.
  function automatic [3:0] fv_pick(input [3:0] requests, input [3:0] high, input [1:0] last);
    reg [3:0] eligible;
    reg [3:0] rotated;
    reg [1:0] distance;
    begin
      eligible = ((requests & high) != 4'd0) ? (requests & high) : requests;
      case (last)
        2'd0: rotated = {eligible[0], eligible[3], eligible[2], eligible[1]};
        2'd1: rotated = {eligible[1], eligible[0], eligible[3], eligible[2]};
        2'd2: rotated = {eligible[2], eligible[1], eligible[0], eligible[3]};
        default: rotated = eligible;
      endcase
      casez (rotated)
        4'b???1: distance = 2'd0;
        4'b??10: distance = 2'd1;
        4'b?100: distance = 2'd2;
        default: distance = 2'd3;
      endcase
      fv_pick = (rotated == 4'd0) ? 4'd0 : (4'd1 << (last + 2'd1 + distance));
    end
  endfunction

  function automatic [1:0] fv_index(input [3:0] one_hot);
    begin
      case (one_hot)
        4'b0010: fv_index = 2'd1;
        4'b0100: fv_index = 2'd2;
        4'b1000: fv_index = 2'd3;
        default: fv_index = 2'd0;
      endcase
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Environment: the only assumptions are on reset. Frame start, data, swap and acks are free.
  reg fv_first_q;
  initial fv_first_q = 1'b1;
  always @(posedge clk) fv_first_q <= 1'b0;

  always @(*) begin
    if (RECOVERY != 0) begin
      assume (rst_n);
    end else if (fv_first_q) begin
      assume (!rst_n);
    end
  end

  reg fv_rst_seen_q;
  reg fv_rstn_prev_q;
  initial fv_rst_seen_q = 1'b0;
  initial fv_rstn_prev_q = 1'b0;
  always @(posedge clk) begin
    fv_rst_seen_q  <= fv_rst_seen_q | ~rst_n;
    fv_rstn_prev_q <= rst_n;
  end

  // ------------------------------------------------------------------------------------------
  // Delayed frame start, recomputed from the pin by the harness's own delay line. It starts
  // empty, so without reset only a frame start seen at the pin counts (the recovery point).
  reg  [FV_LINE_W-1:0] fv_fs_line_q;
  wire [  FV_LINE_W:0] fv_fs_taps = {fv_fs_line_q, frame_start};
  wire                 fv_fsd = rst_n & fv_fs_taps[FS_DELAY];
  initial fv_fs_line_q = {FV_LINE_W{1'b0}};
  always @(posedge clk) begin
    fv_fs_line_q <= rst_n ? fv_fs_taps[FV_LINE_W-1:0] : {FV_LINE_W{1'b0}};
  end

  // ------------------------------------------------------------------------------------------
  // Frame monitor. Registered values at edge t describe the frame that contains edge t-1:
  // fv_active_q says it has had its ta, fv_since_ta_q = t - ta (saturating at 4).
  reg         fv_started_q;
  reg         fv_active_q;
  reg  [ 2:0] fv_since_ta_q;
  reg  [ 2:0] fv_since_ts0_q;
  // Last decision: routing bytes and swap bit sampled at ta, and the one-hot winners.
  reg  [31:0] fv_route_bytes_q;
  reg         fv_route_swap_q;
  reg  [15:0] fv_win_q;
  // 0: no decision since reset, 1: decision at the previous edge, 2: older.
  reg  [ 1:0] fv_dec_age_q;
  // Shadow round-robin pointers, two bits per output. Free at power-up: without reset the
  // design's pointers are arbitrary too, and the shadow takes their value at the recovery point.
  reg  [ 7:0] fv_last_q;
  reg         fv_commit_prev_q;

  wire [ 3:0] fv_active_now;
  wire [19:0] fv_decode_now = fv_decode(data_in, route_swap);
  wire [19:0] fv_decode_ta = fv_decode(fv_route_bytes_q, fv_route_swap_q);
  wire [15:0] fv_req_ta = fv_decode_ta[15:0];
  wire [ 3:0] fv_high_ta = fv_decode_ta[19:16];
  wire [15:0] fv_win_now;

  genvar gi;
  genvar go;
  generate
    for (gi = 0; gi < FV_PORTS; gi = gi + 1) begin : g_active
      assign fv_active_now[gi] = data_in[8*gi];
    end
    for (go = 0; go < FV_PORTS; go = go + 1) begin : g_pick
      assign fv_win_now[4*go+:4] = fv_pick(
          fv_decode_now[4*go+:4], fv_decode_now[19:16], fv_last_q[2*go+:2]
      );
    end
  endgenerate

  // ta: first active bit strictly inside a frame (never at the frame start edge itself).
  wire fv_ta_now = rst_n & fv_started_q & ~fv_active_q & ~fv_fsd & (|fv_active_now);
  // ta+3 of a frame with no frame start at ta+1 or ta+2: the decision commits.
  wire fv_commit_now = rst_n & fv_active_q & (fv_since_ta_q == 3'd3);

  initial begin
    fv_started_q     = 1'b0;
    fv_active_q      = 1'b0;
    fv_since_ta_q    = 3'd0;
    fv_since_ts0_q   = 3'd0;
    fv_dec_age_q     = 2'd0;
    fv_commit_prev_q = 1'b0;
  end

  integer fv_out_idx;
  always @(posedge clk) begin
    fv_commit_prev_q <= fv_commit_now;
    if (!rst_n) begin
      fv_started_q   <= 1'b0;
      fv_active_q    <= 1'b0;
      fv_since_ta_q  <= 3'd0;
      fv_since_ts0_q <= 3'd0;
      fv_win_q       <= 16'd0;
      fv_dec_age_q   <= 2'd0;
      fv_last_q      <= {FV_PORTS{FV_LAST_RESET}};
    end else begin
      if (fv_fsd) begin
        fv_started_q  <= 1'b1;
        fv_active_q   <= 1'b0;
        fv_since_ta_q <= 3'd0;
      end else if (fv_ta_now) begin
        fv_active_q   <= 1'b1;
        fv_since_ta_q <= 3'd1;
      end else if (fv_active_q && (fv_since_ta_q != 3'd4)) begin
        fv_since_ta_q <= fv_since_ta_q + 3'd1;
      end
      if ((fv_fsd || (fv_since_ts0_q != 3'd0)) && (fv_since_ts0_q != 3'd4)) begin
        fv_since_ts0_q <= fv_since_ts0_q + 3'd1;
      end
      if (fv_ta_now) begin
        fv_route_bytes_q <= data_in;
        fv_route_swap_q  <= route_swap;
        fv_win_q         <= fv_win_now;
        fv_dec_age_q     <= 2'd1;
      end else if (fv_dec_age_q != 2'd0) begin
        fv_dec_age_q <= 2'd2;
      end
      if (fv_commit_now) begin
        for (fv_out_idx = 0; fv_out_idx < FV_PORTS; fv_out_idx = fv_out_idx + 1) begin
          if (fv_win_q[4*fv_out_idx+:4] != 4'd0) begin
            fv_last_q[2*fv_out_idx+:2] <= fv_index(fv_win_q[4*fv_out_idx+:4]);
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-byte tags. Byte b = data_in(b) belongs to the frame with ts < b <= te. Stripping sends
  // it out at b+2 iff b >= ta+3 (window [ta+5, te+3)); forwarding sends it out at b+3 iff
  // b >= ta (window [ta+3, te+4)). The ack window has the strip timing.
  wire [ 1:0] fv_phase_strip_now =
      (fv_active_q && (fv_since_ta_q >= 3'd3)) ? FV_PH_WINDOW :
      (fv_active_q || fv_ta_now) ? FV_PH_BEFORE : FV_PH_NO_TA;
  wire fv_sel_fwd_now = fv_active_q | fv_ta_now;
  wire [15:0] fv_win_fwd_now = fv_ta_now ? fv_win_now : fv_win_q;

  reg [1:0] fv_phase_strip_q1;
  reg [1:0] fv_phase_strip_q2;
  reg [15:0] fv_win_strip_q1;
  reg [15:0] fv_win_strip_q2;
  reg fv_sel_fwd_q1;
  reg fv_sel_fwd_q2;
  reg [15:0] fv_win_fwd_q1;
  reg [15:0] fv_win_fwd_q2;
  // Read only by the forward-variant properties (STRIP_ROUTE = 0).
  // verilator lint_off UNUSEDSIGNAL
  reg fv_sel_fwd_q3;
  reg [15:0] fv_win_fwd_q3;
  reg [31:0] fv_din_q3;
  // verilator lint_on UNUSEDSIGNAL
  // Three cycles of pin history.
  reg [31:0] fv_din_q1;
  reg [31:0] fv_din_q2;
  reg [3:0] fv_ack_in_q1;
  reg [3:0] fv_ack_in_q2;
  reg [7:0] fv_dut_last_prev_q;

  initial begin
    fv_phase_strip_q1 = FV_PH_NO_TA;
    fv_phase_strip_q2 = FV_PH_NO_TA;
    fv_sel_fwd_q1     = 1'b0;
    fv_sel_fwd_q2     = 1'b0;
    fv_sel_fwd_q3     = 1'b0;
  end

  always @(posedge clk) begin
    fv_din_q1    <= data_in;
    fv_din_q2    <= fv_din_q1;
    fv_din_q3    <= fv_din_q2;
    fv_ack_in_q1 <= ack_from_output;
    fv_ack_in_q2 <= fv_ack_in_q1;
    // Reset drops every byte in flight.
    if (!rst_n) begin
      fv_phase_strip_q1 <= FV_PH_NO_TA;
      fv_phase_strip_q2 <= FV_PH_NO_TA;
      fv_sel_fwd_q1     <= 1'b0;
      fv_sel_fwd_q2     <= 1'b0;
      fv_sel_fwd_q3     <= 1'b0;
    end else begin
      fv_phase_strip_q1 <= fv_phase_strip_now;
      fv_phase_strip_q2 <= fv_phase_strip_q1;
      fv_sel_fwd_q1     <= fv_sel_fwd_now;
      fv_sel_fwd_q2     <= fv_sel_fwd_q1;
      fv_sel_fwd_q3     <= fv_sel_fwd_q2;
    end
    fv_win_strip_q1 <= fv_win_q;
    fv_win_strip_q2 <= fv_win_strip_q1;
    fv_win_fwd_q1   <= fv_win_fwd_now;
    fv_win_fwd_q2   <= fv_win_fwd_q1;
    fv_win_fwd_q3   <= fv_win_fwd_q2;
  end

  // ------------------------------------------------------------------------------------------
  // Check enables. With reset: from the edge after the first reset on (the element is idle
  // and silent until its first frame). Without reset: from ts+3 (ts+4 for forwarded data) of
  // the first delayed frame start, and the pointers from ts+1, when no decision of the
  // power-up state can commit any more.
  wire fv_chk_strip = rst_n & (fv_rst_seen_q | (fv_since_ts0_q >= 3'd3));
  // Read only by the forward-variant properties (STRIP_ROUTE = 0).
  // verilator lint_off UNUSEDSIGNAL
  wire fv_chk_fwd = rst_n & (fv_rst_seen_q | (fv_since_ts0_q >= 3'd4));
  // verilator lint_on UNUSEDSIGNAL
  wire fv_chk_ptr = rst_n & (fv_rst_seen_q | (fv_since_ts0_q >= 3'd1));
  wire fv_chk_ptr_move = fv_chk_ptr & fv_rstn_prev_q & (fv_rst_seen_q | (fv_since_ts0_q >= 3'd2));
  wire fv_chk_grant = rst_n & (fv_dec_age_q == 2'd2);
  wire fv_chk_grant_none = rst_n & (fv_dec_age_q == 2'd0) & fv_rst_seen_q;

  // Grant matrix and pointers of the design (internal names of the specification's
  // microarchitecture section).
  wire [15:0] fv_dut_grant = dut.arb_grant_q;
  wire [7:0] fv_dut_last;

  generate
    for (go = 0; go < FV_PORTS; go = go + 1) begin : g_dut_last
      assign fv_dut_last[2*go+:2] = dut.g_arbiter[go].u_arbiter.arb_last_q;
    end
  endgenerate

  always @(posedge clk) fv_dut_last_prev_q <= fv_dut_last;

  // Without reset the shadow pointers start as the design's pointers at the recovery point.
  always @(*) begin
    if ((RECOVERY != 0) && (fv_since_ts0_q == 3'd1)) begin
      assume (fv_last_q == fv_dut_last);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Invariants of the specification's pipeline table, relating the design's state to the
  // monitor. The design's frame FSM runs one edge behind the monitor (it sees the delayed frame
  // start and the active bits through their input flops), so it is compared with a copy of the
  // monitor delayed by one edge. They strengthen the induction of the unbounded engines.
  reg       fv_fsd_q1;
  reg       fv_started_q1;
  reg       fv_active_q1;
  reg [2:0] fv_since_ta_q1;
  // Read only by the swap invariant (ROUTE_SWAP_EN = 1).
  // verilator lint_off UNUSEDSIGNAL
  reg       fv_swap_q1;
  // verilator lint_on UNUSEDSIGNAL
  initial begin
    fv_fsd_q1      = 1'b0;
    fv_started_q1  = 1'b0;
    fv_active_q1   = 1'b0;
    fv_since_ta_q1 = 3'd0;
  end
  always @(posedge clk) begin
    fv_swap_q1 <= rst_n & route_swap;
    if (!rst_n) begin
      fv_fsd_q1      <= 1'b0;
      fv_started_q1  <= 1'b0;
      fv_active_q1   <= 1'b0;
      fv_since_ta_q1 <= 3'd0;
    end else begin
      fv_fsd_q1      <= fv_fsd;
      fv_started_q1  <= fv_started_q;
      fv_active_q1   <= fv_active_q;
      fv_since_ta_q1 <= fv_since_ta_q;
    end
  end

  wire [1:0] fv_state_exp = !fv_started_q1 ? 2'd0 : !fv_active_q1 ? 2'd1 : 2'd2;
  wire [1:0] fv_since_ta_exp =
      !fv_active_q1 ? 2'd0 : (fv_since_ta_q1 >= 3'd3) ? 2'd3 : fv_since_ta_q1[1:0];
  wire fv_chk_fsm = rst_n & (fv_rst_seen_q | (fv_since_ts0_q >= 3'd2));
  // Read only by the forward-variant invariant (STRIP_ROUTE = 0).
  // verilator lint_off UNUSEDSIGNAL
  wire fv_chk_fwd_en = rst_n & (fv_rst_seen_q | (fv_since_ts0_q >= 3'd3));
  // verilator lint_on UNUSEDSIGNAL

  a_inv_frame_start_s1 :
  assert property (@(posedge clk) !fv_chk_ptr || (dut.u_timing.tim_frame_start_s1 == fv_fsd_q1));
  a_inv_state :
  assert property (@(posedge clk) !fv_chk_fsm || (dut.u_timing.tim_state_q == fv_state_exp));
  a_inv_since_ta :
  assert property (@(posedge clk) !fv_chk_fsm || (dut.u_timing.tim_since_ta_q == fv_since_ta_exp));
  a_inv_ack_en :
  assert property (@(posedge clk)
      !fv_chk_fsm || (dut.tim_ack_en_q == (fv_phase_strip_q1 == FV_PH_WINDOW)));
  a_inv_byte_s1 :
  assert property (@(posedge clk) fv_first_q || (dut.dsw_byte_s1 == fv_din_q1));
  a_inv_ack_s1 :
  assert property (@(posedge clk)
      !(rst_n && fv_rstn_prev_q) || (dut.u_ack.ack_from_output_s1 == fv_ack_in_q1));

  generate
    if (STRIP_ROUTE == 0) begin : g_inv_forward
      a_inv_fwd_en :
      assert property (@(posedge clk) !fv_chk_fwd_en || (dut.tim_data_en_q == fv_sel_fwd_q2));
    end
    if (ROUTE_SWAP_EN != 0) begin : g_inv_swap
      a_inv_swap_s1 :
      assert property (@(posedge clk) fv_first_q || !rst_n || (dut.dsw_route_swap_s1 == fv_swap_q1));
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Reset: every output at its reset value at an edge where rst_n is low.
  a_reset_outputs :
  assert property (@(posedge clk) rst_n || ((data_out == 32'd0) && (ack_to_input == 4'd0)));

  // ------------------------------------------------------------------------------------------
  // Per output o: data intervals, grant properties, pointer and round-robin bound.
  generate
    for (go = 0; go < FV_PORTS; go = go + 1) begin : g_out
      wire [7:0] fv_dout = data_out[8*go+:8];
      wire [3:0] fv_grant = fv_dut_grant[4*go+:4];
      wire [3:0] fv_req = fv_req_ta[4*go+:4];
      wire [3:0] fv_high_req = fv_req & fv_high_ta;
      wire [1:0] fv_ptr = fv_dut_last[2*go+:2];

      if (STRIP_ROUTE != 0) begin : g_strip
        wire [3:0] fv_w_strip = fv_win_strip_q2[4*go+:4];
        wire [7:0] fv_byte_strip =
            ({8{fv_w_strip[0]}} & fv_din_q2[7:0]) | ({8{fv_w_strip[1]}} & fv_din_q2[15:8]) |
            ({8{fv_w_strip[2]}} & fv_din_q2[23:16]) | ({8{fv_w_strip[3]}} & fv_din_q2[31:24]);
        // 0x00 over [ts+3, te+3) of an inactive frame and over [ts+3, ta+5) of an active one.
        a_data_no_ta :
        assert property (@(posedge clk)
            !(fv_chk_strip && (fv_phase_strip_q2 == FV_PH_NO_TA)) || (fv_dout == 8'h00));
        a_data_before_window :
        assert property (@(posedge clk)
            !(fv_chk_strip && (fv_phase_strip_q2 == FV_PH_BEFORE)) || (fv_dout == 8'h00));
        // Over [ta+5, te+3): the winner's input two cycles earlier, 0x00 without a winner.
        a_data_window_winner :
        assert property (@(posedge clk)
            !(fv_chk_strip && (fv_phase_strip_q2 == FV_PH_WINDOW) && (fv_w_strip != 4'd0)) ||
            (fv_dout == fv_byte_strip));
        a_data_window_no_winner :
        assert property (@(posedge clk)
            !(fv_chk_strip && (fv_phase_strip_q2 == FV_PH_WINDOW) && (fv_w_strip == 4'd0)) ||
            (fv_dout == 8'h00));
      end else begin : g_forward
        wire [3:0] fv_w_fwd = fv_win_fwd_q3[4*go+:4];
        wire [7:0] fv_byte_fwd =
            ({8{fv_w_fwd[0]}} & fv_din_q3[7:0]) | ({8{fv_w_fwd[1]}} & fv_din_q3[15:8]) |
            ({8{fv_w_fwd[2]}} & fv_din_q3[23:16]) | ({8{fv_w_fwd[3]}} & fv_din_q3[31:24]);
        // 0x00 over [ts+4, te+4) of an inactive frame and over [ts+4, ta+3) of an active one.
        a_data_no_ta :
        assert property (@(posedge clk) !(fv_chk_fwd && !fv_sel_fwd_q3) || (fv_dout == 8'h00));
        // Over [ta+3, te+4): the winner's input three cycles earlier, 0x00 without a winner.
        a_data_window_winner :
        assert property (@(posedge clk)
            !(fv_chk_fwd && fv_sel_fwd_q3 && (fv_w_fwd != 4'd0)) || (fv_dout == fv_byte_fwd));
        a_data_window_no_winner :
        assert property (@(posedge clk)
            !(fv_chk_fwd && fv_sel_fwd_q3 && (fv_w_fwd == 4'd0)) || (fv_dout == 8'h00));
      end

      // One winner per output, and only an input that requested o at ta.
      a_grant_one_winner :
      assert property (@(posedge clk) !fv_chk_grant || ((fv_grant & (fv_grant - 4'd1)) == 4'd0));
      a_grant_requester :
      assert property (@(posedge clk) !fv_chk_grant || ((fv_grant & ~fv_req) == 4'd0));
      // A high-priority requester of o beats every low-priority one.
      a_grant_priority :
      assert property (@(posedge clk)
          !(fv_chk_grant && (fv_high_req != 4'd0)) || ((fv_grant & ~fv_high_ta) == 4'd0));
      // The winner is the round robin's choice from the committed pointer.
      a_grant_round_robin :
      assert property (@(posedge clk) !fv_chk_grant || (fv_grant == fv_win_q[4*go+:4]));
      a_grant_after_reset :
      assert property (@(posedge clk) !fv_chk_grant_none || (fv_grant == 4'd0));

      // The pointer follows the specification's commit rule: it moves to the winner at ta+3
      // of an uncut frame and stays put otherwise, in particular when a frame start at ta+1
      // or ta+2 cuts the decision window.
      a_ptr_shadow :
      assert property (@(posedge clk) !fv_chk_ptr || (fv_ptr == fv_last_q[2*go+:2]));
      a_ptr_moves_on_commit_only :
      assert property (@(posedge clk)
          !fv_chk_ptr_move || fv_commit_prev_q || (fv_ptr == fv_dut_last_prev_q[2*go+:2]));

      // Round-robin bound: committed decisions in a row that input i requested o, was
      // eligible (no high-priority competitor while low itself) and lost. At most three.
      for (gi = 0; gi < FV_PORTS; gi = gi + 1) begin : g_in
        reg  [2:0] fv_wait_q;
        wire       fv_eligible = fv_req[gi] && (fv_high_ta[gi] || (fv_high_req == 4'd0));
        localparam [1:0] FV_INPUT = gi;
        // Cyclic distance from the pointer to input i, 4 when i is the last winner.
        wire [1:0] fv_offset = FV_INPUT - fv_ptr;
        wire [3:0] fv_distance = {1'b0, (fv_offset == 2'd0), fv_offset};
        initial fv_wait_q = 3'd0;
        always @(posedge clk) begin
          if (!rst_n) begin
            fv_wait_q <= 3'd0;
          end else if (fv_commit_now) begin
            fv_wait_q <= (fv_eligible && !fv_grant[gi] && (fv_wait_q != 3'd7)) ?
                fv_wait_q + 3'd1 : 3'd0;
          end
        end
        a_rr_bound :
        assert property (@(posedge clk) fv_wait_q <= 3'd3);
        // Each loss moves the pointer strictly closer to i, which is why the bound holds.
        a_rr_progress :
        assert property (@(posedge clk)
            !(fv_chk_ptr && (fv_wait_q != 3'd0)) || (({1'b0, fv_wait_q} + fv_distance) <= 4'd4));
      end
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Per input i: acknowledgement intervals. 0 over [ts+3, te+3) of an inactive frame and over
  // [ts+3, ta+5) of an active one; over [ta+5, te+3) the won output's ack two cycles earlier
  // for a winner, 0 for losers and inputs that made no request. A frame cut in the decision
  // window never reaches the window phase, so all its acks are 0.
  generate
    for (gi = 0; gi < FV_PORTS; gi = gi + 1) begin : g_in_ack
      wire [3:0] fv_won = {
        fv_win_strip_q2[12+gi], fv_win_strip_q2[8+gi], fv_win_strip_q2[4+gi], fv_win_strip_q2[gi]
      };
      a_ack_outside_window :
      assert property (@(posedge clk)
          !(fv_chk_strip && (fv_phase_strip_q2 != FV_PH_WINDOW)) || !ack_to_input[gi]);
      a_ack_winner :
      assert property (@(posedge clk)
          !(fv_chk_strip && (fv_phase_strip_q2 == FV_PH_WINDOW) && (fv_won != 4'd0)) ||
          (ack_to_input[gi] == |(fv_won & fv_ack_in_q2)));
      a_ack_loser :
      assert property (@(posedge clk)
          !(fv_chk_strip && (fv_phase_strip_q2 == FV_PH_WINDOW) && (fv_won == 4'd0)) ||
          !ack_to_input[gi]);
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Reachability of the properties' premises (cover tasks): the window with a winner carrying
  // a byte, a positive ack, both decision-window cuts, priority against a low requester,
  // three round-robin losses in a row, and reset inside a frame.
  generate
    if (STRIP_ROUTE != 0) begin : g_cover_strip
      c_window_winner :
      cover property (@(posedge clk)
          fv_chk_strip && (fv_phase_strip_q2 == FV_PH_WINDOW) && (fv_win_strip_q2[3:0] != 4'd0) &&
          (data_out[7:0] != 8'h00));
    end else begin : g_cover_forward
      c_window_winner :
      cover property (@(posedge clk)
          fv_chk_fwd && fv_sel_fwd_q3 && (fv_win_fwd_q3[3:0] != 4'd0) && (data_out[7:0] != 8'h00));
    end
    if (RECOVERY == 0) begin : g_cover_reset
      c_reset_in_frame :
      cover property (@(posedge clk) !rst_n && fv_started_q && fv_rst_seen_q);
    end
  endgenerate
  c_ack_positive :
  cover property (@(posedge clk) fv_chk_strip && ack_to_input[0]);
  c_cut_at_ta1 :
  cover property (@(posedge clk) fv_fsd && fv_active_q && (fv_since_ta_q == 3'd1));
  c_cut_at_ta2 :
  cover property (@(posedge clk) fv_fsd && fv_active_q && (fv_since_ta_q == 3'd2));
  c_priority_over_low :
  cover property (@(posedge clk)
      fv_chk_grant && ((fv_req_ta[3:0] & fv_high_ta) != 4'd0) &&
      ((fv_req_ta[3:0] & ~fv_high_ta) != 4'd0));
  c_three_losses :
  cover property (@(posedge clk) g_out[0].g_in[0].fv_wait_q == 3'd3);

endmodule
