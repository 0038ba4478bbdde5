module prs_cfar_fifo_fv #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             push_first,
    input logic             push_last,
    input logic [      1:0] push_tag,
    input logic             push_half,
    input logic             out_ready
);

  localparam int COUNT_W = $clog2(DEPTH) + 3;

  logic                     out_valid;
  logic [        WIDTH-1:0] out_data;
  logic [  $clog2(DEPTH):0] count;
  logic                     ecc_corr;
  logic                     ecc_uncorr;
  logic [$clog2(DEPTH)-1:0] ecc_addr;
  logic                     frames_full;
  logic [              1:0] ecc_tag;
  logic                     inj_done;
  logic                     out_failed;
  logic                     out_first;
  logic                     out_last;
  logic [              1:0] out_tag;
  logic                     out_half;

  prs_cfar_fifo #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .TAG_W (2),
      .FRAMES(2)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_data  (push_data),
      .push_first (push_first),
      .push_last  (push_last),
      .push_tag   (push_tag),
      .push_half  (push_half),
      .frames_full(frames_full),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .out_failed (out_failed),
      .out_first  (out_first),
      .out_last   (out_last),
      .out_tag    (out_tag),
      .out_half   (out_half),
      .count      (count),
      .ecc_corr   (ecc_corr),
      .ecc_uncorr (ecc_uncorr),
      .ecc_addr   (ecc_addr),
      .ecc_tag    (ecc_tag),
      .inj_arm    (1'b0),
      .inj_double (1'b0),
      .inj_done   (inj_done)
  );

  // reset first, and a watched index picked by the solver
  logic started_q = 1'b0;
  logic [COUNT_W-1:0] watch_index;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    watch_index <= watch_index;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // prs_cfar pushes only below the full mark, which the policy proof shows
  always_comb begin
    assume (!push || count < ($clog2(DEPTH) + 1)'(DEPTH));
    assume (!push_first || !frames_full);
  end

  // reference counts and the watched entry
  logic [COUNT_W-1:0] pushed_q;
  logic [COUNT_W-1:0] popped_q;
  logic [COUNT_W-1:0] held;
  logic               watch_written_q;
  logic [  WIDTH-1:0] watch_data_q;

  assign held = pushed_q - popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q        <= '0;
      popped_q        <= '0;
      watch_written_q <= 1'b0;
      watch_data_q    <= '0;
    end else begin
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        popped_q <= popped_q + 1'b1;
      end
      if (push && pushed_q == watch_index) begin
        watch_written_q <= 1'b1;
        watch_data_q    <= push_data;
      end
    end
  end

  // properties
  always_comb begin
    if (started_q && rst_n) begin
      a_held_bound : assert (held <= COUNT_W'(DEPTH));
      a_count : assert (COUNT_W'(count) == held);
      a_no_read_empty : assert (!out_valid || held != '0);
      a_order : assert (!out_valid || popped_q != watch_index || (watch_written_q && out_data == watch_data_q));
      a_no_ecc_event : assert (!ecc_corr && !ecc_uncorr);
    end
  end

endmodule
