// Fairisle 4x4 switching element: frame-start delay, frame timing, routing-byte decode,
// one arbiter per output, data switch and acknowledgement unit. Wiring and parameters only.
module ucs_element #(
    parameter integer FS_DELAY      = 0,
    parameter integer NIBBLE_SEL    = 0,
    parameter integer STRIP_ROUTE   = 1,
    parameter integer ROUTE_SWAP_EN = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        frame_start,
    input  wire [31:0] data_in,
    input  wire        route_swap,
    input  wire [ 3:0] ack_from_output,
    output wire [31:0] data_out,
    output wire [ 3:0] ack_to_input
);
  `include "ucs_defs.vh"

  wire                   fsd_frame_start_dly;
  wire                   tim_decide_s1;
  wire                   tim_commit_s1;
  wire                   tim_data_en_q;
  wire                   tim_ack_en_q;
  wire [  UCS_BUS_W-1:0] dsw_byte_s1;
  wire [  UCS_PORTS-1:0] dsw_active_s1;
  wire                   dsw_route_swap_s1;
  wire [UCS_GRANT_W-1:0] dec_req_s1;
  wire [  UCS_PORTS-1:0] dec_high_s1;
  // Grant matrix, bit 4*o+i: input i holds output o.
  wire [UCS_GRANT_W-1:0] arb_grant_q;
  // The datapath reads the one-hot grants themselves; the per-output valid flags are kept as
  // named nets for the bound checkers and for waveform debug.
  // verilator lint_off UNUSEDSIGNAL
  wire [  UCS_PORTS-1:0] arb_grant_valid_q;
  // verilator lint_on UNUSEDSIGNAL

  ucs_fs_delay #(
      .FS_DELAY(FS_DELAY)
  ) u_fs_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_start        (frame_start),
      .fsd_frame_start_dly(fsd_frame_start_dly)
  );

  ucs_timing #(
      .STRIP_ROUTE(STRIP_ROUTE)
  ) u_timing (
      .clk                (clk),
      .rst_n              (rst_n),
      .fsd_frame_start_dly(fsd_frame_start_dly),
      .dsw_active_s1      (dsw_active_s1),
      .tim_decide_s1      (tim_decide_s1),
      .tim_commit_s1      (tim_commit_s1),
      .tim_data_en_q      (tim_data_en_q),
      .tim_ack_en_q       (tim_ack_en_q)
  );

  ucs_decode #(
      .NIBBLE_SEL   (NIBBLE_SEL),
      .ROUTE_SWAP_EN(ROUTE_SWAP_EN)
  ) u_decode (
      .dsw_byte_s1      (dsw_byte_s1),
      .dsw_route_swap_s1(dsw_route_swap_s1),
      .dec_req_s1       (dec_req_s1),
      .dec_high_s1      (dec_high_s1)
  );

  // One arbiter per output; its request slice and its grant share the matrix layout.
  genvar o;
  generate
    for (o = 0; o < UCS_PORTS; o = o + 1) begin : g_arbiter
      ucs_arbiter u_arbiter (
          .clk              (clk),
          .rst_n            (rst_n),
          .dec_req_s1       (dec_req_s1[o*UCS_PORTS+:UCS_PORTS]),
          .dec_high_s1      (dec_high_s1),
          .tim_decide_s1    (tim_decide_s1),
          .tim_commit_s1    (tim_commit_s1),
          .arb_grant_q      (arb_grant_q[o*UCS_PORTS+:UCS_PORTS]),
          .arb_grant_valid_q(arb_grant_valid_q[o])
      );
    end
  endgenerate

  ucs_dataswitch #(
      .STRIP_ROUTE  (STRIP_ROUTE),
      .ROUTE_SWAP_EN(ROUTE_SWAP_EN)
  ) u_dataswitch (
      .clk              (clk),
      .rst_n            (rst_n),
      .data_in          (data_in),
      .route_swap       (route_swap),
      .arb_grant_q      (arb_grant_q),
      .tim_data_en_q    (tim_data_en_q),
      .dsw_byte_s1      (dsw_byte_s1),
      .dsw_active_s1    (dsw_active_s1),
      .dsw_route_swap_s1(dsw_route_swap_s1),
      .data_out         (data_out)
  );

  ucs_ack u_ack (
      .clk            (clk),
      .rst_n          (rst_n),
      .ack_from_output(ack_from_output),
      .arb_grant_q    (arb_grant_q),
      .tim_ack_en_q   (tim_ack_en_q),
      .ack_to_input   (ack_to_input)
  );

endmodule
