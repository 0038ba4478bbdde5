bind prs_rfft prs_rfft_chk u_prs_rfft_chk (
    .clk            (core_clk),
    .rst_n          (core_rst_n),
    .in_valid       (dfe_rfft_valid),
    .in_data        (dfe_rfft_data),
    .out_valid      (rfft_cube_valid),
    .out_data       (rfft_cube_data),
    .lane_valid     (lane_valid),
    .lane_start     (lane_start),
    .marker_valid   (marker_valid),
    .marker_full    (marker_full),
    .reorder_overlap(reorder_overlap),
    .ecc_evt        (rfft_regs_ecc_evt)
);

bind prs_rfft_stage prs_rfft_line_chk #(
    .DEPTH          (DEPTH),
    .COUNT_W        (COUNT_W),
    .SEGMENTS       (SEGMENTS),
    .SEGMENT_COUNT_W(SEGMENT_COUNT_W)
) u_prs_rfft_line_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .push            (in_valid),
    .pop             (pop),
    .combine         (combine),
    .head_ready      (head_ready),
    .ahead           (ahead_q),
    .in_valid        (in_valid),
    .in_start        (in_start),
    .segment_push    (segment_push),
    .segment_advance (segment_advance),
    .segment_count   (segment_count_q),
    .head_cut        (segment_head.cut),
    .head_used       (head_used),
    .head_second_half(offset[ADDR_W]),
    .ram_line        (DEPTH * ENTRY_W > 4096),
    .line_read       (u_line.ecc_read)
);
