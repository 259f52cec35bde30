// Routing-byte decode: selects the nibble, applies the route swap, and turns the stage-1
// bytes into per-output request vectors and a per-input high-priority vector.
// Combinational; the grant registers in the arbiters load its result at the decision.
module ucs_decode #(
    parameter integer NIBBLE_SEL    = 0,
    parameter integer ROUTE_SWAP_EN = 0
) (
    // Only the active bit and the selected nibble's priority and route bits are decoded;
    // the rest of each byte is cell payload.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [31:0] dsw_byte_s1,
    // Without the swap logic (ROUTE_SWAP_EN = 0) the stage-1 swap bit has no load.
    input  wire        dsw_route_swap_s1,
    // verilator lint_on UNUSEDSIGNAL
    output wire [15:0] dec_req_s1,
    output wire [ 3:0] dec_high_s1
);
  `include "ucs_defs.vh"

  // Bit offset of the decoded nibble inside the byte.
  localparam integer DEC_NIB_LSB = (NIBBLE_SEL != 0) ? UCS_NIBBLE_W : 0;

  // Mask XORed into every route field: requests for outputs 0 and 1 go to 2 and 3 and the
  // reverse. The swap input has no load unless the swap logic is built.
  wire [UCS_PORT_W-1:0] dec_swap_mask_s1;

  generate
    if (ROUTE_SWAP_EN != 0) begin : g_swap
      assign dec_swap_mask_s1 = dsw_route_swap_s1 ? UCS_SWAP_MASK : {UCS_PORT_W{1'b0}};
    end else begin : g_no_swap
      assign dec_swap_mask_s1 = {UCS_PORT_W{1'b0}};
    end
  endgenerate

  genvar i;
  genvar o;
  generate
    for (i = 0; i < UCS_PORTS; i = i + 1) begin : g_input
      localparam integer DEC_BYTE_LSB = i * UCS_BYTE_W;
      wire dec_active_s1 = dsw_byte_s1[DEC_BYTE_LSB+UCS_ACTIVE_BIT];
      wire dec_prio_s1 = dsw_byte_s1[DEC_BYTE_LSB+DEC_NIB_LSB+UCS_NIB_PRIO_BIT];
      wire [UCS_PORT_W-1:0] dec_route_s1 =
          dsw_byte_s1[DEC_BYTE_LSB+DEC_NIB_LSB+UCS_NIB_ROUTE_LSB+:UCS_PORT_W] ^ dec_swap_mask_s1;

      // An inactive byte is no routing byte: it neither requests nor claims priority.
      assign dec_high_s1[i] = dec_active_s1 & dec_prio_s1;

      for (o = 0; o < UCS_PORTS; o = o + 1) begin : g_output
        localparam [UCS_PORT_W-1:0] DEC_OUTPUT = o;
        assign dec_req_s1[o*UCS_PORTS+i] = dec_active_s1 & (dec_route_s1 == DEC_OUTPUT);
      end
    end
  endgenerate

endmodule
