bind prs_async_fifo prs_async_fifo_prop #(
    .DATA_W    (DATA_W),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_prs_async_fifo_prop (
    .wclk         (wclk),
    .wrst_n       (wrst_n),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_data      (wr_data),
    .wr_side_ready(wr_side_ready),
    .wr_index     (wr_ptr_bin_q[DEPTH_LOG2-1:0]),
    .wr_ptr_gray_q(wr_ptr_gray_q),
    .rclk         (rclk),
    .rrst_n       (rrst_n),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_data      (rd_data),
    .rd_side_ready(rd_side_ready),
    .rd_index     (rd_ptr_bin_q[DEPTH_LOG2-1:0]),
    .rd_ptr_gray_q(rd_ptr_gray_q)
);

bind prs_cfar_fifo prs_cfar_fifo_prop #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_prs_cfar_fifo_prop (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_data (push_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .pop       (pop),
    .count     (count),
    .ecc_uncorr(ecc_uncorr)
);

bind prs_cfar_fifo prs_cfar_fifo_frame_chk #(
    .DEPTH (DEPTH),
    .TAG_W (TAG_W),
    .FRAMES(FRAMES)
) u_prs_cfar_fifo_frame_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (push),
    .push_first  (push_first),
    .push_tag    (push_tag),
    .ram_read    (ram_read),
    .ecc_tag     (ecc_tag),
    .frame_count (frame_count_q),
    .read_segment(frame_reached ? frame_next : frame_head_q)
);

bind prs_cfar prs_cfar_prop #(
    .DET_COUNT_W($bits(kept_q))
) u_prs_cfar_prop (
    .core_clk    (core_clk),
    .core_rst_n  (core_rst_n),
    .hit_valid   (hit_valid),
    .hit_ready   (hit_ready),
    .eval_stop   (eval_stop),
    .hit_push    (hit_push),
    .marker_push (marker_push),
    .fifo_push   (fifo_push),
    .fifo_full   (fifo_full),
    .policy      (prof_q.policy),
    .max_dets    (prof_q.max_dets),
    .kept_q      (kept_q),
    .dropped_q   (dropped_q),
    .frame_clear (state_q == ST_IDLE && in_fire),
    .frame_closed(state_q == ST_IDLE || state_q == ST_END)
);

bind prs_post prs_post_prop u_prs_post_prop (
    .core_clk       (core_clk),
    .core_rst_n     (core_rst_n),
    .settled        (!cfg_changed && ring_size_q != '0),
    .ring_size      (ring_size_q),
    .ring_tail      (tail_q),
    .head           (post_regs_head),
    .reserved       (resv_q),
    .detection_taken(in_fire && in_data && state_q == FRM_OPEN && !frame_aborted),
    .frame_start    (in_fire && in_sof && state_q == FRM_IDLE),
    .written_q      (written_q),
    .ring_drops_q   (ring_drops_q)
);

bind prs_seq_frames prs_seq_frames_prop u_prs_seq_frames_prop (
    .core_clk            (core_clk),
    .core_rst_n          (core_rst_n),
    .axi_seq_inflight    (axi_seq_inflight),
    .req_offer_valid     (req_offer_valid),
    .req_offer_frame     (req_offer_frame),
    .seq_all_half        (seq_all_half),
    .half_closed_q       (half_closed_q),
    .half_cap_done_q     (half_cap_done_q),
    .alloc               (alloc),
    .hold_valid_q        (hold_valid_q),
    .hold_half_q         (hold_half_q),
    .hold_frame_q        (hold_frame_q),
    .hold_cap_done_q     (hold_cap_done_q),
    .seq_cube_hold       (seq_cube_hold),
    .job_load            (job_load),
    .job_good            (head.accepted && !head.aborted),
    .job_half            (head.half),
    .job_frame           (head.frame)
);

bind prs_seq_commit prs_seq_commit_prop u_prs_seq_commit_prop (
    .core_clk     (core_clk),
    .core_rst_n   (core_rst_n),
    .start_fire   (start_fire),
    .start_take   (start_take),
    .start_slot   (start_slot),
    .close_valid  (close_valid),
    .running_valid(running_valid),
    .running_slot (running_slot),
    .load_valid   (load_valid),
    .load_slot    (load_cfg.slot),
    .prof_write   (check_pass),
    .prof_slot    (cmt_q.slot)
);

bind prs_axi_rd prs_axi_ids_prop #(
    .PORTS(RD_PORTS)
) u_prs_axi_ids_prop (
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
    .held       (held_q)
);

bind prs_axi_wr prs_axi_ids_prop #(
    .PORTS(WR_PORTS)
) u_prs_axi_ids_prop (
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
    .held       (held_q)
);

bind prs_axi_arb prs_axi_arb_prop #(
    .PORTS(PORTS)
) u_prs_axi_arb_prop (
    .clk        (clk),
    .rst_n      (rst_n),
    .eligible   (eligible),
    .prio       (prio),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_index(grant_index)
);
