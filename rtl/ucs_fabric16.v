// 16x16 fabric: two identical boards joined by their connectors; the second board's fronts
// have route swap strapped high so that on both boards the route field names the global back.
module ucs_fabric16 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         frame_start,
    input  wire [127:0] data_in,
    output wire [ 15:0] ack_to_input,
    output wire [127:0] data_out,
    input  wire [ 15:0] ack_from_output
);
  `include "ucs_defs.vh"

  // Connector links, named by the board that drives them.
  wire [UCS_BUS_W-1:0] fab_conn_data_0to1;
  wire [UCS_BUS_W-1:0] fab_conn_data_1to0;
  wire [UCS_PORTS-1:0] fab_conn_ack_0to1;
  wire [UCS_PORTS-1:0] fab_conn_ack_1to0;

  ucs_fabric_board u_board0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .route_swap_strap(1'b0),
      .data_in         (data_in[63:0]),
      .ack_to_input    (ack_to_input[7:0]),
      .data_out        (data_out[63:0]),
      .ack_from_output (ack_from_output[7:0]),
      .conn_data_out   (fab_conn_data_0to1),
      .conn_ack_in     (fab_conn_ack_1to0),
      .conn_data_in    (fab_conn_data_1to0),
      .conn_ack_out    (fab_conn_ack_0to1)
  );

  ucs_fabric_board u_board1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .route_swap_strap(1'b1),
      .data_in         (data_in[127:64]),
      .ack_to_input    (ack_to_input[15:8]),
      .data_out        (data_out[127:64]),
      .ack_from_output (ack_from_output[15:8]),
      .conn_data_out   (fab_conn_data_1to0),
      .conn_ack_in     (fab_conn_ack_0to1),
      .conn_data_in    (fab_conn_data_0to1),
      .conn_ack_out    (fab_conn_ack_1to0)
  );

endmodule
