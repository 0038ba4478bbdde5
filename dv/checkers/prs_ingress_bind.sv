bind prs_ingress prs_ingress_chk u_prs_ingress_chk (
    .ing_clk            (ing_clk),
    .ing_rst_n          (ing_rst_sync_n),
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .fifo_wr_side_ready (fifo_wr_side_ready),
    .fifo_rd_valid      (fifo_rd_valid),
    .fifo_rd_ready      (fifo_rd_ready),
    .ing_seq_start_req  (ing_seq_start_req),
    .ing_seq_start_frame(ing_seq_start_frame),
    .seq_ing_start_done (seq_ing_start_done),
    .ing_dfe_valid      (ing_dfe_valid),
    .ing_dfe_data       (ing_dfe_data),
    .ing_regs_err       (ing_regs_err)
);
