bind prs_axi_rd prs_axi_ids_fv #(
    .PORTS(RD_PORTS)
) u_ids_fv (
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .port_cfg   (rd_port_cfg),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_port (grant_port),
    .alloc_id   (alloc_id),
    .addr_valid (m_axi_arvalid),
    .addr_ready (m_axi_arready),
    .addr_id    (m_axi_arid),
    .resp_valid (m_axi_rvalid),
    .resp_ready (m_axi_rready),
    .resp_id    (m_axi_rid),
    .resp_last  (m_axi_rlast),
    .answer     (axi_req_rdat_valid & {RD_PORTS{axi_req_rdat[0].last}}),
    .held       (held_q),
    .err_valid  (rd_err_valid),
    .err_grant  (rd_err_grant)
);
