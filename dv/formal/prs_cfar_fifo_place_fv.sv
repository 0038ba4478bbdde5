module prs_cfar_fifo_place_fv #(
    parameter int DEPTH = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic [2:0] push_data,
    input logic       push_first,
    input logic       push_last,
    input logic [1:0] push_tag,
    input logic       push_half,
    input logic       out_ready
);

  localparam int COUNT_W = $clog2(DEPTH) + 3;

  logic                     out_valid;
  logic [              2:0] out_data;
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
      .WIDTH (3),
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

  // pushes as prs_cfar makes them: below the full marks, a first entry opens a frame and a last
  // one closes it
  logic open_q;
  logic [1:0] open_tag_q;
  logic open_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_tag_q  <= '0;
      open_half_q <= 1'b0;
    end else if (push) begin
      open_q <= push_first || (open_q && !push_last);
      if (push_first) begin
        open_tag_q  <= push_tag;
        open_half_q <= push_half;
      end
    end
  end

  always_comb begin
    assume (!push || count < ($clog2(DEPTH) + 1)'(DEPTH));
    assume (!push_first || (push && !push_last && !open_q && !frames_full));
    assume (!push || push_first || open_q);
  end

  // the place of the watched entry as it was pushed
  logic [COUNT_W-1:0] pushed_q;
  logic [COUNT_W-1:0] popped_q;
  logic               watch_written_q;
  logic               watch_first_q;
  logic               watch_last_q;
  logic [        1:0] watch_tag_q;
  logic               watch_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q        <= '0;
      popped_q        <= '0;
      watch_written_q <= 1'b0;
      watch_first_q   <= 1'b0;
      watch_last_q    <= 1'b0;
      watch_tag_q     <= '0;
      watch_half_q    <= 1'b0;
    end else begin
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        popped_q <= popped_q + 1'b1;
      end
      if (push && pushed_q == watch_index) begin
        watch_written_q <= 1'b1;
        watch_first_q   <= push_first;
        watch_last_q    <= push_last;
        watch_tag_q     <= push_first ? push_tag : open_tag_q;
        watch_half_q    <= push_first ? push_half : open_half_q;
      end
    end
  end

  // properties
  always_comb begin
    if (started_q && rst_n) begin
      a_place : assert (!out_valid || popped_q != watch_index || (watch_written_q &&
          out_first == watch_first_q && out_last == watch_last_q && out_tag == watch_tag_q &&
          out_half == watch_half_q));
      a_no_failed : assert (!out_valid || !out_failed);
    end
  end

endmodule
