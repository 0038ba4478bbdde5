module prs_cube_wr_cov (
    input logic clk,
    input logic rst_n,
    input logic buf_room
);

  cov_elastic_buffer_full: cover property (@(posedge clk) rst_n && !buf_room);

endmodule
