// Statistics of one monitored link: last arrival, minimum and maximum offset, count of
// frames with an arrival, and the sticky skew and expect errors, all updated in the commit
// cycle. A write or CLEAR in the same cycle applies first, the frame's update after it.
module ucs_fsg_lstat (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        skw_commit_q,
    input  wire        skw_snap_valid,
    input  wire [15:0] skw_snap_off,
    input  wire [ 7:0] skw_snap_byte,
    input  wire [16:0] skw_thr_q,
    input  wire [16:0] skw_hi_q,
    input  wire [15:0] skw_lo_q,
    input  wire        reg_clear,
    input  wire        reg_minmax_clr,
    input  wire        reg_count_clr,
    input  wire        reg_skew_err_clr,
    input  wire        reg_expect_err_clr,
    output wire        lst_skew_now,
    output wire        lst_expect_now,
    output reg         lst_last_valid_q,
    output reg  [15:0] lst_last_off_q,
    output reg  [ 7:0] lst_last_byte_q,
    output reg  [15:0] lst_min_q,
    output reg  [15:0] lst_max_q,
    output reg  [31:0] lst_count_q,
    output reg         lst_skew_err_q,
    output reg         lst_expect_err_q
);
  `include "ucs_fsgen_defs.vh"

  localparam [FSG_CNT_W-1:0] LST_CNT_ZERO = 0;
  localparam [FSG_CNT_W-1:0] LST_CNT_ONE = 1;

  wire                 lst_arrival;
  wire [FSG_OFF_W-1:0] lst_min_base;
  wire [FSG_OFF_W-1:0] lst_max_base;
  wire [FSG_CNT_W-1:0] lst_count_base;

  assign lst_arrival = skw_commit_q & skw_snap_valid;

  // Error conditions of this frame: later than earliest + SKEW_TOL, outside the expected
  // window [EXPECT - EXPECT_TOL, EXPECT + EXPECT_TOL].
  assign lst_skew_now = lst_arrival & ({1'b0, skw_snap_off} > skw_thr_q);
  assign lst_expect_now = lst_arrival & (({1'b0, skw_snap_off} > skw_hi_q) | (skw_snap_off < skw_lo_q));

  assign lst_min_base = (reg_clear | reg_minmax_clr) ? FSG_OFF_NONE_MIN : lst_min_q;
  assign lst_max_base = (reg_clear | reg_minmax_clr) ? FSG_OFF_NONE_MAX : lst_max_q;
  assign lst_count_base = (reg_clear | reg_count_clr) ? LST_CNT_ZERO : lst_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_last_valid_q <= 1'b0;
      lst_last_off_q   <= {FSG_OFF_W{1'b0}};
      lst_last_byte_q  <= {FSG_BYTE_W{1'b0}};
    end else if (skw_commit_q) begin
      lst_last_valid_q <= skw_snap_valid;
      lst_last_off_q   <= skw_snap_off;
      lst_last_byte_q  <= skw_snap_byte;
    end else if (reg_clear) begin
      lst_last_valid_q <= 1'b0;
      lst_last_off_q   <= {FSG_OFF_W{1'b0}};
      lst_last_byte_q  <= {FSG_BYTE_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_min_q        <= FSG_OFF_NONE_MIN;
      lst_max_q        <= FSG_OFF_NONE_MAX;
      lst_count_q      <= LST_CNT_ZERO;
      lst_skew_err_q   <= 1'b0;
      lst_expect_err_q <= 1'b0;
    end else begin
      lst_min_q <= (lst_arrival && (skw_snap_off < lst_min_base)) ? skw_snap_off : lst_min_base;
      lst_max_q <= (lst_arrival && (skw_snap_off > lst_max_base)) ? skw_snap_off : lst_max_base;
      lst_count_q <= (lst_arrival && (lst_count_base != FSG_CNT_MAX)) ?
          lst_count_base + LST_CNT_ONE : lst_count_base;
      lst_skew_err_q <= (lst_skew_err_q & ~(reg_clear | reg_skew_err_clr)) | lst_skew_now;
      lst_expect_err_q <= (lst_expect_err_q & ~(reg_clear | reg_expect_err_clr)) | lst_expect_now;
    end
  end

endmodule
