module prs_axi_cov
  import prs_pkg::*;
(
    input logic                        core_clk,
    input logic                        core_rst_n,
    input logic [     AXI_NUM_IDS-1:0] rd_id_free,
    input logic [     AXI_NUM_IDS-1:0] wr_id_free,
    input logic [INFLIGHT_ENTRIES-1:0] inflight_valid
);

  cov_read_ids_all_used: cover property (@(posedge core_clk) core_rst_n && rd_id_free == '0);
  cov_write_ids_all_used: cover property (@(posedge core_clk) core_rst_n && wr_id_free == '0);
  cov_inflight_table_full: cover property (@(posedge core_clk) core_rst_n && inflight_valid == '1);

endmodule
