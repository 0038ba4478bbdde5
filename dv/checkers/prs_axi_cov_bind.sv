bind prs_axi prs_axi_cov u_prs_axi_cov (
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .rd_id_free    (u_rd.id_free_q),
    .wr_id_free    (u_wr.id_free_q),
    .inflight_valid(u_inflight.valid_q)
);
