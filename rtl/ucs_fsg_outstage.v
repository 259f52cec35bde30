// Output stage: per frame start output a 16-stage delay line whose stage 0 is the output
// flop. A pulse enters at the stage of the tap that travels with it, so every pulse keeps
// its own frame's tap and a tap change never moves, drops or duplicates a pulse in flight.
module ucs_fsg_outstage #(
    parameter integer NUM_OUTPUTS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     tsq_wave_q,
    input  wire [4*NUM_OUTPUTS-1:0] tsq_taps_q,
    output wire [  NUM_OUTPUTS-1:0] frame_start_out
);
  `include "ucs_fsgen_defs.vh"

  genvar out_idx;
  genvar stage_idx;
  generate
    for (out_idx = 0; out_idx < NUM_OUTPUTS; out_idx = out_idx + 1) begin : g_out
      wire [FSG_TAP_W-1:0] out_tap = tsq_taps_q[FSG_TAP_W*out_idx+:FSG_TAP_W];
      reg [FSG_TAP_STAGES-1:0] out_line_q;
      wire [FSG_TAP_STAGES-1:0] out_line_d;

      for (stage_idx = 0; stage_idx < FSG_TAP_STAGES; stage_idx = stage_idx + 1) begin : g_stage
        localparam [FSG_TAP_W-1:0] OUT_STAGE = stage_idx;
        wire out_enter = tsq_wave_q & (out_tap == OUT_STAGE);
        if (stage_idx == FSG_TAP_STAGES - 1) begin : g_top
          assign out_line_d[stage_idx] = out_enter;
        end else begin : g_shift
          assign out_line_d[stage_idx] = out_line_q[stage_idx+1] | out_enter;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_line_q <= {FSG_TAP_STAGES{1'b0}};
        end else begin
          out_line_q <= out_line_d;
        end
      end

      assign frame_start_out[out_idx] = out_line_q[0];
    end
  endgenerate

endmodule
