module prs_angle_lane_chk (
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic stage_valid
);

  // the operand stage is valid only in the cycle after an engine beat
  operand_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> $past(beat_valid));

endmodule
