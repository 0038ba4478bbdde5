module prs_dfft_feed
  import prs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic              job_start,
    input  logic              job_stop,
    input  logic [       3:0] range_log2,
    input  logic [       3:0] n_tx,
    input  logic [LOOP_W-1:0] loops,
    input  logic [       3:0] dop_log2,
    output logic              done,

    // corner-turn sides
    input  logic [1:0]                 side_full,
    output logic [1:0]                 side_release,
    output logic                       read_side,
    output logic [7:0]                 read_en,
    output logic [7:0][          11:0] read_addr,
    input  logic [7:0][SAMPLE_W*2-1:0] read_data,

    // pairs towards the pipelines
    output logic                 pair_valid,
    output prs_cplx_t [1:0][1:0] pair_smp,
    output logic      [7:0]      pair_k,
    input  logic                 pair_take
);

  localparam int QUEUE_DEPTH = 4;

  typedef struct packed {
    prs_cplx_t [1:0][1:0] smp;
    logic [7:0]           k;
  } pair_t;

  logic active_q;
  logic [RANGE_W-3:0] group_q;
  logic [1:0] bin_q;
  logic [3:0] tx_q;
  logic [2:0] pair_q;
  logic [7:0] index_q;
  logic [8:0] chirp_q;
  logic [8:0] chirp_half;
  logic [7:0] index_last;
  logic [RANGE_W-3:0] group_last;
  logic side;
  logic issue;
  logic last_index;
  logic last_pair;
  logic last_tx;
  logic last_bin;
  logic last_group;
  logic [2:0] queue_count_q;
  logic [1:0] in_flight;
  logic read_valid_q;
  logic read_upper_q;
  logic [2:0] read_bank_q;
  logic [7:0] read_k_q;

  assign chirp_half = 9'(10'(n_tx) << (dop_log2 - 1));
  assign index_last = 8'((9'd1 << (dop_log2 - 1)) - 9'd1);
  assign group_last = (RANGE_W - 2)'((11'd1 << (range_log2 - 4'd2)) - 11'd1);
  assign side = group_q[0];

  assign last_index = index_q == index_last;
  assign last_pair = pair_q == 3'd7;
  assign last_tx = tx_q == n_tx - 4'd1;
  assign last_bin = bin_q == 2'd3;
  assign last_group = group_q == group_last;

  // one read per cycle while the queue has room for its data
  assign in_flight = 2'(read_valid_q);
  assign issue = active_q && !job_stop && side_full[side] &&
      (3'(queue_count_q) + 3'(in_flight) < 3'(QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      group_q  <= '0;
      bin_q    <= '0;
      tx_q     <= '0;
      pair_q   <= '0;
      index_q  <= '0;
      chirp_q  <= '0;
    end else if (job_start) begin
      active_q <= 1'b1;
      group_q  <= '0;
      bin_q    <= '0;
      tx_q     <= '0;
      pair_q   <= '0;
      index_q  <= '0;
      chirp_q  <= '0;
    end else if (job_stop) begin
      active_q <= 1'b0;
    end else if (issue) begin
      if (!last_index) begin
        index_q <= index_q + 1'b1;
        chirp_q <= chirp_q + 9'(n_tx);
      end else begin
        index_q <= '0;
        if (!last_pair) begin
          pair_q  <= pair_q + 1'b1;
          chirp_q <= 9'(tx_q);
        end else begin
          pair_q <= '0;
          if (!last_tx) begin
            tx_q    <= tx_q + 1'b1;
            chirp_q <= 9'(tx_q) + 9'd1;
          end else begin
            tx_q    <= '0;
            chirp_q <= '0;
            bin_q   <= bin_q + 1'b1;
            if (last_bin) begin
              group_q <= group_q + 1'b1;
              if (last_group) begin
                active_q <= 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // side handed back the cycle after its last read
  logic release_q;
  logic release_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q      <= 1'b0;
      release_side_q <= 1'b0;
    end else begin
      release_q      <= issue && last_index && last_pair && last_tx && last_bin;
      release_side_q <= side;
    end
  end

  assign side_release = {release_q && release_side_q, release_q && !release_side_q};

  // bank addresses; the upper half of the loops sits four banks on
  logic [8:0] chirp_upper;
  logic upper_valid;
  logic [2:0] bank_base;
  logic [11:0] addr_lower;
  logic [11:0] addr_upper;

  assign chirp_upper = chirp_q + chirp_half;
  assign upper_valid = (10'(index_q) + (10'd1 << (dop_log2 - 1))) < 10'(loops);
  assign bank_base   = {pair_q[1:0], 1'b0};
  assign addr_lower  = {chirp_q, bin_q, pair_q[2]};
  assign addr_upper  = {chirp_upper, bin_q, pair_q[2]};

  always_comb begin
    read_en   = '0;
    read_addr = '0;
    for (int bank = 0; bank < 8; bank++) begin
      if (3'(bank) == bank_base || 3'(bank) == bank_base + 3'd1) begin
        read_en[bank]   = issue;
        read_addr[bank] = addr_lower;
      end
      if (3'(bank) == bank_base + 3'd4 || 3'(bank) == bank_base + 3'd5) begin
        read_en[bank]   = issue && upper_valid;
        read_addr[bank] = addr_upper;
      end
    end
  end

  assign read_side = side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_upper_q <= 1'b0;
      read_bank_q  <= '0;
      read_k_q     <= '0;
    end else begin
      read_valid_q <= issue;
      if (issue) begin
        read_upper_q <= upper_valid;
        read_bank_q  <= bank_base;
        read_k_q     <= index_q;
      end
    end
  end

  // zero padding beyond the last loop
  pair_t read_pair;

  always_comb begin
    read_pair = '0;
    read_pair.k = read_k_q;
    read_pair.smp[0][0] = read_data[read_bank_q];
    read_pair.smp[1][0] = read_data[read_bank_q+3'd1];
    if (read_upper_q) begin
      read_pair.smp[0][1] = read_data[read_bank_q+3'd4];
      read_pair.smp[1][1] = read_data[read_bank_q+3'd5];
    end
  end

  // pair queue
  pair_t [QUEUE_DEPTH-1:0] queue_q;
  logic [1:0] queue_head_q;
  logic [1:0] queue_tail_q;
  logic queue_push;
  logic queue_pop;

  assign queue_push = read_valid_q;
  assign queue_pop  = pair_take && pair_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else if (job_start || job_stop) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + 3'(queue_push) - 3'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_tail_q] <= read_pair;
    end
  end

  assign pair_valid = queue_count_q != '0;
  assign pair_smp = queue_q[queue_head_q].smp;
  assign pair_k = queue_q[queue_head_q].k;
  assign done = !active_q && queue_count_q == '0 && !read_valid_q;

endmodule
