bind prs_safe_regs_log prs_safe_regs_cov u_prs_safe_regs_cov (
    .core_clk(core_clk),
    .events  (events)
);
