// Bound checker of the data switch: input register, zero-filling mux and output register.
// Expected bytes are the pins' own history, selected by the grant and window enable that
// the unit saw; the arbiter and timing checkers prove those two correct.
module ucs_dataswitch_chk #(
    parameter integer STRIP_ROUTE   = 1,
    parameter integer ROUTE_SWAP_EN = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] data_in,
    input logic        route_swap,
    input logic [15:0] arb_grant_q,
    input logic        tim_data_en_q,
    input logic [31:0] dsw_byte_s1,
    input logic [ 3:0] dsw_active_s1,
    input logic        dsw_route_swap_s1,
    input logic [31:0] data_out
);
  `include "ucs_defs.vh"

  // Pin history as sampled: _q1 one edge ago, _q2 two, _q3 three.
  logic [  UCS_BUS_W-1:0] dsw_chk_din_q1;
  logic [  UCS_BUS_W-1:0] dsw_chk_din_q2;
  logic [  UCS_BUS_W-1:0] dsw_chk_din_q3;
  logic                   dsw_chk_swap_q1;
  logic                   dsw_chk_out_of_reset_q;  // low at the first edge after a reset
  logic                   dsw_chk_en_q1;
  logic [UCS_GRANT_W-1:0] dsw_chk_grant_q1;
  logic [            1:0] dsw_chk_hist_q;  // edges of history, saturating at 3
  logic                   dsw_chk_armed;
  logic [  UCS_BUS_W-1:0] dsw_chk_src;
  logic [  UCS_BUS_W-1:0] dsw_chk_exp_out;

  // History is empty at power-up in every run.
  initial begin
    dsw_chk_hist_q         = 2'd0;
    dsw_chk_out_of_reset_q = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dsw_chk_out_of_reset_q <= 1'b0;
    else dsw_chk_out_of_reset_q <= 1'b1;
  end

  // Sampled every edge, in reset too: the relation below reads what the registers saw.
  always @(posedge clk) begin
    dsw_chk_din_q1   <= data_in;
    dsw_chk_din_q2   <= dsw_chk_din_q1;
    dsw_chk_din_q3   <= dsw_chk_din_q2;
    dsw_chk_swap_q1  <= route_swap;
    dsw_chk_en_q1    <= tim_data_en_q;
    dsw_chk_grant_q1 <= arb_grant_q;
    if (dsw_chk_hist_q != 2'd3) dsw_chk_hist_q <= dsw_chk_hist_q + 2'd1;
  end

  assign dsw_chk_armed = (dsw_chk_hist_q == 2'd3);
  assign dsw_chk_src   = (STRIP_ROUTE != 0) ? dsw_chk_din_q2 : dsw_chk_din_q3;

  // Zero-filling AND-OR selection of the byte of the granted input, per output.
  always_comb begin
    dsw_chk_exp_out = '0;
    for (int out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin
      for (int in_idx = 0; in_idx < UCS_PORTS; in_idx++) begin
        if (dsw_chk_en_q1 && dsw_chk_grant_q1[out_idx*UCS_PORTS+in_idx]) begin
          dsw_chk_exp_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W] =
              dsw_chk_exp_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W] |
              dsw_chk_src[in_idx*UCS_BYTE_W+:UCS_BYTE_W];
        end
      end
    end
  end

  // History checks pause after a reset pulse that no edge sampled.
  logic dsw_chk_history_ok;
  ucs_chk_pulse_guard u_dsw_pulse_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_history_ok(dsw_chk_history_ok)
  );

  default clocking dsw_chk_cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset at the clock only to switch themselves off; the
  // reset-state check keeps its own condition, without the pulse guard.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n || !dsw_chk_armed || !dsw_chk_history_ok);

  // The reset state, as the first edge after a reset samples it.
  a_dsw_reset :
  assert property (disable iff (!rst_n || !dsw_chk_armed) !dsw_chk_out_of_reset_q |-> data_out == '0)
  else $error("data outputs not 0x00 after reset");
  // verilator lint_on SYNCASYNCNET

  a_dsw_input_reg :
  assert property (dsw_chk_out_of_reset_q |-> dsw_byte_s1 == dsw_chk_din_q1)
  else $error("stage-1 bytes do not hold the data inputs of one edge ago");

  a_dsw_active_bits :
  assert property (dsw_active_s1 == {
    dsw_byte_s1[3*UCS_BYTE_W+UCS_ACTIVE_BIT],
    dsw_byte_s1[2*UCS_BYTE_W+UCS_ACTIVE_BIT],
    dsw_byte_s1[1*UCS_BYTE_W+UCS_ACTIVE_BIT],
    dsw_byte_s1[UCS_ACTIVE_BIT]
  })
  else $error("stage-1 active bits are not bit 0 of the stage-1 bytes");

  a_dsw_swap_reg :
  assert property (dsw_chk_out_of_reset_q |->
                   dsw_route_swap_s1 == ((ROUTE_SWAP_EN != 0) ? dsw_chk_swap_q1 : 1'b0))
  else $error("stage-1 swap bit wrong");

  a_dsw_zero_outside_window :
  assert property (!dsw_chk_en_q1 |-> data_out == '0)
  else $error("data output not 0x00 outside the data window: %h", data_out);

  for (genvar out_idx = 0; out_idx < UCS_PORTS; out_idx++) begin : g_out
    a_dsw_zero_without_grant :
    assert property (!(|dsw_chk_grant_q1[out_idx*UCS_PORTS+:UCS_PORTS]) |->
                     data_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W] == UCS_IDLE_BYTE)
    else $error("output %0d not 0x00 without a grant", out_idx);

    a_dsw_granted_byte :
    assert property (data_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W] ==
                     dsw_chk_exp_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W])
    else
      $error(
          "output %0d carries %h, expected %h",
          out_idx,
          data_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W],
          dsw_chk_exp_out[out_idx*UCS_BYTE_W+:UCS_BYTE_W]
      );
  end
endmodule
