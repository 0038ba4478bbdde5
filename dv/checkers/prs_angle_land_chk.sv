module prs_angle_land_chk (
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic lane_we,
    input logic ddm,
    input logic pass,
    input logic rotate
);

  localparam int LATENCY = 14;

  // every landed beat reaches its lane after the fixed pipeline latency
  beat_reaches_lane :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> ##LATENCY lane_we);

  lane_write_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) lane_we |-> $past(beat_valid, LATENCY));

  ddm_not_rotated :
  assert property (@(posedge clk) disable iff (!rst_n) rotate && ddm |-> pass);

endmodule
