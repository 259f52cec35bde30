// Acknowledgement unit: each input receives the acknowledgement of the output it holds,
// gated by the ack window; registered in and out so that every ack pin meets a flop.
module ucs_ack (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 3:0] ack_from_output,
    input  wire [15:0] arb_grant_q,
    input  wire        tim_ack_en_q,
    output reg  [ 3:0] ack_to_input
);
  `include "ucs_defs.vh"

  reg [UCS_PORTS-1:0] ack_from_output_s1;
  reg [UCS_PORTS-1:0] ack_to_input_d;

  // Acknowledgements are handshake control, so their input flops are reset like all control
  // state, even though the window gate already masks them outside the ack window.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_from_output_s1 <= {UCS_PORTS{1'b0}};
    end else begin
      ack_from_output_s1 <= ack_from_output;
    end
  end

  // Per-input select of the won output: the grant matrix is one-hot per output, so an input
  // that holds no output, or a loser, sees a negative acknowledgement.
  integer i;
  integer o;
  always @(*) begin
    ack_to_input_d = {UCS_PORTS{1'b0}};
    for (i = 0; i < UCS_PORTS; i = i + 1) begin
      for (o = 0; o < UCS_PORTS; o = o + 1) begin
        ack_to_input_d[i] = ack_to_input_d[i]
            | (arb_grant_q[o*UCS_PORTS+i] & ack_from_output_s1[o]);
      end
      ack_to_input_d[i] = ack_to_input_d[i] & tim_ack_en_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_to_input <= {UCS_PORTS{1'b0}};
    end else begin
      ack_to_input <= ack_to_input_d;
    end
  end

endmodule
