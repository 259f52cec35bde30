// Binds the frame start generator's checkers: the frame timer, the skew unit and the APB3
// protocol checker on the top's slave port. Simulation only, never synthesized.
bind ucs_fsg_timer ucs_fsg_timer_chk #(
    .NUM_OUTPUTS(NUM_OUTPUTS)
) u_tmr_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .reg_enable_q       (reg_enable_q),
    .tsq_single_start   (tsq_single_start),
    .reg_frame_count_clr(reg_frame_count_clr),
    .tmr_busy_q         (tmr_busy_q),
    .tmr_pos_q          (tmr_pos_q),
    .tmr_len_m1_q       (tmr_len_m1_q),
    .tmr_taps_q         (tmr_taps_q),
    .tmr_hold_en_q      (tmr_hold_en_q),
    .tmr_hold_len_q     (tmr_hold_len_q),
    .tmr_cut_en_q       (tmr_cut_en_q),
    .tmr_cut_pos_q      (tmr_cut_pos_q),
    .tmr_meas_fs_q      (tmr_meas_fs_q),
    .tmr_meas_win_q     (tmr_meas_win_q),
    .tmr_meas_end_q     (tmr_meas_end_q),
    .tmr_meas_pos_q     (tmr_meas_pos_q),
    .tmr_frame_count_q  (tmr_frame_count_q)
);

bind ucs_fsg_skew ucs_fsg_skew_chk #(
    .NUM_LINKS(NUM_LINKS)
) u_skw_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .tmr_meas_end_q     (tmr_meas_end_q),
    .skw_snap_valid_q   (skw_snap_valid_q),
    .skw_snap_off_q     (skw_snap_off_q),
    .skw_snap_edge_q    (skw_snap_edge_q),
    .skw_snap_skew_tol_q(skw_snap_skew_tol_q),
    .skw_commit_q       (skw_commit_q),
    .skw_early_q        (skw_early_q),
    .skw_late_q         (skw_late_q),
    .skw_skew_q         (skw_skew_q),
    .skw_arrived_q      (skw_arrived_q),
    .skw_edges_q        (skw_edges_q),
    .skw_thr_q          (skw_thr_q)
);

bind ucs_fsgen ucs_apb_chk #(
    .ADDR_W(12),
    .DATA_W(32)
) u_apb_chk (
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
