bind prs_cfar prs_cfar_cov u_prs_cfar_cov (
    .clk          (core_clk),
    .rst_n        (core_rst_n),
    .fifo_full    (fifo_full),
    .policy       (prof_q.policy),
    .hit_drop_fifo(hit_drop_fifo)
);
