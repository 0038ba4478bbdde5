bind prs_seq_frames prs_seq_close_prop #(
    .TABLE_DEPTH(TABLE_DEPTH),
    .ENTRY_BITS ($bits(entry_q[0]))
) u_prs_seq_close_prop (
    .core_clk            (core_clk),
    .core_rst_n          (core_rst_n),
    .post_seq_close_valid(post_seq_close_valid),
    .post_seq_close      (post_seq_close),
    .entry_bits          (entry_q),
    .entry_live          (entry_valid_q)
);
