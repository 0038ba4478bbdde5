bind prs_ecc_hold prs_ecc_hold_chk #(
    .RAMS(RAMS),
    .HELD(HELD)
) u_prs_ecc_hold_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_corr    (in_corr),
    .in_uncorr  (in_uncorr),
    .out_corr   (out_corr),
    .out_uncorr (out_uncorr),
    .held_valid (held_valid_q),
    .held_corr  (held_corr_q),
    .held_uncorr(held_uncorr_q)
);
