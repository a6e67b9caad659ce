// Ring properties bound into every decision log ring in simulation

bind ut_audit_ring ut_ring_props #(
    .REC_W($bits(log_rec_t))
) u_ring_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr_valid  (i_wr_valid),
    .i_wr_rec    (i_wr_rec),
    .i_tvalid    (o_tvalid),
    .i_tready    (i_tready),
    .i_tdata     (o_tdata),
    .i_tlast     (o_tlast),
    .i_fill      (o_fill),
    .i_overflow  (o_overflow),
    .i_watch     ('0),
    .i_wr_ptr    (wr_ptr_r),
    .i_rd_ptr    (rd_ptr_r),
    .i_count     (count_r),
    .i_staged    (staged_r),
    .i_staged_rec(ram_rdata),
    .i_slot_rec  (u_ring.g_array.mem_r[wr_ptr_r-1'b1]),
    .i_out_beat  (beat_r),
    .i_out_rec   (out_r)
);
