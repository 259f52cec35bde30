// Equivalence wrapper: a front-variant switching element with its route-swap pin tied low.
// Built once with the swap logic (ROUTE_SWAP_EN = 1) and once without it; the element itself
// is instantiated unchanged.
module ucs_swap_tieoff_wrap #(
    parameter integer ROUTE_SWAP_EN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        frame_start,
    input  wire [31:0] data_in,
    input  wire [ 3:0] ack_from_output,
    output wire [31:0] data_out,
    output wire [ 3:0] ack_to_input
);
  ucs_element #(
      .FS_DELAY     (5),
      .NIBBLE_SEL   (0),
      .STRIP_ROUTE  (0),
      .ROUTE_SWAP_EN(ROUTE_SWAP_EN)
  ) u_element (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .data_in        (data_in),
      .route_swap     (1'b0),
      .ack_from_output(ack_from_output),
      .data_out       (data_out),
      .ack_to_input   (ack_to_input)
  );
endmodule
