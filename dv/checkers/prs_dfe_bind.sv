bind prs_dfe prs_dfe_chk u_prs_dfe_chk (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .ing_dfe_valid      (ing_dfe_valid),
    .ing_dfe_data       (ing_dfe_data),
    .dfe_rfft_valid     (dfe_rfft_valid),
    .dfe_rfft_data      (dfe_rfft_data),
    .dfe_seq_stats_valid(dfe_seq_stats_valid),
    .dfe_seq_stats_tag  (dfe_seq_stats_tag),
    .occupancy          (occupancy),
    .closed_q           (closed_q),
    .seg_open_q         (seg_open_q),
    .emit               (emit),
    .step_q             (step_q)
);
