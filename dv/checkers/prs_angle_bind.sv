bind prs_angle prs_angle_chk #(
    .LANES(MAC_LANES),
    .BEAMS(MAX_BEAMS)
) u_prs_angle_chk (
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
    .batch_count (batch_count),
    .batch_beams (batch_prof.beams),
    .engine_idle (engine_idle),
    .engine_done (engine_done),
    .half_in     (seq_angle_half),
    .in_aborted  (u_batch.in_aborted_q)
);

bind prs_angle_batch prs_angle_batch_chk u_prs_angle_batch_chk (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (cfar_angle_valid),
    .in_ready  (angle_cfar_ready),
    .in_data   (cfar_angle_data),
    .in_idle   (in_state_q == IN_IDLE),
    .in_setup  (in_state_q == IN_SETUP),
    .token_push(batch_emit_token_push),
    .token_full(emit_batch_token_full),
    .record_we (record_we),
    .record_0  (record_q[record_waddr[0]]),
    .record_1  (record_q[record_waddr[1]]),
    .half_state(angle_batch_half),
    .sof_seen  (sof_seen_q),
    .sof_frame (sof_frame_q)
);

bind prs_angle_emit prs_angle_emit_chk u_prs_angle_emit_chk (
    .clk        (core_clk),
    .rst_n      (core_rst_n),
    .token_count(token_count_q),
    .out_count  (out_count_q)
);

bind prs_angle_gather prs_angle_gather_chk #(
    .LANES(LANES)
) u_prs_angle_gather_chk (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .ddm         (ddm),
    .n_tx        (angle_gather_n_tx),
    .count       (angle_gather_count),
    .flush       (angle_gather_reset || angle_gather_stop),
    .reset       (angle_gather_reset),
    .a_valid     (a_valid_q),
    .a_taken     (b_ready),
    .a_cell      (a_cell_q),
    .b_valid     (b_valid_q),
    .b_taken     (c_ready),
    .b_offset    (b_offset_q),
    .c_valid     (c_valid_q),
    .c_taken     (d_take),
    .c_addr      (c_addr_q),
    .gather_valid(gather_axi_rd_valid),
    .gather_req  (gather_axi_rd),
    .issued      (issued_q),
    .landed      (landed_q),
    .idle        (gather_angle_idle)
);

bind prs_angle_land prs_angle_land_chk u_prs_angle_land_chk (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .beat_valid(axi_gather_rdat_valid),
    .lane_we   (land_lane_we),
    .ddm       (ddm),
    .pass      (pass_l6),
    .rotate    (valid_l6)
);

bind prs_angle_lane prs_angle_lane_chk u_prs_angle_lane_chk (
    .clk        (core_clk),
    .rst_n      (core_rst_n),
    .beat_valid (engine_lane_valid),
    .stage_valid(valid_l1)
);
