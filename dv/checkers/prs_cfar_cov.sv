module prs_cfar_cov
  import prs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        fifo_full,
    input prs_policy_e policy,
    input logic        hit_drop_fifo
);

  cov_det_fifo_full_stall: cover property (@(posedge clk) rst_n && fifo_full && policy == POLICY_STALL);
  cov_det_fifo_full_drop: cover property (@(posedge clk) rst_n && hit_drop_fifo);

endmodule
