module prs_angle_emit_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] token_count,
    input logic [1:0] out_count
);

  token_bound :
  assert property (@(posedge clk) disable iff (!rst_n) token_count <= 3'd4);

  out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 2'd3);

endmodule
