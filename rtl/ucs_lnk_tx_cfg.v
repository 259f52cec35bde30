// Fabric-link transmitter settings: three register stages from the cfg_* pins to the values
// the transmitter acts on, with the validity check (launch point, frame-too-short, ACK window)
// split so that each stage holds one add or one compare. Everything downstream sees the pins
// of three edges earlier; stages that saw reset mark their settings absent.
module ucs_lnk_tx_cfg (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_deploy,
    input  wire [ 7:0] cfg_launch,
    input  wire [ 7:0] cfg_ack,
    input  wire [15:0] cfg_frame_len,
    input  wire [ 7:0] cfg_retry_limit,
    output reg         lnk_tx_cfg_valid_s3,
    output reg         lnk_tx_cfg_err,
    output reg         lnk_tx_deploy_s3,
    output reg  [ 7:0] lnk_tx_launch_m1_s3,
    output reg         lnk_tx_launch_is1_s3,
    output reg         lnk_tx_launch_is2_s3,
    output reg  [ 5:0] lnk_tx_ack_s3,
    output reg  [ 7:0] lnk_tx_limit_s3,
    output reg         lnk_tx_limited_s3
);
  `include "ucs_defs.vh"
  `include "ucs_lnk_defs.vh"

  localparam integer CFG_NEED_W = UCS_LNK_LAUNCH_W + 1;
  // Cell span less the deployment's element frame-start delay: LAUNCH + this <= frame length
  localparam integer CFG_SPAN_ELEMENT_I = UCS_LNK_CELL_SPAN - UCS_LNK_FS_DELAY_ELEMENT;
  localparam integer CFG_SPAN_FABRIC_I = UCS_LNK_CELL_SPAN - UCS_LNK_FS_DELAY_FABRIC;
  localparam [CFG_NEED_W-1:0] CFG_SPAN_ELEMENT = CFG_SPAN_ELEMENT_I[CFG_NEED_W-1:0];
  localparam [CFG_NEED_W-1:0] CFG_SPAN_FABRIC = CFG_SPAN_FABRIC_I[CFG_NEED_W-1:0];
  // The routing byte must come after the element's delayed frame start: LAUNCH >= D + 1
  localparam integer CFG_LAUNCH_MIN_ELEMENT_I = UCS_LNK_FS_DELAY_ELEMENT + 1;
  localparam integer CFG_LAUNCH_MIN_FABRIC_I = UCS_LNK_FS_DELAY_FABRIC + 1;
  localparam [UCS_LNK_LAUNCH_W-1:0] CFG_LAUNCH_MIN_ELEMENT =
      CFG_LAUNCH_MIN_ELEMENT_I[UCS_LNK_LAUNCH_W-1:0];
  localparam [UCS_LNK_LAUNCH_W-1:0] CFG_LAUNCH_MIN_FABRIC =
      CFG_LAUNCH_MIN_FABRIC_I[UCS_LNK_LAUNCH_W-1:0];
  localparam [UCS_LNK_LAUNCH_W-1:0] CFG_LAUNCH_ZERO = 8'd0;
  localparam [UCS_LNK_LAUNCH_W-1:0] CFG_LAUNCH_ONE = 8'd1;
  localparam [UCS_LNK_LAUNCH_W-1:0] CFG_LAUNCH_TWO = 8'd2;
  localparam [UCS_LNK_RETRY_W-1:0] CFG_LIMIT_NONE = 8'd0;

  // Stage 1: the pins
  reg                            lnk_cfg_live_s1;
  reg                            lnk_cfg_deploy_s1;
  reg  [   UCS_LNK_LAUNCH_W-1:0] lnk_cfg_launch_s1;
  reg  [      UCS_LNK_ACK_W-1:0] lnk_cfg_ack_s1;
  reg  [UCS_LNK_FRAME_LEN_W-1:0] lnk_cfg_frame_len_s1;
  reg  [    UCS_LNK_RETRY_W-1:0] lnk_cfg_limit_s1;
  // Stage 2: the span the frame must hold, the launch and ACK range checks
  reg                            lnk_cfg_live_s2;
  reg                            lnk_cfg_deploy_s2;
  reg  [   UCS_LNK_LAUNCH_W-1:0] lnk_cfg_launch_s2;
  reg  [      UCS_LNK_IDX_W-1:0] lnk_cfg_ack_s2;
  reg  [UCS_LNK_FRAME_LEN_W-1:0] lnk_cfg_frame_len_s2;
  reg  [    UCS_LNK_RETRY_W-1:0] lnk_cfg_limit_s2;
  reg  [         CFG_NEED_W-1:0] lnk_cfg_need_s2;
  reg                            lnk_cfg_launch_ok_s2;
  reg                            lnk_cfg_ack_ok_s2;
  wire                           lnk_cfg_fabric_s1;
  wire [         CFG_NEED_W-1:0] lnk_cfg_need_s1;
  wire                           lnk_cfg_launch_ok_s1;
  wire                           lnk_cfg_ack_ok_s1;
  wire                           lnk_cfg_fit_s2;
  wire                           lnk_cfg_ok_s2;
  wire [   UCS_LNK_LAUNCH_W-1:0] lnk_cfg_launch_m1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_cfg_live_s1      <= 1'b0;
      lnk_cfg_deploy_s1    <= UCS_LNK_DEP_ELEMENT;
      lnk_cfg_launch_s1    <= CFG_LAUNCH_ZERO;
      lnk_cfg_ack_s1       <= {UCS_LNK_ACK_W{1'b0}};
      lnk_cfg_frame_len_s1 <= {UCS_LNK_FRAME_LEN_W{1'b0}};
      lnk_cfg_limit_s1     <= CFG_LIMIT_NONE;
    end else begin
      lnk_cfg_live_s1      <= 1'b1;
      lnk_cfg_deploy_s1    <= cfg_deploy;
      lnk_cfg_launch_s1    <= cfg_launch;
      lnk_cfg_ack_s1       <= cfg_ack;
      lnk_cfg_frame_len_s1 <= cfg_frame_len;
      lnk_cfg_limit_s1     <= cfg_retry_limit;
    end
  end

  assign lnk_cfg_fabric_s1 = (lnk_cfg_deploy_s1 == UCS_LNK_DEP_FABRIC);
  assign lnk_cfg_need_s1 = {1'b0, lnk_cfg_launch_s1} +
      (lnk_cfg_fabric_s1 ? CFG_SPAN_FABRIC : CFG_SPAN_ELEMENT);
  assign lnk_cfg_launch_ok_s1 = lnk_cfg_fabric_s1 ? (lnk_cfg_launch_s1 >= CFG_LAUNCH_MIN_FABRIC) :
      (lnk_cfg_launch_s1 >= CFG_LAUNCH_MIN_ELEMENT);
  assign lnk_cfg_ack_ok_s1 = (lnk_cfg_ack_s1 <= UCS_LNK_ACK_MAX) &&
      (lnk_cfg_fabric_s1 ? (lnk_cfg_ack_s1 >= UCS_LNK_ACK_MIN_FABRIC) :
                           (lnk_cfg_ack_s1 >= UCS_LNK_ACK_MIN_ELEMENT));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_cfg_live_s2      <= 1'b0;
      lnk_cfg_deploy_s2    <= UCS_LNK_DEP_ELEMENT;
      lnk_cfg_launch_s2    <= CFG_LAUNCH_ZERO;
      lnk_cfg_ack_s2       <= {UCS_LNK_IDX_W{1'b0}};
      lnk_cfg_frame_len_s2 <= {UCS_LNK_FRAME_LEN_W{1'b0}};
      lnk_cfg_limit_s2     <= CFG_LIMIT_NONE;
      lnk_cfg_need_s2      <= {CFG_NEED_W{1'b0}};
      lnk_cfg_launch_ok_s2 <= 1'b0;
      lnk_cfg_ack_ok_s2    <= 1'b0;
    end else begin
      lnk_cfg_live_s2      <= lnk_cfg_live_s1;
      lnk_cfg_deploy_s2    <= lnk_cfg_deploy_s1;
      lnk_cfg_launch_s2    <= lnk_cfg_launch_s1;
      // A valid ACK is at most 50, so the index width holds it; larger values never launch.
      lnk_cfg_ack_s2       <= lnk_cfg_ack_s1[UCS_LNK_IDX_W-1:0];
      lnk_cfg_frame_len_s2 <= lnk_cfg_frame_len_s1;
      lnk_cfg_limit_s2     <= lnk_cfg_limit_s1;
      lnk_cfg_need_s2      <= lnk_cfg_need_s1;
      lnk_cfg_launch_ok_s2 <= lnk_cfg_launch_ok_s1;
      lnk_cfg_ack_ok_s2    <= lnk_cfg_ack_ok_s1;
    end
  end

  // Frame-too-short: a frame of the programmed length must hold te - ta >= 56.
  assign lnk_cfg_fit_s2 = ({{(UCS_LNK_FRAME_LEN_W - CFG_NEED_W) {1'b0}}, lnk_cfg_need_s2} <=
                           lnk_cfg_frame_len_s2);
  assign lnk_cfg_ok_s2 = lnk_cfg_launch_ok_s2 & lnk_cfg_ack_ok_s2 & lnk_cfg_fit_s2;
  // LAUNCH 0 is invalid in both deployments; its launch point is taken as LAUNCH 1.
  assign lnk_cfg_launch_m1_s2 = (lnk_cfg_launch_s2 == CFG_LAUNCH_ZERO) ? CFG_LAUNCH_ZERO :
      (lnk_cfg_launch_s2 - CFG_LAUNCH_ONE);

  // Stage 3: what the transmitter acts on; absent settings are invalid but raise no error.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_tx_cfg_valid_s3  <= 1'b0;
      lnk_tx_cfg_err       <= 1'b0;
      lnk_tx_deploy_s3     <= UCS_LNK_DEP_ELEMENT;
      lnk_tx_launch_m1_s3  <= CFG_LAUNCH_ZERO;
      lnk_tx_launch_is1_s3 <= 1'b0;
      lnk_tx_launch_is2_s3 <= 1'b0;
      lnk_tx_ack_s3        <= {UCS_LNK_IDX_W{1'b0}};
      lnk_tx_limit_s3      <= CFG_LIMIT_NONE;
      lnk_tx_limited_s3    <= 1'b0;
    end else begin
      lnk_tx_cfg_valid_s3  <= lnk_cfg_live_s2 & lnk_cfg_ok_s2;
      lnk_tx_cfg_err       <= lnk_cfg_live_s2 & ~lnk_cfg_ok_s2;
      lnk_tx_deploy_s3     <= lnk_cfg_deploy_s2;
      lnk_tx_launch_m1_s3  <= lnk_cfg_launch_m1_s2;
      lnk_tx_launch_is1_s3 <= (lnk_cfg_launch_s2 <= CFG_LAUNCH_ONE);
      lnk_tx_launch_is2_s3 <= (lnk_cfg_launch_s2 == CFG_LAUNCH_TWO);
      lnk_tx_ack_s3        <= lnk_cfg_ack_s2;
      lnk_tx_limit_s3      <= lnk_cfg_limit_s2;
      lnk_tx_limited_s3    <= (lnk_cfg_limit_s2 != CFG_LIMIT_NONE);
    end
  end

endmodule
