// the asynchronous resets also gate the assertions, which lint reads as a synchronous use
/* verilator lint_off SYNCASYNCNET */
module prs_async_fifo_prop #(
    parameter  int DATA_W     = 32,
    parameter  int DEPTH_LOG2 = 4,
    localparam int PTR_W      = DEPTH_LOG2 + 1
) (
    input logic                  wclk,
    input logic                  wrst_n,
    input logic                  wr_valid,
    input logic                  wr_ready,
    input logic [    DATA_W-1:0] wr_data,
    input logic                  wr_side_ready,
    input logic [DEPTH_LOG2-1:0] wr_index,
    input logic [     PTR_W-1:0] wr_ptr_gray_q,
    input logic                  rclk,
    input logic                  rrst_n,
    input logic                  rd_valid,
    input logic                  rd_ready,
    input logic [    DATA_W-1:0] rd_data,
    input logic                  rd_side_ready,
    input logic [DEPTH_LOG2-1:0] rd_index,
    input logic [     PTR_W-1:0] rd_ptr_gray_q
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int SERIAL_W = 32;

  // Every pushed word gets the next serial number and the number of read-side closes so far, kept
  // beside its slot with a mark for the first word after the write side was closed. After the
  // read side has closed, the first word it takes must be such a first word, pushed after the
  // close, and every later one must be the next serial. A word of a write session cut by a write
  // reset can still be taken while the read side has not yet seen that reset.
  logic [SERIAL_W-1:0] pushed_q;
  logic                wr_first_q;
  logic [SERIAL_W-1:0] serial_q         [DEPTH];
  logic                first_q          [DEPTH];
  logic [SERIAL_W-1:0] closes_at_push_q [DEPTH];
  logic [  DATA_W-1:0] data_q           [DEPTH];
  logic [SERIAL_W-1:0] closes_q;
  logic                rd_first_q;
  logic [SERIAL_W-1:0] last_q;

  always_ff @(posedge wclk) begin
    if (wr_valid && wr_ready) begin
      pushed_q                   <= pushed_q + 1'b1;
      serial_q[wr_index]         <= pushed_q;
      first_q[wr_index]          <= wr_first_q;
      closes_at_push_q[wr_index] <= closes_q;
      data_q[wr_index]           <= wr_data;
    end
    if (!wr_side_ready) begin
      wr_first_q <= 1'b1;
    end else if (wr_valid && wr_ready) begin
      wr_first_q <= 1'b0;
    end
  end

  always_ff @(negedge rd_side_ready) begin
    closes_q <= closes_q + 1'b1;
  end

  always_ff @(posedge rclk) begin
    if (!rd_side_ready) begin
      rd_first_q <= 1'b1;
    end else if (rd_valid && rd_ready) begin
      rd_first_q <= 1'b0;
      last_q     <= serial_q[rd_index];
    end
  end

  // order and data
  a_first :
  assert property (@(posedge rclk) disable iff (!rrst_n)
      rd_valid && rd_first_q |-> first_q[rd_index] && closes_at_push_q[rd_index] == closes_q);

  a_order :
  assert property (@(posedge rclk) disable iff (!rrst_n)
      rd_valid && !rd_first_q |-> serial_q[rd_index] == last_q + 1'b1);

  a_data :
  assert property (@(posedge rclk) disable iff (!rrst_n) rd_valid |-> rd_data == data_q[rd_index]);

  // one gray step per edge while open
  a_wr_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) $past(
      wr_side_ready
  ) |-> $countones(
      wr_ptr_gray_q ^ $past(wr_ptr_gray_q)
  ) <= 1);

  a_rd_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) $past(
      rd_side_ready
  ) |-> $countones(
      rd_ptr_gray_q ^ $past(rd_ptr_gray_q)
  ) <= 1);

endmodule
