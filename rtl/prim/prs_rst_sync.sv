module prs_rst_sync (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  prs_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_in_n),
      .d    (1'b1),
      .q    (rst_out_n)
  );

endmodule
