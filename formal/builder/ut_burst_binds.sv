// Burst properties bound into every order builder in simulation

bind ut_order_builder ut_burst_props u_burst_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_ord_valid   (o_ord_valid),
    .i_ord_ready   (i_ord_ready),
    .i_ord_data    (o_ord_data),
    .i_ord_last    (o_ord_last),
    .i_ord_abort   (o_ord_abort),
    .i_kill        (i_kill),
    .i_state       (state_r),
    .i_flush       (flush_r),
    .i_hold        (hold_r),
    .i_leg_b       (leg_b_r),
    .i_burst_frame (burst_frame_r),
    .i_start       (hold_load),
    .i_start_basket(head.basket),
    .i_sent_valid  (o_sent_valid),
    .i_sent_pairs  (o_sent_pairs),
    .i_open_pairs  (open_pairs_r),
    .i_sent_wait   (sent_wait_r)
);
