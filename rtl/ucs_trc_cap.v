// Capture engine: the S2 run-length coder (one vector per clock, a new entry on a change, a
// saturated repeat count or the trigger), the circular pre-trigger buffer, the post-trigger
// counter, stop on full, and the W stage that registers each closed entry for the RAM.
module ucs_trc_cap #(
    parameter integer CAP_AW   = 10,
    parameter integer REPEAT_W = 22
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   cmd_cap_start,
    input  wire                   cmd_cap_stop,
    input  wire                   cmd_cap_trig,
    input  wire [            1:0] cfg_cap_kind,
    input  wire [           31:0] cfg_cap_trig_n,
    input  wire [     CAP_AW-1:0] cfg_cap_pre,
    input  wire [           31:0] cfg_cap_post,
    input  wire [           73:0] tap_vec_s2,
    input  wire                   tap_chg_s2,
    input  wire                   trg_hit_s2,
    output wire                   cap_start_s1,
    output wire                   cap_armed_s2,
    output reg                    cap_first_q,
    output reg                    cap_soft_s2,
    output reg                    cap_wr_vld_q,
    output reg  [     CAP_AW-1:0] cap_wr_addr_q,
    output reg  [74+REPEAT_W-1:0] cap_wr_data_q,
    output wire                   cap_armed,
    output wire                   cap_post,
    output wire                   cap_mem_busy,
    output reg  [     CAP_AW-1:0] cap_start_ptr_q,
    output reg  [       CAP_AW:0] cap_count_q,
    output reg  [     CAP_AW-1:0] cap_trig_idx_q,
    output wire                   cap_ev_triggered,
    output wire                   cap_ev_done,
    output wire                   cap_ev_full,
    output wire                   cap_ev_err_busy,
    output wire                   cap_ev_err_zero
);
  `include "ucs_trace_defs.vh"

  // The depth is 2^CAP_AW: its last count is all ones.
  localparam [CAP_AW:0] CAP_COUNT_LAST = {1'b0, {CAP_AW{1'b1}}};
  localparam [CAP_AW:0] CAP_COUNT_ONE = 1;
  localparam [CAP_AW-1:0] CAP_PTR_ONE = 1;
  localparam [REPEAT_W-1:0] CAP_REPEAT_ONE = 1;
  localparam [31:0] CAP_POST_ONE = 32'd1;

  reg  [UCS_TRC_CAP_STATE_W-1:0] cap_state_q;
  reg  [UCS_TRC_CAP_STATE_W-1:0] cap_state_d;
  reg                            cap_vld_s2;
  reg                            cap_stop_s2;
  reg  [      UCS_TRC_VEC_W-1:0] cap_run_vec_q;
  reg  [           REPEAT_W-1:0] cap_run_rep_q;
  reg  [             CAP_AW-1:0] cap_wr_ptr_q;
  reg  [               CAP_AW:0] cap_count_d;
  reg  [             CAP_AW-1:0] cap_start_ptr_d;
  reg  [                   31:0] cap_post_left_q;
  reg                            cap_post_unlim_q;
  wire                           cap_active;
  wire                           cap_zero_count;
  wire                           cap_proc_s2;
  wire                           cap_stop_end_s2;
  wire                           cap_post_end_s2;
  wire                           cap_take_s2;
  wire                           cap_sat_s2;
  wire                           cap_new_run_s2;
  wire                           cap_emit_s2;
  wire                           cap_full_end_s2;
  wire                           cap_end_s2;
  wire                           cap_vld_s1;
  wire                           cap_stop_s1;
  wire                           cap_soft_s1;

  assign cap_active = (cap_state_q == UCS_TRC_CAP_ARMED) | (cap_state_q == UCS_TRC_CAP_POST);
  assign cap_armed = (cap_state_q == UCS_TRC_CAP_ARMED);
  assign cap_post = (cap_state_q == UCS_TRC_CAP_POST);
  // The last entry is still in the W stage for one cycle after the engine goes idle.
  assign cap_mem_busy = (cap_state_q != UCS_TRC_CAP_IDLE) | cap_wr_vld_q;

  // Commands of a write completing at edge t tag vector(t), the vector in S1 in cycle t.
  assign cap_zero_count = (cfg_cap_kind == UCS_TRC_KIND_NTH_FS) & (cfg_cap_trig_n == 32'd0);
  assign cap_start_s1 = cmd_cap_start & ~cap_mem_busy & ~cap_zero_count;
  assign cap_ev_err_busy = cmd_cap_start & cap_mem_busy;
  assign cap_ev_err_zero = cmd_cap_start & ~cap_mem_busy & cap_zero_count;
  assign cap_vld_s1 = cap_active | cap_start_s1;
  assign cap_stop_s1 = cmd_cap_stop & cap_active;
  assign cap_soft_s1 = cmd_cap_trig & (cap_armed | cap_start_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_vld_s2  <= 1'b0;
      cap_stop_s2 <= 1'b0;
      cap_soft_s2 <= 1'b0;
    end else begin
      cap_vld_s2  <= cap_vld_s1;
      cap_stop_s2 <= cap_stop_s1;
      cap_soft_s2 <= cap_soft_s1;
    end
  end

  // S2: the vector in tap_vec_s2 is taken while the engine runs. A stop, or the end of the
  // post-trigger length, is decided on the first vector not recorded, so only the open entry
  // is closed then: at most one entry leaves the coder per clock.
  assign cap_proc_s2 = cap_vld_s2 & cap_active;
  assign cap_stop_end_s2 = cap_proc_s2 & cap_stop_s2;
  assign cap_post_end_s2 = cap_proc_s2 & ~cap_stop_s2 & cap_post & ~cap_post_unlim_q &
      (cap_post_left_q == 32'd0);
  assign cap_take_s2 = cap_proc_s2 & ~cap_stop_s2 & ~cap_post_end_s2;
  assign cap_armed_s2 = cap_take_s2 & cap_armed;
  assign cap_sat_s2 = &cap_run_rep_q;
  assign cap_new_run_s2 = cap_take_s2 & (cap_first_q | tap_chg_s2 | cap_sat_s2 | trg_hit_s2);
  assign cap_emit_s2 = ~cap_first_q & (cap_stop_end_s2 | cap_post_end_s2 | cap_new_run_s2);
  // Full: the entry closed after the trigger is the last word; the vector that closed it has
  // no room and the capture ends without it.
  assign cap_full_end_s2 = cap_new_run_s2 & ~cap_first_q & cap_post &
      (cap_count_q == CAP_COUNT_LAST);
  assign cap_end_s2 = cap_stop_end_s2 | cap_post_end_s2 | cap_full_end_s2;

  assign cap_ev_triggered = trg_hit_s2;
  assign cap_ev_done = cap_end_s2;
  assign cap_ev_full = cap_full_end_s2;

  always @(*) begin
    cap_state_d = cap_state_q;
    case (cap_state_q)
      UCS_TRC_CAP_IDLE: begin
        if (cap_start_s1) begin
          cap_state_d = UCS_TRC_CAP_ARMED;
        end
      end
      UCS_TRC_CAP_ARMED: begin
        if (cap_end_s2) begin
          cap_state_d = UCS_TRC_CAP_IDLE;
        end else if (trg_hit_s2) begin
          cap_state_d = UCS_TRC_CAP_POST;
        end
      end
      UCS_TRC_CAP_POST: begin
        if (cap_end_s2) begin
          cap_state_d = UCS_TRC_CAP_IDLE;
        end
      end
      default: cap_state_d = UCS_TRC_CAP_IDLE;
    endcase
  end

  // Kept entries: while armed a window of at most CAP_PRE entries slides over the circular
  // buffer; after the trigger it only grows. The start pointer plus the count is always the
  // write pointer.
  always @(*) begin
    cap_count_d = cap_count_q;
    cap_start_ptr_d = cap_start_ptr_q;
    if (cap_emit_s2) begin
      if (cap_armed && (cap_count_q == {1'b0, cfg_cap_pre})) begin
        cap_start_ptr_d = cap_start_ptr_q + CAP_PTR_ONE;
      end else begin
        cap_count_d = cap_count_q + CAP_COUNT_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_state_q      <= UCS_TRC_CAP_IDLE;
      cap_first_q      <= 1'b0;
      cap_run_rep_q    <= {REPEAT_W{1'b0}};
      cap_wr_ptr_q     <= {CAP_AW{1'b0}};
      cap_start_ptr_q  <= {CAP_AW{1'b0}};
      cap_count_q      <= {(CAP_AW + 1) {1'b0}};
      cap_trig_idx_q   <= {CAP_AW{1'b0}};
      cap_post_left_q  <= 32'd0;
      cap_post_unlim_q <= 1'b0;
      cap_wr_vld_q     <= 1'b0;
      cap_wr_addr_q    <= {CAP_AW{1'b0}};
    end else begin
      cap_state_q  <= cap_state_d;
      cap_wr_vld_q <= cap_emit_s2;
      if (cap_emit_s2) begin
        cap_wr_addr_q <= cap_wr_ptr_q;
      end
      if (cap_start_s1) begin
        cap_first_q     <= 1'b1;
        cap_wr_ptr_q    <= {CAP_AW{1'b0}};
        cap_start_ptr_q <= {CAP_AW{1'b0}};
        cap_count_q     <= {(CAP_AW + 1) {1'b0}};
        cap_trig_idx_q  <= {CAP_AW{1'b0}};
      end else begin
        if (cap_take_s2) begin
          cap_first_q <= 1'b0;
          if (cap_new_run_s2) begin
            cap_run_rep_q <= {REPEAT_W{1'b0}};
          end else begin
            cap_run_rep_q <= cap_run_rep_q + CAP_REPEAT_ONE;
          end
        end
        if (cap_emit_s2) begin
          cap_wr_ptr_q <= cap_wr_ptr_q + CAP_PTR_ONE;
        end
        cap_start_ptr_q <= cap_start_ptr_d;
        cap_count_q     <= cap_count_d;
        if (trg_hit_s2) begin
          cap_trig_idx_q <= cap_count_d[CAP_AW-1:0];
        end
      end
      // The trigger vector is the first of the CAP_POST post-trigger vectors.
      if (trg_hit_s2) begin
        cap_post_left_q  <= cfg_cap_post - CAP_POST_ONE;
        cap_post_unlim_q <= (cfg_cap_post == 32'd0);
      end else if (cap_take_s2 && cap_post) begin
        cap_post_left_q <= cap_post_left_q - CAP_POST_ONE;
      end
    end
  end

  // Data path: the open entry's vector and the word in the W stage are not reset.
  always @(posedge clk) begin
    if (cap_take_s2 && cap_new_run_s2) begin
      cap_run_vec_q <= tap_vec_s2;
    end
    if (cap_emit_s2) begin
      cap_wr_data_q <= {cap_run_rep_q, cap_run_vec_q};
    end
  end

endmodule
