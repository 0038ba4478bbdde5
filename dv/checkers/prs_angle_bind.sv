bind prs_angle prs_angle_chk u_prs_angle_chk (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .in_valid    (cfar_angle_valid),
    .in_ready    (angle_cfar_ready),
    .in_data     (cfar_angle_data),
    .out_valid   (angle_post_valid),
    .out_ready   (post_angle_ready),
    .out_data    (angle_post_data),
    .gather_valid(gather_axi_rd_valid),
    .gather_ready(axi_gather_rd_ready),
    .gather_req  (gather_axi_rd),
    .steer_valid (steer_axi_rd_valid),
    .steer_ready (axi_steer_rd_ready),
    .steer_req   (steer_axi_rd),
    .mark        (dfft_angle_mark),
    .token_count (token_count_q),
    .out_count   (out_count_q),
    .batch_count (count_q),
    .engine_idle (engine_idle),
    .engine_done (engine_done),
    .in_idle     (in_state_q == IN_IDLE),
    .in_setup    (in_state_q == IN_SETUP)
);

bind prs_angle_lane prs_angle_lane_chk u_prs_angle_lane_chk (
    .clk        (core_clk),
    .rst_n      (core_rst_n),
    .beat_valid (engine_lane_valid),
    .stage_valid(valid_l1)
);
