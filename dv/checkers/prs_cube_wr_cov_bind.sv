bind prs_cube_wr prs_cube_wr_cov u_prs_cube_wr_cov (
    .clk     (core_clk),
    .rst_n   (core_rst_n),
    .buf_room(buf_room)
);
