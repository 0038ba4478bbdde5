module prs_rfft_chk
  import prs_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_valid,
    input prs_cap_t                     in_data,
    input logic                         out_valid,
    input prs_rng_t                     out_data,
    input logic         [NUM_LANES-1:0] lane_valid,
    input logic         [NUM_LANES-1:0] lane_start,
    input logic                         marker_valid,
    input logic                         marker_full,
    input logic                         reorder_overlap,
    input prs_ecc_evt_t                 ecc_evt
);

  // tag held between start and end markers, at the input and at the output
  logic           in_open_q;
  prs_tag_t       in_tag_q;
  logic           out_open_q;
  prs_tag_t       out_tag_q;
  logic           out_in_chirp_q;
  logic     [1:0] out_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
      in_tag_q  <= '0;
    end else if (in_valid) begin
      if (in_data.kind == KIND_SOF) begin
        in_open_q <= 1'b1;
        in_tag_q  <= in_data.tag;
      end else if (in_data.kind == KIND_EOF) begin
        in_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q     <= 1'b0;
      out_tag_q      <= '0;
      out_in_chirp_q <= 1'b0;
      out_chan_q     <= '0;
    end else if (out_valid) begin
      if (out_data.kind == KIND_SOF) begin
        out_open_q <= 1'b1;
        out_tag_q  <= out_data.tag;
      end else if (out_data.kind == KIND_EOF) begin
        out_open_q <= 1'b0;
      end else begin
        out_in_chirp_q <= !out_data.chirp_last;
        out_chan_q     <= out_data.chan + 1'b1;
      end
    end
  end

  in_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_open_q && in_data.kind != KIND_SOF |-> in_data.tag == in_tag_q);

  out_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_open_q && out_data.kind != KIND_SOF |-> out_data.tag == out_tag_q);

  // a marker never cuts a chirp at the output
  out_marker_between_chirps :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind != KIND_DATA |-> !out_in_chirp_q);

  out_chirp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_DATA |->
      (out_data.chirp_first == !out_in_chirp_q) && (out_data.chan == (out_in_chirp_q ? out_chan_q : 2'd0)));

  out_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_DATA |-> out_data.exponent <= EXP_W'(12));

  // the four pipelines move in step
  lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_valid == '0 || lane_valid == '1) && (lane_start == '0 || lane_start == '1));

  marker_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) marker_valid |-> !marker_full);

  reorder_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) !reorder_overlap);

  // a poisoned chirp is reported as its first vector leaves, or a few cycles later when held
  logic     chirp_seen_q;
  prs_tag_t chirp_tag_q;
  logic     chirp_first_now;

  assign chirp_first_now = out_valid && out_data.kind == KIND_DATA && out_data.chirp_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_seen_q <= 1'b0;
      chirp_tag_q  <= '0;
    end else if (chirp_first_now) begin
      chirp_seen_q <= 1'b1;
      chirp_tag_q  <= out_data.tag;
    end
  end

  delay_report_with_chirp :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_evt.uncorr && ecc_evt.ram == RAM_RFFT_DLY && ecc_evt.tag_valid |->
      (chirp_first_now && ecc_evt.tag == out_data.tag) || (chirp_seen_q && ecc_evt.tag == chirp_tag_q));

endmodule
