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
  localparam int COUNT_W = DEPTH_LOG2 + 3;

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
  // The watched index has no reset, so the solver picks it and it holds.
  (* gclk *) logic global_clock;
  logic started_q = 1'b0;
  logic [COUNT_W-1:0] watch_index;

  always_ff @(posedge global_clock) begin
    started_q <= 1'b1;
    watch_index <= watch_index;
  end

  always_comb begin
    if (!started_q) begin
      assume (!wrst_n && !rrst_n);
    end
  end

  // reference counts, emptied by a reset of either side
  logic either_rst_n;
  logic [COUNT_W-1:0] written_q;
  logic [COUNT_W-1:0] read_q;
  logic [COUNT_W-1:0] stored;

  assign either_rst_n = wrst_n & rrst_n;
  assign stored = written_q - read_q;

  always_ff @(posedge wclk or negedge either_rst_n) begin
    if (!either_rst_n) begin
      written_q <= '0;
    end else if (wr_valid && wr_ready) begin
      written_q <= written_q + 1'b1;
    end
  end

  always_ff @(posedge rclk or negedge either_rst_n) begin
    if (!either_rst_n) begin
      read_q <= '0;
    end else if (rd_valid && rd_ready) begin
      read_q <= read_q + 1'b1;
    end
  end

  // one word followed through the fifo
  logic              watch_written_q;
  logic [DATA_W-1:0] watch_data_q;

  always_ff @(posedge wclk or negedge either_rst_n) begin
    if (!either_rst_n) begin
      watch_written_q <= 1'b0;
      watch_data_q    <= '0;
    end else if (wr_valid && wr_ready && written_q == watch_index) begin
      watch_written_q <= 1'b1;
      watch_data_q    <= wr_data;
    end
  end

  // pointer history for the gray check
  logic [PTR_W-1:0] wr_gray_last_q;
  logic             wr_live_last_q;
  logic [PTR_W-1:0] rd_gray_last_q;
  logic             rd_live_last_q;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wr_gray_last_q <= '0;
      wr_live_last_q <= 1'b0;
    end else begin
      wr_gray_last_q <= u_fifo.wr_ptr_gray_q;
      wr_live_last_q <= u_fifo.wr_live;
    end
  end

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rd_gray_last_q <= '0;
      rd_live_last_q <= 1'b0;
    end else begin
      rd_gray_last_q <= u_fifo.rd_ptr_gray_q;
      rd_live_last_q <= u_fifo.rd_live;
    end
  end

  // the watched word is held while it is in the fifo
  logic in_fifo;

  assign in_fifo = COUNT_W'(watch_index - read_q) < stored;

  // properties
  always_comb begin
    begin
      a_stored_bound : assert (stored <= COUNT_W'(DEPTH));
      a_no_read_empty : assert (!rd_valid || stored != '0);
      a_no_write_full : assert (!wr_ready || stored < COUNT_W'(DEPTH));
      a_no_write_in_reset : assert (!wr_ready || either_rst_n);
      a_no_read_in_reset : assert (!rd_valid || either_rst_n);
      a_order : assert (!rd_valid || read_q != watch_index || (watch_written_q && rd_data == watch_data_q));
      a_wr_count : assert (!u_fifo.wr_live || u_fifo.wr_ptr_bin_q == written_q[PTR_W-1:0]);
      a_rd_count : assert (!u_fifo.rd_live || u_fifo.rd_ptr_bin_q == read_q[PTR_W-1:0]);
      a_watch_held : assert (!in_fifo || (watch_written_q && u_fifo.memory[watch_index[DEPTH_LOG2-1:0]] == watch_data_q));
      a_wr_gray_step : assert (!wr_live_last_q || $countones(u_fifo.wr_ptr_gray_q ^ wr_gray_last_q) <= 1);
      a_rd_gray_step : assert (!rd_live_last_q || $countones(u_fifo.rd_ptr_gray_q ^ rd_gray_last_q) <= 1);
    end
  end

endmodule
