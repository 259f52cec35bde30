// Input port controller, transmit side: the offer register, changed only at edges at which
// no launch can be pending (strict priority, replacement of a retried low cell), each queue
// head's source port from its first offer, the head word prefetched at each new offer, a
// two-word ring read ahead of the byte requests, the byte output register, and the
// fabric-link transmitter.
module ucs_ipc_tx #(
    parameter integer SLOT_W  = 4,
    parameter integer QRAM_AW = 8
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               frame_start,
    input  wire               ack_to_input,
    output wire [        7:0] data_out,
    input  wire               cfg_enable,
    input  wire               cfg_deploy,
    input  wire [        7:0] cfg_launch,
    input  wire [        7:0] cfg_ack,
    input  wire [       15:0] cfg_frame_len,
    input  wire [        7:0] cfg_retry_limit,
    input  wire [        3:0] cfg_port,
    // queue heads and fills after this edge's pop
    input  wire [        7:0] que_fill_hi_ap,
    input  wire [        7:0] que_fill_lo_ap,
    input  wire [ SLOT_W-1:0] que_head_hi_ap,
    input  wire [ SLOT_W-1:0] que_head_lo_ap,
    input  wire [        3:0] que_dest_hi_ap,
    input  wire [        3:0] que_dest_lo_ap,
    output wire               tx_pop,
    output wire               tx_pop_prio,
    // queue RAM reads
    output wire               tx_rd_req,
    output wire [QRAM_AW-1:0] tx_rd_addr,
    input  wire               tx_rd_gnt,
    input  wire [       31:0] tx_rdata,
    // transmitter results and state
    output wire               tx_launch,
    output wire               tx_delivered,
    output wire               tx_retry,
    output wire               tx_dropped,
    output wire               tx_cut,
    output wire               tx_cfg_err,
    output reg                tx_in_flight_q,
    output reg                tx_off_vld_q,
    output reg                tx_off_prio_q
);
  `include "ucs_defs.vh"
  `include "ucs_lnk_defs.vh"
  `include "ucs_ipc_defs.vh"

  localparam [IPC_FILL_W-1:0] TX_FILL_ZERO = 8'd0;
  localparam [IPC_WORD_IDX_W-1:0] TX_WORD_ONE = 4'd1;
  localparam [1:0] TX_LANE_LAST = 2'd3;

  // Offer: the cell the transmitter may launch
  reg  [          SLOT_W-1:0] tx_off_slot_q;
  reg  [      IPC_DEST_W-1:0] tx_off_dest_q;
  reg  [  UCS_LNK_PORT_W-1:0] tx_off_src_q;
  reg                         tx_off_new_q;
  // Per queue: the head has been offered, and the source port of that first offer
  reg                         tx_hd_seen_hi_q;
  reg  [  UCS_LNK_PORT_W-1:0] tx_hd_src_hi_q;
  reg                         tx_hd_seen_lo_q;
  reg  [  UCS_LNK_PORT_W-1:0] tx_hd_src_lo_q;
  // The cell in flight, and a retried cell the transmitter holds
  reg  [          SLOT_W-1:0] tx_infl_slot_q;
  reg                         tx_infl_prio_q;
  reg                         tx_held_q;
  reg  [          SLOT_W-1:0] tx_held_slot_q;
  // Frame start seen at the last edge, and LAUNCH >= 4 in the registers of the last edges
  // (bit i: i + 1 edges back)
  reg                         tx_fs_q;
  reg  [IPC_LAUNCH_DELAY-1:0] tx_late_q;
  // Read request register and the read landing one edge after its grant
  reg                         tx_rd_req_q;
  reg  [          SLOT_W-1:0] tx_rd_slot_q;
  reg  [  IPC_WORD_IDX_W-1:0] tx_rd_word_q;
  reg                         tx_land_q;
  reg                         tx_land_head_q;
  reg                         tx_land_entry_q;
  // Ring: the next word to request, ring words fully served
  reg  [  IPC_WORD_IDX_W-1:0] tx_rw_next_q;
  reg  [  IPC_WORD_IDX_W-1:0] tx_served_q;
  // Byte requests registered, the head word, the ring, the byte for the transmitter
  reg                         tx_rq_vld_s1;
  reg  [   UCS_LNK_IDX_W-1:0] tx_rq_idx_s1;
  reg  [                31:0] tx_head_word_q;
  reg  [                31:0] tx_ring_q        [0:1];
  reg  [                 7:0] tx_byte_q;

  wire                        tx_lnk_rd_en;
  wire [   UCS_LNK_IDX_W-1:0] tx_lnk_rd_idx;
  wire                        tx_result;
  wire                        tx_held_nx;
  wire [          SLOT_W-1:0] tx_held_slot_nx;
  wire                        tx_sel;
  reg                         tx_ch_vld;
  reg                         tx_ch_prio;
  reg  [          SLOT_W-1:0] tx_ch_slot;
  reg  [      IPC_DEST_W-1:0] tx_ch_dest;
  reg  [  UCS_LNK_PORT_W-1:0] tx_ch_src;
  wire                        tx_hd_seen_hi_ap;
  wire                        tx_hd_seen_lo_ap;
  wire                        tx_offer_hi;
  wire                        tx_offer_lo;
  wire                        tx_prefetch;
  wire                        tx_rd_free;
  wire [  IPC_WORD_IDX_W-1:0] tx_rw_need;
  wire                        tx_ring_issue;
  wire [                31:0] tx_sel_word;
  wire                        tx_served_ev;
  wire [  IPC_WORD_IDX_W-1:0] tx_served_nx;

  ucs_lnk_tx u_lnk_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .cfg_deploy      (cfg_deploy),
      .cfg_launch      (cfg_launch),
      .cfg_ack         (cfg_ack),
      .cfg_frame_len   (cfg_frame_len),
      .cfg_retry_limit (cfg_retry_limit),
      .cell_valid      (tx_off_vld_q),
      .cell_dest       (tx_off_dest_q),
      .cell_prio       (tx_off_prio_q),
      .cell_src        (tx_off_src_q),
      .cell_new        (tx_off_new_q),
      .lnk_tx_rd_en    (tx_lnk_rd_en),
      .lnk_tx_rd_idx   (tx_lnk_rd_idx),
      .cell_data       (tx_byte_q),
      .data_out        (data_out),
      .ack_to_input    (ack_to_input),
      .lnk_tx_launch   (tx_launch),
      .lnk_tx_delivered(tx_delivered),
      .lnk_tx_retry    (tx_retry),
      .lnk_tx_dropped  (tx_dropped),
      .lnk_tx_cut      (tx_cut),
      .lnk_tx_cfg_err  (tx_cfg_err)
  );

  // A result the transmitter waits on before its next offer edge; a retry beside a launch is
  // the resend at a cut, which keeps the offer.
  assign tx_result = tx_delivered | tx_dropped | (tx_retry & ~tx_launch);
  assign tx_pop = tx_delivered | tx_dropped;
  assign tx_pop_prio = tx_infl_prio_q;
  assign tx_held_nx      = tx_launch ? 1'b0 : ((tx_retry & ~tx_launch) ? 1'b1 :
      (tx_pop ? 1'b0 : tx_held_q));
  assign tx_held_slot_nx = (tx_retry & ~tx_launch) ? tx_infl_slot_q : tx_held_slot_q;

  // Selection edges: after a result, while there is no offer and nothing in flight, and at
  // t0 + 1 when no load edge can come at t0 + 1 or t0 + 2, whose launch would take the offer
  // of the edge before, unannounced: LAUNCH >= 4 at t0 - 3 puts the frame's own at t0 + 3 or
  // later, and LAUNCH >= 4 at t0 - 2 and t0 - 1 does so for a frame start at t0 + 1 or
  // t0 + 2, which takes its LAUNCH from there.
  assign tx_sel = tx_result | (~tx_off_vld_q & ~tx_in_flight_q) |
      (tx_fs_q & (&tx_late_q[IPC_LAUNCH_DELAY-1:1]) & ~tx_in_flight_q & ~tx_launch);

  // A head popped at this edge leaves its queue; the new head has not been offered.
  assign tx_hd_seen_hi_ap = tx_hd_seen_hi_q & ~(tx_pop & tx_pop_prio);
  assign tx_hd_seen_lo_ap = tx_hd_seen_lo_q & ~(tx_pop & ~tx_pop_prio);

  // A cell takes CTRL.PORT at its first offer and keeps it for every later offer (resend,
  // return after a replacement or after ENABLE), so its tag never changes without cell_new.
  always @(*) begin
    tx_ch_vld  = 1'b0;
    tx_ch_prio = 1'b1;
    tx_ch_slot = que_head_hi_ap;
    tx_ch_dest = {IPC_DEST_W{1'b0}};
    tx_ch_src  = tx_hd_seen_hi_ap ? tx_hd_src_hi_q : cfg_port;
    if (cfg_enable) begin
      if (que_fill_hi_ap != TX_FILL_ZERO) begin
        tx_ch_vld  = 1'b1;
        tx_ch_dest = que_dest_hi_ap;
      end else if (que_fill_lo_ap != TX_FILL_ZERO) begin
        tx_ch_vld  = 1'b1;
        tx_ch_prio = 1'b0;
        tx_ch_slot = que_head_lo_ap;
        tx_ch_dest = que_dest_lo_ap;
        tx_ch_src  = tx_hd_seen_lo_ap ? tx_hd_src_lo_q : cfg_port;
      end
    end
  end

  assign tx_offer_hi = tx_sel & tx_ch_vld & tx_ch_prio;
  assign tx_offer_lo = tx_sel & tx_ch_vld & ~tx_ch_prio;

  // Word 0 of a newly offered cell is read at once; a resend keeps the head word it has.
  assign tx_prefetch = tx_sel & tx_ch_vld & (~tx_off_vld_q | tx_pop | (tx_ch_slot != tx_off_slot_q));

  // Ring words: 1 at the launch, 2 once 1 is read, word j once word j - 2 has been served
  assign tx_rd_free = ~tx_rd_req_q | tx_rd_gnt;
  assign tx_rw_need = tx_rw_next_q - TX_WORD_ONE - TX_WORD_ONE;
  assign tx_ring_issue = tx_in_flight_q & ~tx_result & ~tx_launch & tx_rd_free &
      (tx_rw_next_q <= IPC_WORD_LAST) &
      ((tx_rw_next_q <= IPC_WORD_SECOND) | (tx_served_nx >= tx_rw_need));
  assign tx_rd_addr = {tx_rd_slot_q, tx_rd_word_q};
  // The port sees the request except at the edge after a read, so that reads are two edges
  // apart, and at the edge of a cut pulse, so that a cut launch reads nothing after its cut.
  assign tx_rd_req = tx_rd_req_q & ~tx_land_q & ~tx_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_off_vld_q    <= 1'b0;
      tx_off_prio_q   <= 1'b0;
      tx_off_new_q    <= 1'b0;
      tx_off_slot_q   <= {SLOT_W{1'b0}};
      tx_off_dest_q   <= {IPC_DEST_W{1'b0}};
      tx_off_src_q    <= {UCS_LNK_PORT_W{1'b0}};
      tx_hd_seen_hi_q <= 1'b0;
      tx_hd_src_hi_q  <= {UCS_LNK_PORT_W{1'b0}};
      tx_hd_seen_lo_q <= 1'b0;
      tx_hd_src_lo_q  <= {UCS_LNK_PORT_W{1'b0}};
      tx_in_flight_q  <= 1'b0;
      tx_infl_slot_q  <= {SLOT_W{1'b0}};
      tx_infl_prio_q  <= 1'b0;
      tx_held_q       <= 1'b0;
      tx_held_slot_q  <= {SLOT_W{1'b0}};
      tx_fs_q         <= 1'b0;
      tx_late_q       <= {IPC_LAUNCH_DELAY{1'b0}};
      tx_rd_req_q     <= 1'b0;
      tx_rd_slot_q    <= {SLOT_W{1'b0}};
      tx_rd_word_q    <= IPC_WORD_HDR;
      tx_land_q       <= 1'b0;
      tx_land_head_q  <= 1'b0;
      tx_land_entry_q <= 1'b0;
      tx_rw_next_q    <= IPC_WORD_DONE;
      tx_served_q     <= IPC_WORD_HDR;
      tx_rq_vld_s1    <= 1'b0;
      tx_rq_idx_s1    <= UCS_LNK_IDX_ROUTE;
    end else begin
      tx_fs_q        <= frame_start;
      tx_late_q      <= {tx_late_q[IPC_LAUNCH_DELAY-2:0], (cfg_launch >= IPC_LAUNCH_LATE_MIN)};
      tx_held_q      <= tx_held_nx;
      tx_held_slot_q <= tx_held_slot_nx;
      if (tx_launch) begin
        tx_in_flight_q <= 1'b1;
        tx_infl_slot_q <= tx_off_slot_q;
        tx_infl_prio_q <= tx_off_prio_q;
      end else if (tx_result) begin
        tx_in_flight_q <= 1'b0;
      end
      if (tx_sel) begin
        tx_off_vld_q  <= tx_ch_vld;
        tx_off_prio_q <= tx_ch_prio;
        tx_off_slot_q <= tx_ch_slot;
        tx_off_dest_q <= tx_ch_dest;
        tx_off_src_q  <= tx_ch_src;
        tx_off_new_q  <= tx_ch_vld & tx_held_nx & (tx_ch_slot != tx_held_slot_nx);
      end
      tx_hd_seen_hi_q <= tx_offer_hi | tx_hd_seen_hi_ap;
      tx_hd_seen_lo_q <= tx_offer_lo | tx_hd_seen_lo_ap;
      if (tx_offer_hi) begin
        tx_hd_src_hi_q <= tx_ch_src;
      end
      if (tx_offer_lo) begin
        tx_hd_src_lo_q <= tx_ch_src;
      end
      // Read requests: the head word first, a launch restarts the ring, then ring words
      tx_land_q       <= tx_rd_req & tx_rd_gnt;
      tx_land_head_q  <= (tx_rd_word_q == IPC_WORD_HDR);
      tx_land_entry_q <= tx_rd_word_q[0];
      if (tx_prefetch) begin
        tx_rd_req_q  <= 1'b1;
        tx_rd_slot_q <= tx_ch_slot;
        tx_rd_word_q <= IPC_WORD_HDR;
      end else if (tx_launch) begin
        tx_rd_req_q  <= 1'b1;
        tx_rd_slot_q <= tx_off_slot_q;
        tx_rd_word_q <= IPC_WORD_FIRST;
      end else if (tx_ring_issue) begin
        tx_rd_req_q  <= 1'b1;
        tx_rd_word_q <= tx_rw_next_q;
      end else if (tx_rd_gnt | tx_result) begin
        tx_rd_req_q <= 1'b0;
      end
      if (tx_launch) begin
        tx_rw_next_q <= IPC_WORD_SECOND;
        tx_served_q  <= IPC_WORD_HDR;
      end else begin
        if (tx_result) begin
          tx_rw_next_q <= IPC_WORD_DONE;
        end else if (tx_ring_issue) begin
          tx_rw_next_q <= tx_rw_next_q + TX_WORD_ONE;
        end
        tx_served_q <= tx_served_nx;
      end
      tx_rq_vld_s1 <= tx_lnk_rd_en;
      tx_rq_idx_s1 <= tx_lnk_rd_idx;
    end
  end

  // A ring word is served once its last byte is in the output register.
  assign tx_served_ev = tx_rq_vld_s1 & (tx_rq_idx_s1[1:0] == TX_LANE_LAST) &
      (tx_rq_idx_s1[UCS_LNK_IDX_W-1:2] != IPC_WORD_HDR);
  // A word whose last byte is taken at this edge frees its ring entry for word + 2 at once.
  assign tx_served_nx = tx_served_ev ? tx_served_q + TX_WORD_ONE : tx_served_q;
  assign tx_sel_word = (tx_rq_idx_s1[UCS_LNK_IDX_W-1:2] == IPC_WORD_HDR) ? tx_head_word_q :
      tx_ring_q[tx_rq_idx_s1[2]];

  // Read data and the byte register are data: the transmitter uses them on its schedule only.
  always @(posedge clk) begin
    if (tx_land_q) begin
      if (tx_land_head_q) begin
        tx_head_word_q <= tx_rdata;
      end else begin
        tx_ring_q[tx_land_entry_q] <= tx_rdata;
      end
    end
    case (tx_rq_idx_s1[1:0])
      2'd0:    tx_byte_q <= tx_sel_word[31:24];
      2'd1:    tx_byte_q <= tx_sel_word[23:16];
      2'd2:    tx_byte_q <= tx_sel_word[15:8];
      default: tx_byte_q <= tx_sel_word[7:0];
    endcase
  end

endmodule
