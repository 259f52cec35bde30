// Frame timing: frame FSM (idle, waiting for the first active bit, decided), the decide and
// commit strobes, and the registered data-window and ack-window enables.
// A frame start overwrites every piece of this state, so the unit recovers from any
// power-up contents at the first frame start.
module ucs_timing #(
    parameter integer STRIP_ROUTE = 1
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       fsd_frame_start_dly,
    input  wire [3:0] dsw_active_s1,
    output wire       tim_decide_s1,
    output wire       tim_commit_s1,
    output wire       tim_data_en_q,
    output reg        tim_ack_en_q
);
  `include "ucs_defs.vh"

  localparam [UCS_SINCE_TA_W-1:0] TIM_SINCE_TA_ZERO = 0;
  localparam [UCS_SINCE_TA_W-1:0] TIM_SINCE_TA_ONE = 1;

  reg                        tim_frame_start_s1;
  reg  [UCS_TIM_STATE_W-1:0] tim_state_q;
  reg  [UCS_TIM_STATE_W-1:0] tim_state_d;
  reg  [ UCS_SINCE_TA_W-1:0] tim_since_ta_q;
  reg  [ UCS_SINCE_TA_W-1:0] tim_since_ta_d;
  wire                       tim_decided_s1;
  wire                       tim_ack_en_d;

  // Input flop of the delayed frame start: the pin reaches logic only through a flop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_frame_start_s1 <= 1'b0;
    end else begin
      tim_frame_start_s1 <= fsd_frame_start_dly;
    end
  end

  assign tim_decided_s1 = (tim_state_q == UCS_TIM_DECIDED);

  // Cycle ta: the first active bit of the frame, never in the frame-start cycle itself
  // (an active bit there belongs to the ending frame).
  assign tim_decide_s1 = (tim_state_q == UCS_TIM_WAIT) & ~tim_frame_start_s1 & (|dsw_active_s1);

  // Cycle ta+2: reached only if no frame start came in ta+1 (that one moved the state to
  // wait) and none comes now, so a frame cut in the decision window never commits.
  assign tim_commit_s1 = tim_decided_s1 & (tim_since_ta_q == UCS_COMMIT_CYCLE) &
      ~tim_frame_start_s1;

  // A frame start wins from every state, including idle and the illegal code.
  always @(*) begin
    if (tim_frame_start_s1) begin
      tim_state_d = UCS_TIM_WAIT;
    end else begin
      case (tim_state_q)
        UCS_TIM_IDLE:    tim_state_d = UCS_TIM_IDLE;
        UCS_TIM_WAIT:    tim_state_d = tim_decide_s1 ? UCS_TIM_DECIDED : UCS_TIM_WAIT;
        UCS_TIM_DECIDED: tim_state_d = UCS_TIM_DECIDED;
        default:         tim_state_d = UCS_TIM_IDLE;
      endcase
    end
  end

  // Cycles since ta, 1 in ta+1; saturates so that a long frame cannot wrap it into a
  // second commit. Zero outside the decided state.
  always @(*) begin
    if (tim_frame_start_s1) begin
      tim_since_ta_d = TIM_SINCE_TA_ZERO;
    end else if (tim_decide_s1) begin
      tim_since_ta_d = TIM_SINCE_TA_ONE;
    end else if (tim_decided_s1 && (tim_since_ta_q != UCS_SINCE_TA_MAX)) begin
      tim_since_ta_d = tim_since_ta_q + TIM_SINCE_TA_ONE;
    end else if (tim_decided_s1) begin
      tim_since_ta_d = tim_since_ta_q;
    end else begin
      tim_since_ta_d = TIM_SINCE_TA_ZERO;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_state_q    <= UCS_TIM_IDLE;
      tim_since_ta_q <= TIM_SINCE_TA_ZERO;
    end else begin
      tim_state_q    <= tim_state_d;
      tim_since_ta_q <= tim_since_ta_d;
    end
  end

  // Ack window, cycles [ta+3, te+1): opens after the commit, closes after the next frame
  // start. A cut frame never commits, so its window stays empty.
  assign tim_ack_en_d = tim_commit_s1 | (tim_ack_en_q & ~tim_frame_start_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ack_en_q <= 1'b0;
    end else begin
      tim_ack_en_q <= tim_ack_en_d;
    end
  end

  generate
    if (STRIP_ROUTE == 0) begin : g_forward
      // Forward data window, cycles [ta+1, te+2): the forward register holds the routing
      // byte in ta+1, and the state is still decided in te, so the last byte (in the
      // forward register in te+1) still passes. It opens for cut frames too.
      reg tim_fwd_en_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tim_fwd_en_q <= 1'b0;
        end else begin
          tim_fwd_en_q <= tim_decide_s1 | tim_decided_s1;
        end
      end
      assign tim_data_en_q = tim_fwd_en_q;
    end else begin : g_strip
      // Stripping: the data and ack paths have the same latency, so they share the window.
      assign tim_data_en_q = tim_ack_en_q;
    end
  endgenerate

endmodule
