// Property and lemma modules bound into every arbiter and standby buffer

bind ut_feed_arbiter ut_arbiter_lemmas #(
    .LEN_W(LEN_W)
) u_lemmas (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_normal       (normal),
    .i_exp_known    (exp_known_r),
    .i_exp          (exp_r),
    .i_fwd          (fwd_r),
    .i_fwd_line     (fwd_line_r),
    .i_replay_body  (rp_phase_r == RP_BODY),
    .i_replay_offset(rp_off_r),
    .i_read_inflight(rd_inflight_r),
    .i_loss_pending (loss_pending_r),
    .i_head_empty   (buf_empty[fwd_line_r]),
    .i_head_seq     (head_seq[fwd_line_r]),
    .i_head_len     (head_len[fwd_line_r])
);

bind ut_standby_buffer ut_standby_props #(
    .RING_WORDS     (RING_WORDS),
    .MAX_FRAME_WORDS(MAX_FRAME_WORDS),
    .DESC_DEPTH     (DESC_DEPTH)
) u_standby_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_used       (used),
    .i_count      (count_r),
    .i_pop        (i_pop),
    .i_write_en   (write_en),
    .i_wr_addr    (wr_ptr_r[RING_AW-1:0]),
    .i_rd_en      (i_rd_en),
    .i_rd_addr    (rd_ptr),
    .i_rd_offset  (i_rd_offset),
    .i_head       (head_r),
    .i_tail       (tail_r),
    .i_wr_ptr     (wr_ptr_r),
    .i_cap_active (cap_active_r),
    .i_cap_idx    (cap_idx_r),
    .i_cap_reserve(cap_reserve_r),
    .i_seq        (u_seq.g_array.mem_r),
    .i_start      (desc_start_r),
    .i_len        (desc_len_r),
    .i_good       (desc_good_r),
    .i_copies_ok  (
        ((count_r == '0) ||
         ((hd_seq_r == u_seq.g_array.mem_r[head_r]) && (hd_count_r == desc_count_r[head_r]) &&
          (hd_start_r == desc_start_r[head_r]) && (hd_len_r == desc_len_r[head_r]) &&
          (hd_good_r == desc_good_r[head_r]) && (hd_age_r == TIME_W'(i_now - desc_good_at_r[head_r])) &&
          (tail_seq_r == u_seq.g_array.mem_r[tail_r - 1'b1]))) &&
        ((count_r < 2) || ((next_seq_r == u_seq.g_array.mem_r[head_plus]) &&
                           (next_good_at_r == desc_good_at_r[head_plus]))) &&
        ((count_r < 3) || (third_seq == u_seq.g_array.mem_r[head_plus + 1'b1])) &&
        (!cap_active_r ||
         ((cap_len_r == desc_len_r[cap_idx_r]) && (cap_start_r == desc_start_r[cap_idx_r]) &&
          ((count_r < 2) || (prev_tail_seq_r == u_seq.g_array.mem_r[DESC_AW'(tail_r - 2'd2)])))))
);
