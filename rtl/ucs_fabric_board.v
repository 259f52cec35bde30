// One board of the 16x16 fabric: two front elements that forward the routing byte and two
// back elements that strip it, with the cross-board links on the board connector.
module ucs_fabric_board (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        frame_start,
    input  wire        route_swap_strap,
    input  wire [63:0] data_in,
    output wire [ 7:0] ack_to_input,
    output wire [63:0] data_out,
    input  wire [ 7:0] ack_from_output,
    output wire [31:0] conn_data_out,
    input  wire [ 3:0] conn_ack_in,
    input  wire [31:0] conn_data_in,
    output wire [ 3:0] conn_ack_out
);
  `include "ucs_defs.vh"

  // Elements per row on one board, and the links per element that stay on the board.
  localparam integer FBD_ROW_ELEMENTS = 2;
  localparam integer FBD_LOCAL_LINKS = 2;

  // Front elements read the first nibble and forward the routing byte to the backs.
  localparam integer FBD_FRONT_FS_DELAY = UCS_FS_DELAY_FRONT;
  localparam integer FBD_FRONT_NIBBLE_SEL = UCS_NIBBLE_FIRST;
  localparam integer FBD_FRONT_STRIP_ROUTE = 0;
  localparam integer FBD_FRONT_ROUTE_SWAP_EN = 1;

  // The backs start their frame later by exactly the front's data latency.
  localparam integer FBD_BACK_FS_DELAY = UCS_FS_DELAY_BACK;

  // Back elements read the second nibble and strip the routing byte.
  localparam integer FBD_BACK_NIBBLE_SEL = UCS_NIBBLE_SECOND;
  localparam integer FBD_BACK_STRIP_ROUTE = 1;
  localparam integer FBD_BACK_ROUTE_SWAP_EN = 0;

  // Element-side buses, one 32-bit or 4-bit group per element, element e at group e.
  wire [FBD_ROW_ELEMENTS*UCS_BUS_W-1:0] fbd_front_data_out;
  wire [FBD_ROW_ELEMENTS*UCS_PORTS-1:0] fbd_front_ack_from_output;
  wire [FBD_ROW_ELEMENTS*UCS_BUS_W-1:0] fbd_back_data_in;
  wire [FBD_ROW_ELEMENTS*UCS_PORTS-1:0] fbd_back_ack_to_input;

  genvar f;
  genvar b;
  genvar j;
  generate
    for (f = 0; f < FBD_ROW_ELEMENTS; f = f + 1) begin : g_front
      ucs_element #(
          .FS_DELAY     (FBD_FRONT_FS_DELAY),
          .NIBBLE_SEL   (FBD_FRONT_NIBBLE_SEL),
          .STRIP_ROUTE  (FBD_FRONT_STRIP_ROUTE),
          .ROUTE_SWAP_EN(FBD_FRONT_ROUTE_SWAP_EN)
      ) u_element (
          .clk            (clk),
          .rst_n          (rst_n),
          .frame_start    (frame_start),
          .data_in        (data_in[f*UCS_BUS_W+:UCS_BUS_W]),
          .route_swap     (route_swap_strap),
          .ack_from_output(fbd_front_ack_from_output[f*UCS_PORTS+:UCS_PORTS]),
          .data_out       (fbd_front_data_out[f*UCS_BUS_W+:UCS_BUS_W]),
          .ack_to_input   (ack_to_input[f*UCS_PORTS+:UCS_PORTS])
      );
    end

    for (b = 0; b < FBD_ROW_ELEMENTS; b = b + 1) begin : g_back
      ucs_element #(
          .FS_DELAY     (FBD_BACK_FS_DELAY),
          .NIBBLE_SEL   (FBD_BACK_NIBBLE_SEL),
          .STRIP_ROUTE  (FBD_BACK_STRIP_ROUTE),
          .ROUTE_SWAP_EN(FBD_BACK_ROUTE_SWAP_EN)
      ) u_element (
          .clk            (clk),
          .rst_n          (rst_n),
          .frame_start    (frame_start),
          .data_in        (fbd_back_data_in[b*UCS_BUS_W+:UCS_BUS_W]),
          .route_swap     (1'b0),
          .ack_from_output(ack_from_output[b*UCS_PORTS+:UCS_PORTS]),
          .data_out       (data_out[b*UCS_BUS_W+:UCS_BUS_W]),
          .ack_to_input   (fbd_back_ack_to_input[b*UCS_PORTS+:UCS_PORTS])
      );
    end

    // Front f output b goes to on-board back b input f; front f output 2+b leaves on
    // connector link 2f+b. The acknowledgements run the same links backwards.
    for (f = 0; f < FBD_ROW_ELEMENTS; f = f + 1) begin : g_front_link
      for (b = 0; b < FBD_LOCAL_LINKS; b = b + 1) begin : g_link
        assign fbd_back_data_in[b*UCS_BUS_W+f*UCS_BYTE_W+:UCS_BYTE_W] =
            fbd_front_data_out[f*UCS_BUS_W+b*UCS_BYTE_W+:UCS_BYTE_W];
        assign fbd_front_ack_from_output[f*UCS_PORTS+b] = fbd_back_ack_to_input[b*UCS_PORTS+f];
        assign conn_data_out[(f*FBD_LOCAL_LINKS+b)*UCS_BYTE_W+:UCS_BYTE_W] =
            fbd_front_data_out[f*UCS_BUS_W+(FBD_LOCAL_LINKS+b)*UCS_BYTE_W+:UCS_BYTE_W];
        assign fbd_front_ack_from_output[f*UCS_PORTS+FBD_LOCAL_LINKS+b] =
            conn_ack_in[f*FBD_LOCAL_LINKS+b];
      end
    end

    // Connector link 2j+b comes from the other board's front j and enters back b at input 2+j.
    for (j = 0; j < FBD_ROW_ELEMENTS; j = j + 1) begin : g_conn_link
      for (b = 0; b < FBD_LOCAL_LINKS; b = b + 1) begin : g_link
        assign fbd_back_data_in[b*UCS_BUS_W+(FBD_LOCAL_LINKS+j)*UCS_BYTE_W+:UCS_BYTE_W] =
            conn_data_in[(j*FBD_LOCAL_LINKS+b)*UCS_BYTE_W+:UCS_BYTE_W];
        assign conn_ack_out[j*FBD_LOCAL_LINKS+b] =
            fbd_back_ack_to_input[b*UCS_PORTS+FBD_LOCAL_LINKS+j];
      end
    end
  endgenerate

endmodule
