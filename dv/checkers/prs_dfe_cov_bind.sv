bind prs_dfe prs_dfe_cov u_prs_dfe_cov (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .step_valid(step_q[ST_SCALE].valid),
    .step_first(step_q[ST_SCALE].first),
    .step_last (step_q[ST_SCALE].last),
    .lane_sat  (lane_sat)
);
