// Frame start delay line: FS_DELAY flops in series, a plain wire when FS_DELAY is 0.
// Front and back elements of the fabric delay the shared frame start by different amounts
// so that each element's frame lines up with the data that reaches it.
module ucs_fs_delay #(
    parameter integer FS_DELAY = 0
) (
    // At FS_DELAY = 0 the delay line is a wire, so clock and reset have no load there.
    // verilator lint_off UNUSEDSIGNAL
    input  wire clk,
    input  wire rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  wire frame_start,
    output wire fsd_frame_start_dly
);
  generate
    if (FS_DELAY == 0) begin : g_wire
      assign fsd_frame_start_dly = frame_start;
    end else begin : g_line
      // Bit k holds frame_start delayed by k+1 cycles.
      reg  [FS_DELAY-1:0] fsd_line_q;
      // Taps of the line: tap 0 is the input, tap k the output of flop k; one expression
      // shifts a line of any length, and the last tap is the delayed frame start.
      wire [  FS_DELAY:0] fsd_line_d = {fsd_line_q, frame_start};

      // Reset clears the line so that no stale frame start appears after reset.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fsd_line_q <= {FS_DELAY{1'b0}};
        end else begin
          fsd_line_q <= fsd_line_d[FS_DELAY-1:0];
        end
      end

      assign fsd_frame_start_dly = fsd_line_d[FS_DELAY];
    end
  endgenerate

endmodule
