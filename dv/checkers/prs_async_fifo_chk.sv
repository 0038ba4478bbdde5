module prs_async_fifo_chk #(
    parameter int PTR_W = 5
) (
    input logic             wclk,
    input logic             wrst_n,
    input logic             rclk,
    input logic             rrst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic             wr_push,
    input logic             wr_full,
    input logic             wr_side_ready,
    input logic [PTR_W-1:0] wr_ptr_gray_q,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic             rd_pop,
    input logic             rd_empty,
    input logic             rd_side_ready,
    input logic [PTR_W-1:0] rd_ptr_gray_q
);

  // write side
  a_wr_no_push_full :
  assert property (@(posedge wclk) disable iff (!wrst_n) wr_push |-> !wr_full && wr_side_ready);

  a_wr_ready_handshake :
  assert property (@(posedge wclk) disable iff (!wrst_n) wr_ready |-> wr_side_ready);

  // a read reset reaches the write side through a two-flop synchronizer
  a_wr_closed_in_read_reset :
  assert property (@(posedge wclk) disable iff (!wrst_n) !rrst_n [* 4] |-> !wr_side_ready);

  a_wr_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) $past(
      wr_side_ready
  ) |-> $countones(
      wr_ptr_gray_q ^ $past(wr_ptr_gray_q)
  ) <= 1);

  a_wr_known :
  assert property (@(posedge wclk) disable iff (!wrst_n) !$isunknown(
      {wr_valid, wr_ready, wr_side_ready, wr_ptr_gray_q}
  ));

  // read side
  a_rd_no_pop_empty :
  assert property (@(posedge rclk) disable iff (!rrst_n) rd_pop |-> !rd_empty && rd_side_ready);

  a_rd_valid_handshake :
  assert property (@(posedge rclk) disable iff (!rrst_n) rd_valid |-> rd_side_ready);

  a_rd_closed_in_write_reset :
  assert property (@(posedge rclk) disable iff (!rrst_n) !wrst_n [* 4] |-> !rd_side_ready);

  a_rd_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) $past(
      rd_side_ready
  ) |-> $countones(
      rd_ptr_gray_q ^ $past(rd_ptr_gray_q)
  ) <= 1);

  a_rd_known :
  assert property (@(posedge rclk) disable iff (!rrst_n) !$isunknown(
      {rd_valid, rd_ready, rd_side_ready, rd_ptr_gray_q}
  ));

endmodule
