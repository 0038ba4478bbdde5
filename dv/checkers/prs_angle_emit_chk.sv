module prs_angle_emit_chk
  import prs_angle_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] token_count,
    input logic [1:0] out_count
);

  token_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(token_count) <= ANGLE_TOKENS);

  out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_count) <= ANGLE_OUT_DEPTH);

endmodule
