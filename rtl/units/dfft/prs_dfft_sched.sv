module prs_dfft_sched
  import prs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic       job_start,
    input  logic       job_stop,
    input  logic [3:0] range_log2,
    input  logic [3:0] n_tx,
    input  logic [3:0] dop_log2,
    input  logic       feed_done,
    output logic       done,

    // pairs from the feed
    input  logic pair_valid,
    output logic pair_take,

    // pipelines
    output logic                 step,
    output logic      [7:0]      step_k,
    input  prs_cplx_t [1:0][1:0] out_smp,

    // transpose sides
    input  logic [1:0]                 side_free,
    output logic [1:0]                 side_filled,
    output logic [1:0]                 tr_we,
    output logic [3:0][          10:0] tr_addr,
    output logic [3:0][SAMPLE_W*2-1:0] tr_wdata
);

  localparam int COUNT_W = 24;

  logic [7:0] steps_q;
  logic [COUNT_W-1:0] latency;
  logic [COUNT_W-1:0] warmup_q;
  logic signed [COUNT_W:0] pending_q;
  logic [COUNT_W-1:0] unwritten_q;
  logic out_valid;
  logic out_ok;
  logic flushing;
  logic active_q;

  // The step enables every register of both pipelines, so its tests are zero checks of counters
  // kept as differences: steps left before the first output, pairs fed and not yet at the output,
  // and pairs fed and not yet written.
  assign latency   = COUNT_W'(7 * int'(dop_log2)) + (COUNT_W'(1) << (dop_log2 - 1));
  assign out_valid = active_q && warmup_q == '0 && !pending_q[COUNT_W] && pending_q != '0;
  assign flushing  = feed_done && !pair_valid && unwritten_q != '0;

  // output position: bin, transmitter, receiver pair, pair index
  logic [RANGE_W-1:0] bin_q;
  logic [3:0] tx_q;
  logic [2:0] rx_pair_q;
  logic [7:0] k_q;
  logic [7:0] k_last;
  logic [RANGE_W-1:0] bin_last;
  logic out_side;
  logic last_k;
  logic last_vector;

  assign k_last = 8'((9'd1 << (dop_log2 - 1)) - 9'd1);
  assign bin_last = RANGE_W'((11'd1 << range_log2) - 11'd1);
  assign out_side = bin_q[0];
  assign last_k = k_q == k_last;
  assign last_vector = rx_pair_q == 3'd7 && tx_q == n_tx - 4'd1;

  assign out_ok = !out_valid || side_free[out_side];
  assign step = active_q && !job_stop && (pair_valid || flushing) && out_ok;
  assign pair_take = step;

  // vectors enter back to back from the first step, so the step count gives the pair index; flush steps continue it
  assign step_k = steps_q & k_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      steps_q     <= '0;
      warmup_q    <= '0;
      pending_q   <= '0;
      unwritten_q <= '0;
    end else if (job_start) begin
      active_q    <= 1'b1;
      steps_q     <= '0;
      warmup_q    <= latency;
      pending_q   <= (COUNT_W + 1)'(latency);
      unwritten_q <= '0;
    end else if (job_stop) begin
      active_q <= 1'b0;
    end else if (step) begin
      steps_q <= steps_q + 1'b1;
      if (warmup_q != '0) begin
        warmup_q <= warmup_q - 1'b1;
      end
      pending_q   <= pending_q + (COUNT_W + 1)'(pair_valid) - 1'b1;
      unwritten_q <= unwritten_q + COUNT_W'(pair_valid) - COUNT_W'(out_valid);
      if (out_valid && last_k && last_vector && bin_q == bin_last) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q     <= '0;
      tx_q      <= '0;
      rx_pair_q <= '0;
      k_q       <= '0;
    end else if (job_start) begin
      bin_q     <= '0;
      tx_q      <= '0;
      rx_pair_q <= '0;
      k_q       <= '0;
    end else if (step && out_valid) begin
      if (!last_k) begin
        k_q <= k_q + 1'b1;
      end else begin
        k_q <= '0;
        if (rx_pair_q != 3'd7) begin
          rx_pair_q <= rx_pair_q + 1'b1;
        end else begin
          rx_pair_q <= '0;
          if (tx_q != n_tx - 4'd1) begin
            tx_q <= tx_q + 1'b1;
          end else begin
            tx_q  <= '0;
            bin_q <= bin_q + 1'b1;
          end
        end
      end
    end
  end

  // bins come out in bit-reversed order; the upper half sits two banks on
  logic [ 7:0] k_reversed;
  logic [ 8:0] bin_lower;
  logic [10:0] row_lower;
  logic [10:0] column;
  logic [ 1:0] bank_base;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      k_reversed[b] = k_q[7-b];
    end
  end

  assign bin_lower = 9'(k_reversed >> (4'd9 - dop_log2));
  assign column = 11'({tx_q, 2'b00}) + 11'(rx_pair_q[2:1]);
  assign bank_base = {rx_pair_q[0], 1'b0};

  // row product and columns, then the two addresses
  logic place_q;
  logic place_side_q;
  logic place_filled_q;
  logic [10:0] place_row_q;
  logic [10:0] place_column_q;
  logic [10:0] place_upper_column_q;
  logic [1:0] place_bank_q;
  logic [3:0][SAMPLE_W*2-1:0] place_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q        <= 1'b0;
      place_side_q   <= 1'b0;
      place_filled_q <= 1'b0;
    end else begin
      place_q        <= step && out_valid;
      place_filled_q <= step && out_valid && last_k && last_vector;
      if (step && out_valid) begin
        place_side_q <= out_side;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step && out_valid) begin
      place_row_q          <= 11'(11'(bin_lower) * 11'(n_tx));
      place_column_q       <= column;
      place_upper_column_q <= column + (11'(n_tx) << (dop_log2 + 4'd1));
      place_bank_q         <= bank_base;
      place_data_q         <= {out_smp[1][1], out_smp[0][1], out_smp[1][0], out_smp[0][0]};
    end
  end

  assign row_lower = place_row_q << 2;

  logic write_q;
  logic write_side_q;
  logic [3:0][10:0] write_addr_q;
  logic [3:0][SAMPLE_W*2-1:0] write_data_q;
  logic filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= 1'b0;
      write_side_q <= 1'b0;
      filled_q     <= 1'b0;
    end else begin
      write_q  <= place_q;
      filled_q <= place_filled_q;
      if (place_q) begin
        write_side_q <= place_side_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (place_q) begin
      write_addr_q[place_bank_q]      <= row_lower + place_column_q;
      write_addr_q[place_bank_q+2'd1] <= row_lower + place_column_q;
      write_addr_q[place_bank_q+2'd2] <= row_lower + place_upper_column_q;
      write_addr_q[place_bank_q+2'd3] <= row_lower + place_upper_column_q;
      write_data_q[place_bank_q]      <= place_data_q[0];
      write_data_q[place_bank_q+2'd1] <= place_data_q[1];
      write_data_q[place_bank_q+2'd2] <= place_data_q[2];
      write_data_q[place_bank_q+2'd3] <= place_data_q[3];
    end
  end

  assign tr_we       = {write_q && write_side_q, write_q && !write_side_q};
  assign tr_addr     = write_addr_q;
  assign tr_wdata    = write_data_q;
  assign side_filled = {filled_q && write_side_q, filled_q && !write_side_q};
  assign done        = !active_q;

endmodule
