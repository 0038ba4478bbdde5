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

  logic either_rst_n;
  logic wr_live;
  logic wr_peer_live;
  logic rd_live;
  logic rd_peer_live;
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
  logic [PTR_W-1:0] rd_wr_ptr_gray;
  logic [DATA_W-1:0] memory[DEPTH];

  // reset handshake
  // either reset clears the status flops of both sides at once, and each side
  // releases only through its own synchronizer. A side clears its pointer while
  // it is not live and compares pointers only after it has seen the other side
  // live, so the far pointer it samples is the cleared one or a gray step from it.
  assign either_rst_n = wrst_n & rrst_n;

  prs_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_wr_live_sync (
      .clk  (wclk),
      .rst_n(either_rst_n),
      .d    (1'b1),
      .q    (wr_live)
  );

  prs_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_wr_peer_sync (
      .clk  (wclk),
      .rst_n(either_rst_n),
      .d    (rd_live),
      .q    (wr_peer_live)
  );

  prs_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rd_live_sync (
      .clk  (rclk),
      .rst_n(either_rst_n),
      .d    (1'b1),
      .q    (rd_live)
  );

  prs_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rd_peer_sync (
      .clk  (rclk),
      .rst_n(either_rst_n),
      .d    (wr_live),
      .q    (rd_peer_live)
  );

  assign wr_side_ready = wr_live & wr_peer_live;
  assign rd_side_ready = rd_live & rd_peer_live;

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
  assign wr_ptr_bin_next = wr_live ? wr_ptr_bin_q + PTR_W'(1) : '0;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wr_ptr_bin_q  <= '0;
      wr_ptr_gray_q <= '0;
    end else if (wr_push || !wr_live) begin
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
      .q    (rd_wr_ptr_gray)
  );

  assign rd_empty = rd_ptr_gray_q == rd_wr_ptr_gray;
  assign rd_valid = rd_side_ready & ~rd_empty;
  assign rd_pop = rd_valid & rd_ready;
  assign rd_ptr_bin_next = rd_live ? rd_ptr_bin_q + PTR_W'(1) : '0;
  assign rd_data = memory[rd_ptr_bin_q[DEPTH_LOG2-1:0]];

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rd_ptr_bin_q  <= '0;
      rd_ptr_gray_q <= '0;
    end else if (rd_pop || !rd_live) begin
      rd_ptr_bin_q  <= rd_ptr_bin_next;
      rd_ptr_gray_q <= to_gray(rd_ptr_bin_next);
    end
  end

endmodule
