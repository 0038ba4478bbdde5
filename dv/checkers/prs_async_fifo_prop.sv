// the asynchronous resets also gate the assertions, which lint reads as a synchronous use
/* verilator lint_off SYNCASYNCNET */
module prs_async_fifo_prop #(
    parameter  int DATA_W     = 32,
    parameter  int DEPTH_LOG2 = 4,
    localparam int PTR_W      = DEPTH_LOG2 + 1
) (
    input logic              wclk,
    input logic              wrst_n,
    input logic              wr_valid,
    input logic              wr_ready,
    input logic [DATA_W-1:0] wr_data,
    input logic              wr_live,
    input logic [ PTR_W-1:0] wr_ptr_gray_q,
    input logic              rclk,
    input logic              rrst_n,
    input logic              rd_valid,
    input logic              rd_ready,
    input logic [DATA_W-1:0] rd_data,
    input logic              rd_live,
    input logic [ PTR_W-1:0] rd_ptr_gray_q
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int MODEL_W = PTR_W + 1;

  // reference copy of the words in flight, emptied by a reset of either side
  logic                either_rst_n;
  logic [ MODEL_W-1:0] written_q;
  logic [ MODEL_W-1:0] read_q;
  logic [ MODEL_W-1:0] stored;
  logic [  DATA_W-1:0] model_q      [2**MODEL_W];

  assign either_rst_n = wrst_n & rrst_n;
  assign stored = written_q - read_q;

  always_ff @(posedge wclk or negedge either_rst_n) begin
    if (!either_rst_n) begin
      written_q <= '0;
    end else if (wr_valid && wr_ready) begin
      written_q <= written_q + 1'b1;
    end
  end

  always_ff @(posedge wclk) begin
    if (wr_valid && wr_ready) begin
      model_q[written_q] <= wr_data;
    end
  end

  always_ff @(posedge rclk or negedge either_rst_n) begin
    if (!either_rst_n) begin
      read_q <= '0;
    end else if (rd_valid && rd_ready) begin
      read_q <= read_q + 1'b1;
    end
  end

  // occupancy and order
  a_stored_bound :
  assert property (@(posedge wclk) disable iff (!either_rst_n) stored <= MODEL_W'(DEPTH));

  a_no_read_empty :
  assert property (@(posedge rclk) disable iff (!either_rst_n) rd_valid |-> stored != '0);

  a_no_write_full :
  assert property (@(posedge wclk) disable iff (!either_rst_n) wr_ready |-> stored < MODEL_W'(DEPTH));

  a_order :
  assert property (@(posedge rclk) disable iff (!either_rst_n) rd_valid |-> rd_data == model_q[read_q]);

  // one gray step per edge while live
  a_wr_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) $past(
      wr_live
  ) |-> $countones(
      wr_ptr_gray_q ^ $past(wr_ptr_gray_q)
  ) <= 1);

  a_rd_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) $past(
      rd_live
  ) |-> $countones(
      rd_ptr_gray_q ^ $past(rd_ptr_gray_q)
  ) <= 1);

endmodule
