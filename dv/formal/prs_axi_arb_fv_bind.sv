bind prs_axi_arb prs_axi_arb_fv #(
    .PORTS(PORTS)
) u_arb_fv (
    .clk        (clk),
    .rst_n      (rst_n),
    .eligible   (eligible),
    .prio       (prio),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_index(grant_index)
);
