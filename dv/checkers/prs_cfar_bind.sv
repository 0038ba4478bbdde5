bind prs_cfar prs_cfar_chk u_prs_cfar_chk (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (dfft_cfar_valid),
    .in_ready  (cfar_dfft_ready),
    .in_data   (dfft_cfar_data),
    .out_valid (cfar_angle_valid),
    .out_ready (angle_cfar_ready),
    .out_data  (cfar_angle_data),
    .policy    (prof_q.policy),
    .max_dets  (prof_q.max_dets),
    .kept      (kept_q),
    .fifo_count(fifo_count),
    .fifo_push (fifo_push),
    .drop_fifo (hit_drop_fifo),
    .cell_valid(cell_valid)
);
