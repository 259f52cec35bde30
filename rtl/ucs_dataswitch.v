// Data switch of the switching element: input register, forward register when the routing
// byte is kept, zero-filling AND-OR crossbar gated by the data window, output register.
module ucs_dataswitch #(
    parameter integer STRIP_ROUTE   = 1,
    parameter integer ROUTE_SWAP_EN = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] data_in,
    input  wire        route_swap,
    input  wire [15:0] arb_grant_q,
    input  wire        tim_data_en_q,
    output reg  [31:0] dsw_byte_s1,
    output wire [ 3:0] dsw_active_s1,
    output wire        dsw_route_swap_s1,
    output reg  [31:0] data_out
);
  `include "ucs_defs.vh"

  // Crossbar inputs (crossbar stage): the stage-1 bytes if stripping, else the forward register.
  wire [  UCS_BUS_W-1:0] dsw_mux_byte_s2;
  // Grants qualified by the data window; outside it every output carries the idle byte.
  wire [UCS_GRANT_W-1:0] dsw_select_s2;
  reg  [  UCS_BUS_W-1:0] data_out_d;

  // Pure data: nothing decides on these bytes before the frame FSM has seen a frame start,
  // so the input register needs no reset.
  always @(posedge clk) begin
    dsw_byte_s1 <= data_in;
  end

  genvar k;
  generate
    for (k = 0; k < UCS_PORTS; k = k + 1) begin : g_active
      assign dsw_active_s1[k] = dsw_byte_s1[k*UCS_BYTE_W+UCS_ACTIVE_BIT];
    end
  endgenerate

  generate
    if (ROUTE_SWAP_EN != 0) begin : g_swap
      // The swap pin is sampled with the routing bytes, so it gets the same input stage.
      reg dsw_swap_flop_s1;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dsw_swap_flop_s1 <= 1'b0;
        end else begin
          dsw_swap_flop_s1 <= route_swap;
        end
      end
      assign dsw_route_swap_s1 = dsw_swap_flop_s1;
    end else begin : g_no_swap
      // Without the swap logic the pin stays on the port list for a uniform pinout but has no load.
      // verilator lint_off UNUSEDSIGNAL
      wire dsw_swap_unused = route_swap;
      // verilator lint_on UNUSEDSIGNAL
      assign dsw_route_swap_s1 = 1'b0;
    end
  endgenerate

  generate
    if (STRIP_ROUTE != 0) begin : g_strip
      assign dsw_mux_byte_s2 = dsw_byte_s1;
    end else begin : g_forward
      // One more cycle of data latency lets the routing byte itself reach the output once the
      // grant is ready; the crossbar stays behind this register because the grant is loaded at
      // ta+1. Pure data, so not reset.
      reg [UCS_BUS_W-1:0] dsw_byte_s2;
      always @(posedge clk) begin
        dsw_byte_s2 <= dsw_byte_s1;
      end
      assign dsw_mux_byte_s2 = dsw_byte_s2;
    end
  endgenerate

  assign dsw_select_s2 = arb_grant_q & {UCS_GRANT_W{tim_data_en_q}};

  // AND-OR crossbar: the grant matrix is one-hot per output, so OR-ing the gated bytes selects
  // the winner and yields the idle byte where no input holds the output.
  integer o;
  integer i;
  always @(*) begin
    data_out_d = {UCS_PORTS{UCS_IDLE_BYTE}};
    for (o = 0; o < UCS_PORTS; o = o + 1) begin
      for (i = 0; i < UCS_PORTS; i = i + 1) begin
        data_out_d[o*UCS_BYTE_W+:UCS_BYTE_W] = data_out_d[o*UCS_BYTE_W+:UCS_BYTE_W]
            | ({UCS_BYTE_W{dsw_select_s2[o*UCS_PORTS+i]}} & dsw_mux_byte_s2[i*UCS_BYTE_W+:UCS_BYTE_W]);
      end
    end
  end

  // Output register: every data pin is driven straight from a flop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_out <= {UCS_PORTS{UCS_IDLE_BYTE}};
    end else begin
      data_out <= data_out_d;
    end
  end

endmodule
