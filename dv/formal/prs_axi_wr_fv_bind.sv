bind prs_axi_wr prs_axi_ids_fv #(
    .PORTS(WR_PORTS)
) u_ids_fv (
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .port_cfg   (wr_port_cfg),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_port (grant_port),
    .alloc_id   (alloc_id),
    .addr_valid (m_axi_awvalid),
    .addr_ready (m_axi_awready),
    .addr_id    (m_axi_awid),
    .resp_valid (m_axi_bvalid),
    .resp_ready (m_axi_bready),
    .resp_id    (m_axi_bid),
    .resp_last  (1'b1),
    .answer     (axi_req_wrsp_valid),
    .held       (held_q),
    .err_valid  (wr_err_valid),
    .err_grant  (wr_err_grant)
);
