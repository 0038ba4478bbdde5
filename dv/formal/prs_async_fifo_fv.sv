module prs_async_fifo_fv #(
    parameter int DATA_W     = 2,
    parameter int DEPTH_LOG2 = 1
) (
    input logic              wclk,
    input logic              wrst_n,
    input logic              wr_valid,
    input logic [DATA_W-1:0] wr_data,
    input logic              rclk,
    input logic              rrst_n,
    input logic              rd_ready
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;

  logic              wr_ready;
  logic              wr_side_ready;
  logic              rd_valid;
  logic [DATA_W-1:0] rd_data;
  logic              rd_side_ready;

  prs_async_fifo #(
      .DATA_W    (DATA_W),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .wclk         (wclk),
      .wrst_n       (wrst_n),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_side_ready(wr_side_ready),
      .rclk         (rclk),
      .rrst_n       (rrst_n),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_side_ready(rd_side_ready)
  );

  // both sides start in reset
  (* gclk *) logic global_clock;
  logic started_q = 1'b0;

  always_ff @(posedge global_clock) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!wrst_n && !rrst_n);
    end
  end


  // Reference: every pushed word gets the next serial number and the number of read-side closes
  // so far, kept beside its slot with a mark for the first word after the write side was closed.
  // After the read side has closed, the first word it takes must be such a first word, pushed
  // after the close, and every later one must be the next serial. A word of a write session cut
  // by a write reset can still be taken while the read side has not yet seen that reset.
  localparam int SERIAL_W = PTR_W + 3;

  logic [SERIAL_W-1:0] pushed_q;
  logic                wr_first_q;
  logic [SERIAL_W-1:0] serial_q         [DEPTH];
  logic                first_q          [DEPTH];
  logic [         3:0] closes_at_push_q [DEPTH];
  logic [         3:0] closes_q;
  logic                rd_first_q;
  logic [SERIAL_W-1:0] last_q;
  logic [SERIAL_W-1:0] head_serial;
  logic                head_first;
  logic                head_fresh;
  logic [   PTR_W-1:0] wr_ptr;
  logic [   PTR_W-1:0] rd_ptr;

  assign wr_ptr = u_fifo.wr_ptr_bin_q;
  assign rd_ptr = u_fifo.rd_ptr_bin_q;
  assign head_serial = serial_q[rd_ptr[DEPTH_LOG2-1:0]];
  assign head_first = first_q[rd_ptr[DEPTH_LOG2-1:0]];
  assign head_fresh = closes_at_push_q[rd_ptr[DEPTH_LOG2-1:0]] == closes_q;

  always_ff @(posedge wclk) begin
    if (wr_valid && wr_ready) begin
      pushed_q <= pushed_q + 1'b1;
      serial_q[wr_ptr[DEPTH_LOG2-1:0]] <= pushed_q;
      first_q[wr_ptr[DEPTH_LOG2-1:0]] <= wr_first_q;
      closes_at_push_q[wr_ptr[DEPTH_LOG2-1:0]] <= closes_q;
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
      last_q     <= head_serial;
    end
  end

  // edges of each side since the other side last signalled a reset without a break, which a
  // reset does at once
  logic       rd_up;
  logic       wr_req;
  logic [2:0] rd_edges_q = '0;
  logic [2:0] wr_edges_q = '0;

  assign rd_up  = u_fifo.rd_up_q;
  assign wr_req = !u_fifo.wr_open_q;

  always_ff @(posedge rclk or negedge wr_req) begin
    if (!wr_req) begin
      rd_edges_q <= '0;
    end else if (rd_edges_q != 3'd7) begin
      rd_edges_q <= rd_edges_q + 1'b1;
    end
  end

  always_ff @(posedge wclk or posedge rd_up) begin
    if (rd_up) begin
      wr_edges_q <= '0;
    end else if (wr_edges_q != 3'd7) begin
      wr_edges_q <= wr_edges_q + 1'b1;
    end
  end

  // pointer history for the gray check
  logic [PTR_W-1:0] wr_gray_last_q;
  logic             wr_open_last_q;
  logic [PTR_W-1:0] rd_gray_last_q;
  logic             rd_open_last_q;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wr_gray_last_q <= '0;
      wr_open_last_q <= 1'b0;
    end else begin
      wr_gray_last_q <= u_fifo.wr_ptr_gray_q;
      wr_open_last_q <= wr_side_ready;
    end
  end

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rd_gray_last_q <= '0;
      rd_open_last_q <= 1'b0;
    end else begin
      rd_gray_last_q <= u_fifo.rd_ptr_gray_q;
      rd_open_last_q <= rd_side_ready;
    end
  end

  // properties
  always_comb begin
    if (started_q) begin
      a_no_write_in_reset : assert (!wr_ready || wrst_n);
      a_no_read_in_reset : assert (!rd_valid || rrst_n);
      a_first : assert (!rd_valid || !rd_first_q || (head_first && head_fresh));
      a_order : assert (!rd_valid || rd_first_q || head_serial == last_q + 1'b1);
      a_rd_request : assert (wrst_n || !u_fifo.wr_open_q);
      a_wr_request : assert (rrst_n || !u_fifo.rd_up_q);
      a_rd_closes : assert (!rd_side_ready || rd_edges_q < 3'd4);
      a_wr_closes : assert (!wr_side_ready || wr_edges_q < 3'd4);
      a_wr_gray_step : assert (!wr_open_last_q || $countones(u_fifo.wr_ptr_gray_q ^ wr_gray_last_q) <= 1);
      a_rd_gray_step : assert (!rd_open_last_q || $countones(u_fifo.rd_ptr_gray_q ^ rd_gray_last_q) <= 1);
    end
  end

endmodule
