bind prs_seq_commit prs_seq_cov u_prs_seq_cov (
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_n),
    .regs_seq_commit_valid(regs_seq_commit_valid),
    .start_fire           (start_fire),
    .reject_req_valid     (reject_req_valid),
    .reject_req_reason    (reject_req_reason),
    .reject_eng_valid     (reject_eng_valid),
    .reject_eng_reason    (reject_eng_reason)
);
