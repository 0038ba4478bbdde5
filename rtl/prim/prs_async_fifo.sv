module prs_async_fifo #(
    parameter int DATA_W     = 32,
    parameter int DEPTH_LOG2 = 4
) (
    input  logic              wclk,
    input  logic              wrst_n,
    input  logic              wr_valid,
    output logic              wr_ready,
    input  logic [DATA_W-1:0] wr_data,
    output logic              wr_side_ready,
    input  logic              rclk,
    input  logic              rrst_n,
    output logic              rd_valid,
    input  logic              rd_ready,
    output logic [DATA_W-1:0] rd_data,
    output logic              rd_side_ready
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam logic [PTR_W-1:0] FULL_MASK = PTR_W'(3) << (DEPTH_LOG2 - 1);

  if (DEPTH_LOG2 < 1 || DATA_W * DEPTH > FLOP_LIMIT_BITS) begin : g_size_check
    $fatal(1, "prs_async_fifo: %0d x %0d exceeds the flop storage limit", DEPTH, DATA_W);
  end

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  logic wr_down_q;
  logic wr_req_q;
  logic wr_open_q;
  logic wr_peer_ack;
  logic wr_peer_up;
  logic wr_peer_ack_q;
  logic wr_peer_up_q;
  logic wr_peer_steady;
  logic rd_armed_q;
  logic rd_up_q;
  logic rd_ack_q;
  logic rd_open_q;
  logic rd_peer_req;
  logic rd_peer_open;
  logic wr_push;
  logic wr_full;
  logic [PTR_W-1:0] wr_ptr_bin_q;
  logic [PTR_W-1:0] wr_ptr_gray_q;
  logic [PTR_W-1:0] wr_ptr_bin_next;
  logic [PTR_W-1:0] wr_rd_ptr_gray;
  logic rd_pop;
  logic rd_empty;
  logic [PTR_W-1:0] rd_ptr_bin_q;
  logic [PTR_W-1:0] rd_ptr_gray_q;
  logic [PTR_W-1:0] rd_ptr_bin_next;
  logic [PTR_W-1:0] rd_wr_ptr_sync;
  logic [PTR_W-1:0] rd_wr_ptr_gray_q;
  logic [DATA_W-1:0] memory[DEPTH];

  // reset handshake
  // Each reset is cleared only by its own side, and the other side learns of it through
  // synchronizers. The write side leads. After its own reset, or when it sees that the read side
  // is no longer up, it is closed with its pointer clear and runs a request through the read side:
  // it waits for the acknowledge to be low, raises the request, lowers it once acknowledged and
  // opens when the acknowledge is low again with the read side up, or else requests again. The
  // read side closes and clears its pointer while it sees the request or sees the write side
  // closed, and comes up on the first request raised after its own reset.
  prs_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_wr_peer_sync (
      .clk  (wclk),
      .rst_n(wrst_n),
      .d    ({rd_ack_q, rd_up_q}),
      .q    ({wr_peer_ack, wr_peer_up})
  );

  // The two flags can reach this side one cycle apart when they change together, so a choice
  // after a low acknowledge waits until both have held for a cycle.
  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wr_peer_ack_q <= 1'b1;
      wr_peer_up_q  <= 1'b0;
    end else begin
      wr_peer_ack_q <= wr_peer_ack;
      wr_peer_up_q  <= wr_peer_up;
    end
  end

  assign wr_peer_steady = (wr_peer_ack == wr_peer_ack_q) & (wr_peer_up == wr_peer_up_q);

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wr_down_q <= 1'b1;
      wr_req_q  <= 1'b0;
      wr_open_q <= 1'b0;
    end else if (wr_down_q) begin
      if (!wr_peer_ack) begin
        wr_down_q <= 1'b0;
        wr_req_q  <= 1'b1;
      end
    end else if (wr_req_q) begin
      if (wr_peer_ack) begin
        wr_req_q <= 1'b0;
      end
    end else if (!wr_open_q) begin
      if (!wr_peer_ack && wr_peer_steady) begin
        wr_open_q <= wr_peer_up;
        wr_req_q  <= !wr_peer_up;
      end
    end else if (!wr_peer_up) begin
      wr_down_q <= 1'b1;
      wr_open_q <= 1'b0;
    end
  end

  // The request is taken as up until seen low after a read reset, so that the read side comes
  // up only on a request raised after it.
  prs_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_rd_peer_sync (
      .clk  (rclk),
      .rst_n(rrst_n),
      .d    ({wr_req_q, wr_open_q}),
      .q    ({rd_peer_req, rd_peer_open})
  );

  // the read side opens one cycle after its conditions hold, when the far pointer has settled
  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rd_armed_q <= 1'b0;
      rd_up_q    <= 1'b0;
      rd_ack_q   <= 1'b0;
      rd_open_q  <= 1'b0;
    end else begin
      if (!rd_peer_req) begin
        rd_armed_q <= 1'b1;
      end
      if (rd_peer_req && rd_armed_q) begin
        rd_up_q <= 1'b1;
      end
      rd_ack_q  <= rd_peer_req;
      rd_open_q <= rd_up_q & ~rd_ack_q & ~rd_peer_req & rd_peer_open;
    end
  end

  assign wr_side_ready = wr_open_q & wr_peer_up;
  assign rd_side_ready = rd_open_q & ~rd_peer_req & rd_peer_open;

  // write side
  prs_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_wr_ptr_sync (
      .clk  (wclk),
      .rst_n(wrst_n),
      .d    (rd_ptr_gray_q),
      .q    (wr_rd_ptr_gray)
  );

  assign wr_full = wr_ptr_gray_q == (wr_rd_ptr_gray ^ FULL_MASK);
  assign wr_ready = wr_side_ready & ~wr_full;
  assign wr_push = wr_valid & wr_ready;
  assign wr_ptr_bin_next = wr_side_ready ? wr_ptr_bin_q + PTR_W'(1) : '0;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wr_ptr_bin_q  <= '0;
      wr_ptr_gray_q <= '0;
    end else if (wr_push || !wr_side_ready) begin
      wr_ptr_bin_q  <= wr_ptr_bin_next;
      wr_ptr_gray_q <= to_gray(wr_ptr_bin_next);
    end
  end

  always_ff @(posedge wclk) begin
    if (wr_push) begin
      memory[wr_ptr_bin_q[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  // read side
  prs_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_rd_ptr_sync (
      .clk  (rclk),
      .rst_n(rrst_n),
      .d    (wr_ptr_gray_q),
      .q    (rd_wr_ptr_sync)
  );

  // A write reset clears the write pointer at once. The far pointer is held one cycle more than
  // the open flag, so the port is closed before any bit of that jump is compared.
  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rd_wr_ptr_gray_q <= '0;
    end else begin
      rd_wr_ptr_gray_q <= rd_wr_ptr_sync;
    end
  end

  assign rd_empty = rd_ptr_gray_q == rd_wr_ptr_gray_q;
  assign rd_valid = rd_side_ready & ~rd_empty;
  assign rd_pop = rd_valid & rd_ready;
  assign rd_ptr_bin_next = rd_side_ready ? rd_ptr_bin_q + PTR_W'(1) : '0;
  assign rd_data = memory[rd_ptr_bin_q[DEPTH_LOG2-1:0]];

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rd_ptr_bin_q  <= '0;
      rd_ptr_gray_q <= '0;
    end else if (rd_pop || !rd_side_ready) begin
      rd_ptr_bin_q  <= rd_ptr_bin_next;
      rd_ptr_gray_q <= to_gray(rd_ptr_bin_next);
    end
  end

endmodule
