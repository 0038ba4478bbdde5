module prs_angle_gather_chk
  import prs_pkg::*;
  import prs_angle_pkg::*;
#(
    parameter  int LANES  = ANGLE_LANES,
    localparam int LANE_W = $clog2(LANES)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ddm,
    input logic        [     3:0] n_tx,
    input logic        [LANE_W:0] count,
    input logic                   flush,
    input logic                   reset,
    input logic                   a_valid,
    input logic                   a_taken,
    input logic        [    18:0] a_cell,
    input logic                   b_valid,
    input logic                   b_taken,
    input logic        [    28:0] b_offset,
    input logic                   c_valid,
    input logic                   c_taken,
    input logic        [    39:0] c_addr,
    input logic                   gather_valid,
    input prs_rd_req_t            gather_req,
    input logic        [     9:0] issued,
    input logic        [     9:0] landed,
    input logic                   idle
);

  // the lane field keeps its 32-lane width in every build
  logic [ANGLE_LANE_W-1:0] req_lane;
  logic [ANGLE_WORD_W-1:0] req_word;

  assign req_lane = gather_req.offset[ANGLE_WORD_W+:ANGLE_LANE_W];
  assign req_word = gather_req.offset[ANGLE_WORD_W-1:0];

  // a block waits in its stage until the next one takes it
  stage_a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid && !a_taken && !flush |=> a_valid && $stable(
      a_cell
  ));

  stage_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && !b_taken && !flush |=> b_valid && $stable(
      b_offset
  ));

  stage_c_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && !c_taken && !flush |=> c_valid && $stable(
      c_addr
  ));

  // a DDM burst is one 64-byte block of 16 receivers, a TDM burst stays inside the cell's C channels
  ddm_burst_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_valid && ddm |-> gather_req.len == 4'd1 && gather_req.addr[5:0] == 6'd0 && !req_word[0]);

  burst_inside_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_valid |-> 6'(req_word) + 6'(gather_req.len) + 6'd1 <= {1'b0, n_tx, 1'b0});

  // batch and lane bounds of this build
  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (LANE_W + 1)'(LANES));

  burst_lane_in_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_valid |-> 32'(req_lane) < LANES && 32'(req_lane) < 32'(count));

  // two beats of eight channels per transmitter and lane
  issued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(issued) <= LANES * 2 * MAX_TX);

  landed_within_issued :
  assert property (@(posedge clk) disable iff (!rst_n) landed <= issued);

  idle_without_request :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !gather_valid && !a_valid && !b_valid && !c_valid);

  handover_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reset |-> !gather_valid);

endmodule
