// Arrival detector of one monitored link: input flop, the active bit at the frame-start
// edge, and the offset and byte of the first edge with the active bit high after it. The
// frame-start edge itself is excluded, as in the element's ta.
module ucs_fsg_arrival (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] link_data,
    input  wire        tmr_meas_fs_q,
    input  wire        tmr_meas_win_q,
    input  wire [15:0] tmr_meas_pos_q,
    output reg         arr_valid_q,
    output reg  [15:0] arr_off_q,
    output reg  [ 7:0] arr_byte_q,
    output reg         arr_edge_q
);
  `include "ucs_fsgen_defs.vh"

  reg  [FSG_BYTE_W-1:0] arr_link_s1;
  wire                  arr_active_s1;
  wire                  arr_first_s1;

  // The link pin reaches logic only through this flop: cycle c holds link_data(c).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_link_s1 <= {FSG_BYTE_W{1'b0}};
    end else begin
      arr_link_s1 <= link_data;
    end
  end

  assign arr_active_s1 = arr_link_s1[0];
  // A level, not an edge: a link still high from the ending frame arrives at offset 1.
  assign arr_first_s1  = tmr_meas_win_q & arr_active_s1 & ~arr_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_q <= 1'b0;
      arr_off_q   <= {FSG_OFF_W{1'b0}};
      arr_byte_q  <= {FSG_BYTE_W{1'b0}};
      arr_edge_q  <= 1'b0;
    end else if (tmr_meas_fs_q) begin
      arr_valid_q <= 1'b0;
      arr_off_q   <= {FSG_OFF_W{1'b0}};
      arr_byte_q  <= {FSG_BYTE_W{1'b0}};
      arr_edge_q  <= arr_active_s1;
    end else if (arr_first_s1) begin
      arr_valid_q <= 1'b1;
      arr_off_q   <= tmr_meas_pos_q;
      arr_byte_q  <= arr_link_s1;
    end
  end

endmodule
