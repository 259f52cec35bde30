// Capture trigger: the masked pattern match is made on the S1 vector and registered; in S2 the
// trigger decision for the vector the coder takes while armed: immediate, Nth frame start,
// pattern, or a software command, which forces the trigger whatever the kind.
module ucs_trc_trig (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [73:0] tap_vec_s1,
    input  wire [73:0] tap_vec_s2,
    input  wire [ 1:0] cfg_cap_kind,
    input  wire [73:0] cfg_cap_pattern,
    input  wire [73:0] cfg_cap_mask,
    input  wire [31:0] cfg_cap_trig_n,
    input  wire        cap_start_s1,
    input  wire        cap_armed_s2,
    input  wire        cap_first_q,
    input  wire        cap_soft_s2,
    output wire        trg_hit_s2
);
  `include "ucs_trace_defs.vh"

  localparam [31:0] TRG_COUNT_ONE = 32'd1;

  reg         trg_match_s2;
  reg  [31:0] trg_fs_left_q;
  wire        trg_fs_s2;
  wire        trg_nth_s2;
  reg         trg_kind_hit_s2;

  // Pattern compare on S1: 74-bit XOR, mask and OR tree; only the flag crosses to S2.
  always @(posedge clk) begin
    trg_match_s2 <= ~|((tap_vec_s1 ^ cfg_cap_pattern) & cfg_cap_mask);
  end

  assign trg_fs_s2  = tap_vec_s2[UCS_TRC_FS_BIT];
  assign trg_nth_s2 = trg_fs_s2 & (trg_fs_left_q == TRG_COUNT_ONE);

  // Frame starts still to come before the trigger; loaded by the start, counted while armed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_fs_left_q <= TRG_COUNT_ONE;
    end else if (cap_start_s1) begin
      trg_fs_left_q <= cfg_cap_trig_n;
    end else if (cap_armed_s2 && trg_fs_s2) begin
      trg_fs_left_q <= trg_fs_left_q - TRG_COUNT_ONE;
    end
  end

  always @(*) begin
    case (cfg_cap_kind)
      UCS_TRC_KIND_IMM:     trg_kind_hit_s2 = cap_first_q;
      UCS_TRC_KIND_NTH_FS:  trg_kind_hit_s2 = trg_nth_s2;
      UCS_TRC_KIND_PATTERN: trg_kind_hit_s2 = trg_match_s2;
      default:              trg_kind_hit_s2 = 1'b0;
    endcase
  end

  assign trg_hit_s2 = cap_armed_s2 & (trg_kind_hit_s2 | cap_soft_s2);

endmodule
