// Binds the checkers into every instance of their units; simulation only, never synthesized.
bind ucs_timing ucs_timing_chk #(
    .STRIP_ROUTE(STRIP_ROUTE)
) u_tim_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .fsd_frame_start_dly(fsd_frame_start_dly),
    .dsw_active_s1      (dsw_active_s1),
    .tim_decide_s1      (tim_decide_s1),
    .tim_commit_s1      (tim_commit_s1),
    .tim_data_en_q      (tim_data_en_q),
    .tim_ack_en_q       (tim_ack_en_q),
    .tim_frame_start_s1 (tim_frame_start_s1),
    .tim_state_q        (tim_state_q),
    .tim_since_ta_q     (tim_since_ta_q)
);

bind ucs_arbiter ucs_arbiter_chk u_arb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dec_req_s1       (dec_req_s1),
    .dec_high_s1      (dec_high_s1),
    .tim_decide_s1    (tim_decide_s1),
    .tim_commit_s1    (tim_commit_s1),
    .arb_grant_q      (arb_grant_q),
    .arb_grant_valid_q(arb_grant_valid_q),
    .arb_last_q       (arb_last_q)
);

bind ucs_dataswitch ucs_dataswitch_chk #(
    .STRIP_ROUTE  (STRIP_ROUTE),
    .ROUTE_SWAP_EN(ROUTE_SWAP_EN)
) u_dsw_chk (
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

bind ucs_ack ucs_ack_chk u_ack_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ack_from_output   (ack_from_output),
    .arb_grant_q       (arb_grant_q),
    .tim_ack_en_q      (tim_ack_en_q),
    .ack_to_input      (ack_to_input),
    .ack_from_output_s1(ack_from_output_s1)
);

bind ucs_element ucs_element_chk #(
    .FS_DELAY     (FS_DELAY),
    .NIBBLE_SEL   (NIBBLE_SEL),
    .STRIP_ROUTE  (STRIP_ROUTE),
    .ROUTE_SWAP_EN(ROUTE_SWAP_EN)
) u_el_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .frame_start    (frame_start),
    .data_in        (data_in),
    .route_swap     (route_swap),
    .ack_from_output(ack_from_output),
    .data_out       (data_out),
    .ack_to_input   (ack_to_input)
);
