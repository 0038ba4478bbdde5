bind prs_ram_1p prs_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_prs_ram_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_en  (write_en),
    .write_addr(addr),
    .read_en   (read_en),
    .read_addr (addr),
    .ecc_corr  (ecc_corr),
    .ecc_uncorr(ecc_uncorr),
    .inj_arm   (inj_arm),
    .inj_done  (inj_done)
);

bind prs_ram_1r1w prs_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_prs_ram_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_en  (we),
    .write_addr(waddr),
    .read_en   (re),
    .read_addr (raddr),
    .ecc_corr  (ecc_corr),
    .ecc_uncorr(ecc_uncorr),
    .inj_arm   (inj_arm),
    .inj_done  (inj_done)
);

bind prs_async_fifo prs_async_fifo_chk #(
    .PTR_W(PTR_W)
) u_prs_async_fifo_chk (
    .wclk         (wclk),
    .wrst_n       (wrst_n),
    .rclk         (rclk),
    .rrst_n       (rrst_n),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_push      (wr_push),
    .wr_full      (wr_full),
    .wr_side_ready(wr_side_ready),
    .wr_ptr_gray_q(wr_ptr_gray_q),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_pop       (rd_pop),
    .rd_empty     (rd_empty),
    .rd_side_ready(rd_side_ready),
    .rd_ptr_gray_q(rd_ptr_gray_q)
);
