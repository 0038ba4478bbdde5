module prs_angle_batch_chk
  import prs_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     in_valid,
    input logic     in_ready,
    input prs_det_t in_data,
    input logic     in_idle,
    input logic     in_setup,
    input logic     token_push,
    input logic     token_full
);

  // a frame setup starts only on an accepted start marker
  setup_on_start_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      in_idle
  ) && in_setup |-> $past(
      in_valid && in_ready && in_data.kind == KIND_SOF
  ));

  token_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> !token_full);

endmodule
