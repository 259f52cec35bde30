// Input port controller of one switch port: UTOPIA Level 1 receive on line_clk, the octet
// crossing, delineation, HEC check and correction, connection lookup and translation, two
// priority queues in one one-port RAM, and the fabric-link transmitter with strict priority
// and retry, behind an APB3 register file on clk.
module ucs_ipc #(
    parameter integer HDR_FORMAT   = 0,
    parameter integer TBL_VPI_BITS = 2,
    parameter integer TBL_VCI_BITS = 6,
    parameter integer HI_SLOTS     = 8,
    parameter integer LO_SLOTS     = 8
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        line_clk,
    input  wire        line_rst_n,
    input  wire [ 7:0] utp_rx_data,
    input  wire        utp_rx_soc,
    input  wire        utp_rx_clav,
    output wire        utp_rx_enb_n,
    input  wire        frame_start,
    output wire [ 7:0] data_out,
    input  wire        ack_to_input,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq
);
  `include "ucs_defs.vh"
  `include "ucs_lnk_defs.vh"
  `include "ucs_atm_defs.vh"
  `include "ucs_ipc_defs.vh"

  localparam integer TBL_AW = TBL_VPI_BITS + TBL_VCI_BITS;
  localparam integer QUE_SLOTS = HI_SLOTS + LO_SLOTS;
  localparam integer SLOT_W = (QUE_SLOTS > 1) ? $clog2(QUE_SLOTS) : 1;
  localparam integer QRAM_AW = SLOT_W + IPC_WORD_IDX_W;
  localparam integer IPC_VPI_MAX_BITS = (HDR_FORMAT == UCS_ATM_FORMAT_NNI) ? UCS_ATM_VPI_NNI_W :
      UCS_ATM_VPI_UNI_W;

  // A parameter outside its range stops elaboration.
  if ((HDR_FORMAT != UCS_ATM_FORMAT_UNI) && (HDR_FORMAT != UCS_ATM_FORMAT_NNI)) begin : g_bad_fmt
    ucs_ipc_hdr_format_must_be_0_or_1 u_illegal ();
  end
  if ((TBL_VPI_BITS < 0) || (TBL_VPI_BITS > IPC_VPI_MAX_BITS) || (TBL_VCI_BITS < 0) ||
      (TBL_VCI_BITS > UCS_ATM_VCI_W) || (TBL_AW < 1) || (TBL_AW > IPC_TBL_AW_MAX)) begin : g_bad_tbl
    ucs_ipc_table_index_bits_out_of_range u_illegal ();
  end
  if ((HI_SLOTS < 1) || (HI_SLOTS > IPC_SLOTS_MAX) || (LO_SLOTS < 1) ||
      (LO_SLOTS > IPC_SLOTS_MAX)) begin : g_bad_slots
    ucs_ipc_slots_must_be_1_to_128 u_illegal ();
  end

  // Crossing resets: low while either pin is low, released to each side's own clock
  wire                           xfr_pins_rst_n;
  wire                           xfr_clk_rst_sync;
  wire                           xfr_line_rst_sync;
  reg                            xfr_clk_rst_q;
  reg                            xfr_line_rst_q;
  wire                           xfr_clk_rst_n;
  wire                           xfr_line_rst_n;
  // Line side and crossing
  wire                           utp_en_line;
  wire                           utp_wr_en;
  wire [             IPC_XW-1:0] utp_wr_data;
  wire                           utp_wr_full;
  wire                           utp_ovf_tgl;
  wire                           xfr_ovf_sync;
  reg                            xfr_ovf_seen_q;
  reg                            xfr_ovf_ev_q;
  wire [             IPC_XW-1:0] xfr_rd_data;
  wire                           xfr_rd_empty;
  wire                           xfr_rd_en;
  // Pipeline entries
  wire                           dln_vld_s0;
  wire [          IPC_ENT_W-1:0] dln_kind_s0;
  wire [                   31:0] dln_word_s0;
  wire [                    7:0] dln_hec_s0;
  wire [                    3:0] dln_widx_s0;
  wire                           hec_vld_s4;
  wire [          IPC_ENT_W-1:0] hec_kind_s4;
  wire [                   31:0] hec_word_s4;
  wire [                    3:0] hec_widx_s4;
  wire [          IPC_HEC_W-1:0] hec_class_s4;
  wire                           hec_unassigned_s4;
  wire [             TBL_AW-1:0] hec_index_s4;
  wire                           lkp_vld_s7;
  wire [          IPC_ENT_W-1:0] lkp_kind_s7;
  wire [                   31:0] lkp_word_s7;
  wire [                    3:0] lkp_widx_s7;
  wire [          IPC_HEC_W-1:0] lkp_class_s7;
  wire                           lkp_unassigned_s7;
  wire                           lkp_hit_s7;
  wire [         IPC_DEST_W-1:0] lkp_dest_s7;
  wire                           lkp_prio_s7;
  wire [                   31:0] lkp_xlat_s7;
  // Judge, queues, transmitter
  wire                           jdg_wr_vld;
  wire [            QRAM_AW-1:0] jdg_wr_addr;
  wire [                   31:0] jdg_wr_data;
  wire                           jdg_commit;
  wire                           jdg_commit_prio;
  wire [         IPC_DEST_W-1:0] jdg_commit_dest;
  wire [        IPC_CNT_NUM-1:0] jdg_ev;
  wire                           jdg_miss_ld;
  wire [                   31:0] jdg_miss_hdr;
  wire                           jdg_mode_q;
  wire [         IPC_FILL_W-1:0] que_fill_hi;
  wire [         IPC_FILL_W-1:0] que_fill_lo;
  wire [             SLOT_W-1:0] que_tail_hi;
  wire [             SLOT_W-1:0] que_tail_lo;
  wire [         IPC_FILL_W-1:0] que_fill_hi_ap;
  wire [         IPC_FILL_W-1:0] que_fill_lo_ap;
  wire [             SLOT_W-1:0] que_head_hi_ap;
  wire [             SLOT_W-1:0] que_head_lo_ap;
  wire [         IPC_DEST_W-1:0] que_dest_hi_ap;
  wire [         IPC_DEST_W-1:0] que_dest_lo_ap;
  wire [                   31:0] que_rdata;
  wire                           tx_pop;
  wire                           tx_pop_prio;
  wire                           tx_rd_req;
  wire [            QRAM_AW-1:0] tx_rd_addr;
  wire                           tx_rd_gnt;
  wire                           tx_launch;
  wire                           tx_delivered;
  wire                           tx_retry;
  wire                           tx_dropped;
  wire                           tx_cut;
  wire                           tx_cfg_err;
  wire                           tx_in_flight_q;
  wire                           tx_off_vld_q;
  wire                           tx_off_prio_q;
  // Registers
  wire                           cfg_enable;
  wire                           cfg_hec_correct;
  wire                           cfg_deploy;
  wire [         IPC_DEST_W-1:0] cfg_port;
  wire [   UCS_LNK_LAUNCH_W-1:0] cfg_launch;
  wire [      UCS_LNK_ACK_W-1:0] cfg_ack;
  wire [UCS_LNK_FRAME_LEN_W-1:0] cfg_frame_len;
  wire [    UCS_LNK_RETRY_W-1:0] cfg_retry_limit;
  wire [         IPC_FILL_W-1:0] cfg_clp_th_hi;
  wire [         IPC_FILL_W-1:0] cfg_clp_th_lo;
  wire                           tbl_req;
  wire                           tbl_we;
  wire [             TBL_AW-1:0] tbl_addr;
  wire [          IPC_TBL_W-1:0] tbl_wdata;
  wire                           tbl_gnt;
  wire [          IPC_TBL_W-1:0] tbl_rdata;
  wire                           qram_req;
  wire [            QRAM_AW-1:0] qram_addr;
  wire                           qram_gnt;

  // ---------------------------------------------------------------- crossing resets
  // Everything that holds a crossing's state, on both sides, is cleared together whenever
  // either pin is low, so a reset of one domain alone leaves the FIFO's pointers and the
  // overflow toggle consistent; the rest of each domain keeps its own reset only.
  assign xfr_pins_rst_n = rst_n & line_rst_n;

  ucs_lib_sync #(
      .WIDTH (1),
      .STAGES(IPC_SYNC_STAGES)
  ) u_clk_rst_sync (
      .clk     (clk),
      .rst_n   (xfr_pins_rst_n),
      .sync_in (1'b1),
      .sync_out(xfr_clk_rst_sync)
  );

  ucs_lib_sync #(
      .WIDTH (1),
      .STAGES(IPC_SYNC_STAGES)
  ) u_line_rst_sync (
      .clk     (line_clk),
      .rst_n   (xfr_pins_rst_n),
      .sync_in (1'b1),
      .sync_out(xfr_line_rst_sync)
  );

  // One flop behind each synchronizer drives the reset tree, so that the synchronizer's last
  // stage drives a single flop (and no bit of the library cell's stage vector is both data
  // and a clear, which Verilator reports); it clears with the pins, like the stages.
  always @(posedge clk or negedge xfr_pins_rst_n) begin
    if (!xfr_pins_rst_n) begin
      xfr_clk_rst_q <= 1'b0;
    end else begin
      xfr_clk_rst_q <= xfr_clk_rst_sync;
    end
  end

  always @(posedge line_clk or negedge xfr_pins_rst_n) begin
    if (!xfr_pins_rst_n) begin
      xfr_line_rst_q <= 1'b0;
    end else begin
      xfr_line_rst_q <= xfr_line_rst_sync;
    end
  end

  // Gated with the pins, each crossing reset is low whenever a pin is low, as a level, also
  // before any edge has loaded the flop (a pin low from power-up has no falling edge); it
  // rises only with the flop, at an edge of its own clock.
  assign xfr_clk_rst_n  = xfr_clk_rst_q & xfr_pins_rst_n;
  assign xfr_line_rst_n = xfr_line_rst_q & xfr_pins_rst_n;

  // ---------------------------------------------------------------- line side
  // The enable is cleared with the receiver, so no stale enable starts a transfer after a
  // switch-side reset.
  ucs_lib_sync #(
      .WIDTH (1),
      .STAGES(IPC_SYNC_STAGES)
  ) u_en_sync (
      .clk     (line_clk),
      .rst_n   (xfr_line_rst_n),
      .sync_in (cfg_enable),
      .sync_out(utp_en_line)
  );

  ucs_ipc_utp_rx u_utp_rx (
      .line_clk    (line_clk),
      .xfr_rst_n   (xfr_line_rst_n),
      .utp_en      (utp_en_line),
      .utp_rx_data (utp_rx_data),
      .utp_rx_soc  (utp_rx_soc),
      .utp_rx_clav (utp_rx_clav),
      .utp_rx_enb_n(utp_rx_enb_n),
      .utp_wr_en   (utp_wr_en),
      .utp_wr_data (utp_wr_data),
      .utp_wr_full (utp_wr_full),
      .utp_ovf_tgl (utp_ovf_tgl)
  );

  ucs_lib_async_fifo #(
      .WIDTH      (IPC_XW),
      .DEPTH      (IPC_XFIFO_DEPTH),
      .SYNC_STAGES(IPC_SYNC_STAGES)
  ) u_xfifo (
      .wr_clk  (line_clk),
      .wr_rst_n(xfr_line_rst_n),
      .wr_en   (utp_wr_en),
      .wr_data (utp_wr_data),
      .wr_full (utp_wr_full),
      .rd_clk  (clk),
      .rd_rst_n(xfr_clk_rst_n),
      .rd_en   (xfr_rd_en),
      .rd_data (xfr_rd_data),
      .rd_empty(xfr_rd_empty)
  );

  ucs_lib_sync #(
      .WIDTH (1),
      .STAGES(IPC_SYNC_STAGES)
  ) u_ovf_sync (
      .clk     (clk),
      .rst_n   (xfr_clk_rst_n),
      .sync_in (utp_ovf_tgl),
      .sync_out(xfr_ovf_sync)
  );

  // Each change of the synchronized toggle is one overflow event (or several merged). The
  // event is registered on the crossing reset, so that the status flop on rst_n samples one
  // flop, never the XOR of two flops that a crossing reset clears at once.
  always @(posedge clk or negedge xfr_clk_rst_n) begin
    if (!xfr_clk_rst_n) begin
      xfr_ovf_seen_q <= 1'b0;
      xfr_ovf_ev_q   <= 1'b0;
    end else begin
      xfr_ovf_seen_q <= xfr_ovf_sync;
      xfr_ovf_ev_q   <= xfr_ovf_sync ^ xfr_ovf_seen_q;
    end
  end

  // ---------------------------------------------------------------- receive pipeline
  ucs_ipc_delin u_delin (
      .clk         (clk),
      .xfr_rst_n   (xfr_clk_rst_n),
      .dln_rd_data (xfr_rd_data),
      .dln_rd_empty(xfr_rd_empty),
      .dln_rd_en   (xfr_rd_en),
      .dln_vld_s0  (dln_vld_s0),
      .dln_kind_s0 (dln_kind_s0),
      .dln_word_s0 (dln_word_s0),
      .dln_hec_s0  (dln_hec_s0),
      .dln_widx_s0 (dln_widx_s0)
  );

  ucs_ipc_hec #(
      .HDR_FORMAT  (HDR_FORMAT),
      .TBL_VPI_BITS(TBL_VPI_BITS),
      .TBL_VCI_BITS(TBL_VCI_BITS),
      .TBL_AW      (TBL_AW)
  ) u_hec (
      .clk              (clk),
      .rst_n            (rst_n),
      .hec_vld_s0       (dln_vld_s0),
      .hec_kind_s0      (dln_kind_s0),
      .hec_word_s0      (dln_word_s0),
      .hec_hec_s0       (dln_hec_s0),
      .hec_widx_s0      (dln_widx_s0),
      .hec_vld_s4       (hec_vld_s4),
      .hec_kind_s4      (hec_kind_s4),
      .hec_word_s4      (hec_word_s4),
      .hec_widx_s4      (hec_widx_s4),
      .hec_class_s4     (hec_class_s4),
      .hec_unassigned_s4(hec_unassigned_s4),
      .hec_index_s4     (hec_index_s4)
  );

  ucs_ipc_lookup #(
      .HDR_FORMAT(HDR_FORMAT),
      .TBL_AW    (TBL_AW)
  ) u_lookup (
      .clk              (clk),
      .rst_n            (rst_n),
      .lkp_vld_s4       (hec_vld_s4),
      .lkp_kind_s4      (hec_kind_s4),
      .lkp_word_s4      (hec_word_s4),
      .lkp_widx_s4      (hec_widx_s4),
      .lkp_class_s4     (hec_class_s4),
      .lkp_unassigned_s4(hec_unassigned_s4),
      .lkp_index_s4     (hec_index_s4),
      .tbl_req          (tbl_req),
      .tbl_we           (tbl_we),
      .tbl_addr         (tbl_addr),
      .tbl_wdata        (tbl_wdata),
      .tbl_gnt          (tbl_gnt),
      .tbl_rdata        (tbl_rdata),
      .lkp_vld_s7       (lkp_vld_s7),
      .lkp_kind_s7      (lkp_kind_s7),
      .lkp_word_s7      (lkp_word_s7),
      .lkp_widx_s7      (lkp_widx_s7),
      .lkp_class_s7     (lkp_class_s7),
      .lkp_unassigned_s7(lkp_unassigned_s7),
      .lkp_hit_s7       (lkp_hit_s7),
      .lkp_dest_s7      (lkp_dest_s7),
      .lkp_prio_s7      (lkp_prio_s7),
      .lkp_xlat_s7      (lkp_xlat_s7)
  );

  ucs_ipc_judge #(
      .HI_SLOTS(HI_SLOTS),
      .LO_SLOTS(LO_SLOTS),
      .SLOT_W  (SLOT_W)
  ) u_judge (
      .clk              (clk),
      .rst_n            (rst_n),
      .jdg_vld_s7       (lkp_vld_s7),
      .jdg_kind_s7      (lkp_kind_s7),
      .jdg_word_s7      (lkp_word_s7),
      .jdg_widx_s7      (lkp_widx_s7),
      .jdg_class_s7     (lkp_class_s7),
      .jdg_unassigned_s7(lkp_unassigned_s7),
      .jdg_hit_s7       (lkp_hit_s7),
      .jdg_dest_s7      (lkp_dest_s7),
      .jdg_prio_s7      (lkp_prio_s7),
      .jdg_xlat_s7      (lkp_xlat_s7),
      .cfg_hec_correct  (cfg_hec_correct),
      .cfg_clp_th_hi    (cfg_clp_th_hi),
      .cfg_clp_th_lo    (cfg_clp_th_lo),
      .que_fill_hi      (que_fill_hi),
      .que_fill_lo      (que_fill_lo),
      .que_tail_hi      (que_tail_hi),
      .que_tail_lo      (que_tail_lo),
      .jdg_wr_vld       (jdg_wr_vld),
      .jdg_wr_addr      (jdg_wr_addr),
      .jdg_wr_data      (jdg_wr_data),
      .jdg_commit       (jdg_commit),
      .jdg_commit_prio  (jdg_commit_prio),
      .jdg_commit_dest  (jdg_commit_dest),
      .jdg_ev           (jdg_ev),
      .jdg_miss_ld      (jdg_miss_ld),
      .jdg_miss_hdr     (jdg_miss_hdr),
      .jdg_mode_q       (jdg_mode_q)
  );

  // ---------------------------------------------------------------- queues and transmitter
  ucs_ipc_queue #(
      .HI_SLOTS(HI_SLOTS),
      .LO_SLOTS(LO_SLOTS),
      .SLOT_W  (SLOT_W),
      .QRAM_AW (QRAM_AW)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .que_wr_vld     (jdg_wr_vld),
      .que_wr_addr    (jdg_wr_addr),
      .que_wr_data    (jdg_wr_data),
      .que_tx_req     (tx_rd_req),
      .que_tx_addr    (tx_rd_addr),
      .que_tx_gnt     (tx_rd_gnt),
      .que_apb_req    (qram_req),
      .que_apb_addr   (qram_addr),
      .que_apb_gnt    (qram_gnt),
      .que_rdata      (que_rdata),
      .que_commit     (jdg_commit),
      .que_commit_prio(jdg_commit_prio),
      .que_commit_dest(jdg_commit_dest),
      .que_pop        (tx_pop),
      .que_pop_prio   (tx_pop_prio),
      .que_fill_hi    (que_fill_hi),
      .que_fill_lo    (que_fill_lo),
      .que_tail_hi    (que_tail_hi),
      .que_tail_lo    (que_tail_lo),
      .que_fill_hi_ap (que_fill_hi_ap),
      .que_fill_lo_ap (que_fill_lo_ap),
      .que_head_hi_ap (que_head_hi_ap),
      .que_head_lo_ap (que_head_lo_ap),
      .que_dest_hi_ap (que_dest_hi_ap),
      .que_dest_lo_ap (que_dest_lo_ap)
  );

  ucs_ipc_tx #(
      .SLOT_W (SLOT_W),
      .QRAM_AW(QRAM_AW)
  ) u_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .ack_to_input   (ack_to_input),
      .data_out       (data_out),
      .cfg_enable     (cfg_enable),
      .cfg_deploy     (cfg_deploy),
      .cfg_launch     (cfg_launch),
      .cfg_ack        (cfg_ack),
      .cfg_frame_len  (cfg_frame_len),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_port       (cfg_port),
      .que_fill_hi_ap (que_fill_hi_ap),
      .que_fill_lo_ap (que_fill_lo_ap),
      .que_head_hi_ap (que_head_hi_ap),
      .que_head_lo_ap (que_head_lo_ap),
      .que_dest_hi_ap (que_dest_hi_ap),
      .que_dest_lo_ap (que_dest_lo_ap),
      .tx_pop         (tx_pop),
      .tx_pop_prio    (tx_pop_prio),
      .tx_rd_req      (tx_rd_req),
      .tx_rd_addr     (tx_rd_addr),
      .tx_rd_gnt      (tx_rd_gnt),
      .tx_rdata       (que_rdata),
      .tx_launch      (tx_launch),
      .tx_delivered   (tx_delivered),
      .tx_retry       (tx_retry),
      .tx_dropped     (tx_dropped),
      .tx_cut         (tx_cut),
      .tx_cfg_err     (tx_cfg_err),
      .tx_in_flight_q (tx_in_flight_q),
      .tx_off_vld_q   (tx_off_vld_q),
      .tx_off_prio_q  (tx_off_prio_q)
  );

  // ---------------------------------------------------------------- registers
  ucs_ipc_regs #(
      .TBL_AW (TBL_AW),
      .QRAM_AW(QRAM_AW)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .cfg_enable     (cfg_enable),
      .cfg_hec_correct(cfg_hec_correct),
      .cfg_deploy     (cfg_deploy),
      .cfg_port       (cfg_port),
      .cfg_launch     (cfg_launch),
      .cfg_ack        (cfg_ack),
      .cfg_frame_len  (cfg_frame_len),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_clp_th_hi  (cfg_clp_th_hi),
      .cfg_clp_th_lo  (cfg_clp_th_lo),
      .tbl_req        (tbl_req),
      .tbl_we         (tbl_we),
      .tbl_addr       (tbl_addr),
      .tbl_wdata      (tbl_wdata),
      .tbl_gnt        (tbl_gnt),
      .tbl_rdata      (tbl_rdata),
      .qram_req       (qram_req),
      .qram_addr      (qram_addr),
      .qram_gnt       (qram_gnt),
      .qram_rdata     (que_rdata),
      .jdg_ev         (jdg_ev),
      .jdg_miss_ld    (jdg_miss_ld),
      .jdg_miss_hdr   (jdg_miss_hdr),
      .jdg_mode       (jdg_mode_q),
      .tx_launch      (tx_launch),
      .tx_delivered   (tx_delivered),
      .tx_retry       (tx_retry),
      .tx_dropped     (tx_dropped),
      .tx_cut         (tx_cut),
      .tx_cfg_err     (tx_cfg_err),
      .tx_in_flight   (tx_in_flight_q),
      .tx_off_vld     (tx_off_vld_q),
      .tx_off_prio    (tx_off_prio_q),
      .que_fill_hi    (que_fill_hi),
      .que_fill_lo    (que_fill_lo),
      .line_ovf_ev    (xfr_ovf_ev_q)
  );

endmodule
