module prs_rfft_line_chk #(
    parameter int DEPTH           = 64,
    parameter int COUNT_W         = 7,
    parameter int SEGMENTS        = 3,
    parameter int SEGMENT_COUNT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               combine,
    input logic               head_ready,
    input logic [COUNT_W-1:0] ahead,
    input logic               in_valid,
    input logic               in_start,
    input logic               segment_push,
    input logic               segment_advance,
    input logic [SEGMENT_COUNT_W-1:0] segment_count,
    input logic               head_cut,
    input logic               head_used,
    input logic               head_second_half,
    input logic               ram_line,
    input logic               line_read
);

  logic [13:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 14'(push) - 14'(pop);
    end
  end

  // words of a ram line read ahead of the head and not yet left, counting one landing now
  logic [13:0] fetched_q;
  logic [13:0] fetched;

  assign fetched = fetched_q + 14'(line_read);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_q <= '0;
    end else if (ram_line) begin
      fetched_q <= fetched - 14'(pop);
    end
  end

  line_head_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) ram_line && pop |-> fetched_q != '0);

  line_fetch_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) ram_line |-> fetched <= 14'(2));

  line_fetch_of_stored :
  assert property (@(posedge clk) disable iff (!rst_n) ram_line |-> fetched <= count_q);

  line_flop_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_line |-> !line_read);

  // the pair of an incoming second half is always the head, already fetched
  pair_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) combine |-> head_ready && ahead == '0);

  line_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);

  line_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 14'(DEPTH));

  // the derived control of a paired head agrees with the queue: a first half of an uncut chirp
  pair_in_chirp :
  assert property (@(posedge clk) disable iff (!rst_n)
      combine |-> !head_cut && head_used && !head_second_half);

  segment_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      segment_push && !segment_advance |-> segment_count < SEGMENT_COUNT_W'(SEGMENTS));

  sample_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_start |-> segment_count != '0);

endmodule
