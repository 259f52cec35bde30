// Binds the input port controller's checkers: the APB3 protocol checker on the top's slave
// port, the crossing resets, the UTOPIA receive side, delineation, the judge, the queues and
// the transmit side. Simulation only.
bind ucs_ipc ucs_apb_chk #(
    .ADDR_W(12),
    .DATA_W(32)
) u_ipc_apb_chk (
    .pclk   (clk),
    .presetn(rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
);

bind ucs_ipc ucs_ipc_xrst_chk #(
    .SYNC_STAGES(IPC_SYNC_STAGES)
) u_ipc_xrst_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .line_clk      (line_clk),
    .line_rst_n    (line_rst_n),
    .xfr_clk_rst_n (xfr_clk_rst_n),
    .xfr_line_rst_n(xfr_line_rst_n)
);

bind ucs_ipc_utp_rx ucs_ipc_utp_chk u_ipc_utp_chk (
    .line_clk    (line_clk),
    .line_rst_n  (xfr_rst_n),
    .utp_en      (utp_en),
    .utp_rx_soc  (utp_rx_soc),
    .utp_rx_clav (utp_rx_clav),
    .utp_rx_enb_n(utp_rx_enb_n),
    .utp_exp_q   (utp_exp_q),
    .utp_cnt_q   (utp_cnt_q),
    .utp_wr_en   (utp_wr_en)
);

bind ucs_ipc_delin ucs_ipc_dln_chk u_ipc_dln_chk (
    .clk       (clk),
    .xfr_rst_n (xfr_rst_n),
    .dln_take  (dln_take),
    .dln_soc   (dln_soc),
    .dln_vld_s0(dln_vld_s0)
);

bind ucs_ipc_judge ucs_ipc_jdg_chk u_ipc_jdg_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .jdg_hdr    (jdg_hdr),
    .jdg_data   (jdg_data),
    .jdg_widx_s7(jdg_widx_s7),
    .jdg_commit (jdg_commit)
);

bind ucs_ipc_queue ucs_ipc_queue_chk #(
    .HI_SLOTS(HI_SLOTS),
    .LO_SLOTS(LO_SLOTS),
    .SLOT_W  (SLOT_W)
) u_ipc_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .que_wr_vld   (que_wr_vld),
    .que_tx_gnt   (que_tx_gnt),
    .que_apb_req  (que_apb_req),
    .que_apb_gnt  (que_apb_gnt),
    .que_commit_hi(que_commit_hi),
    .que_commit_lo(que_commit_lo),
    .que_pop_hi   (que_pop_hi),
    .que_pop_lo   (que_pop_lo),
    .que_head_hi_q(que_head_hi_q),
    .que_tail_hi_q(que_tail_hi_q),
    .que_fill_hi_q(que_fill_hi_q),
    .que_head_lo_q(que_head_lo_q),
    .que_tail_lo_q(que_tail_lo_q),
    .que_fill_lo_q(que_fill_lo_q)
);

bind ucs_ipc_tx ucs_ipc_tx_chk #(
    .SLOT_W(SLOT_W)
) u_ipc_tx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tx_rd_req     (tx_rd_req),
    .tx_rd_gnt     (tx_rd_gnt),
    .tx_rd_slot_q  (tx_rd_slot_q),
    .tx_rd_word_q  (tx_rd_word_q),
    .tx_rq_vld_s1  (tx_rq_vld_s1),
    .tx_rq_idx_s1  (tx_rq_idx_s1),
    .tx_in_flight_q(tx_in_flight_q),
    .tx_infl_slot_q(tx_infl_slot_q),
    .tx_result     (tx_result),
    .tx_pop        (tx_pop),
    .tx_cut        (tx_cut),
    .tx_held_q     (tx_held_q),
    .tx_off_vld_q  (tx_off_vld_q),
    .tx_off_prio_q (tx_off_prio_q),
    .tx_off_slot_q (tx_off_slot_q),
    .tx_off_dest_q (tx_off_dest_q),
    .tx_off_new_q  (tx_off_new_q)
);
