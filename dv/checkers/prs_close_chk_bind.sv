bind prs_top prs_close_chk u_prs_close_chk (
    .core_clk          (core_clk),
    .core_rst_n        (core_rst_sync_n),
    .req_axi_rd_valid  (req_axi_rd_valid),
    .axi_req_rd_ready  (axi_req_rd_ready),
    .req_axi_rd        (req_axi_rd),
    .axi_req_rdat_valid(axi_req_rdat_valid),
    .axi_req_rdat      (axi_req_rdat),
    .req_axi_wr_valid  (req_axi_wr_valid),
    .axi_req_wr_ready  (axi_req_wr_ready),
    .req_axi_wr        (req_axi_wr),
    .axi_req_wrsp_valid(axi_req_wrsp_valid),
    .axi_req_wrsp      (axi_req_wrsp),
    .seq_post_answer   (seq_post_answer),
    .post_answer_taken (u_post.answer_hit && !u_post.answer_refused && !u_post.frame_aborted),
    .start_fire        (u_seq.u_frames.start_fire),
    .start_frame       (u_seq.u_frames.start_frame)
);
