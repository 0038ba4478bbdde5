module prs_cube_wr_chk
  import prs_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input prs_rng_t          in_data,
    input logic        [3:0] range_log2,
    input logic              hold,
    input logic              wr_valid,
    input logic              wr_ready,
    input prs_wr_req_t       wr,
    input logic              wdat_valid,
    input logic              wdat_ready,
    input prs_wr_dat_t       wdat,
    input logic              wrsp_valid,
    input logic              done_valid,
    input prs_cap_done_t     done,
    input logic              abort_req,
    input prs_tag_t          abort_tag,
    input logic              is_data,
    input logic              beat_push,
    input logic              overflow,
    input logic              discard,
    input logic              frame_table_full,
    input logic        [7:0] buffered,
    input logic        [2:0] skid_credits,
    input logic        [5:0] bursts,
    input logic              overrun
);

  // an overrun drops data only once the beat buffer or the burst queue is full
  overrun_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) overrun |-> buffered >= 8'd127 || bursts >= 6'd31);

  // credits, skid entries and the read in flight always add up to the two skid entries
  skid_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) skid_credits == 3'd2);

  // tag held between the markers at the input
  logic           open_q;
  prs_tag_t       tag_q;
  logic     [3:0] frame_log2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      tag_q        <= '0;
      frame_log2_q <= '0;
    end else if (in_valid && in_data.kind == KIND_SOF) begin
      open_q       <= 1'b1;
      tag_q        <= in_data.tag;
      frame_log2_q <= range_log2;
    end else if (in_valid && in_data.kind == KIND_EOF) begin
      open_q <= 1'b0;
    end
  end

  in_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && open_q && in_data.kind != KIND_SOF |-> in_data.tag == tag_q);

  frame_table_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_data.kind == KIND_SOF |-> !frame_table_full);

  // every vector of a kept chirp goes into exactly one tile beat half
  logic [12:0] vectors_q;
  logic [12:0] beats_q;
  logic [12:0] vectors;
  logic [12:0] beats;

  assign vectors = (in_data.chirp_first ? 13'd0 : vectors_q) + 13'd1;
  assign beats   = (in_data.chirp_first ? 13'd0 : beats_q) + 13'(beat_push && !overflow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vectors_q <= '0;
      beats_q   <= '0;
    end else if (is_data) begin
      vectors_q <= vectors;
      beats_q   <= beats;
    end
  end

  chirp_samples_into_tiles :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_data && in_data.chirp_last && !overflow && !discard |->
      vectors == (13'd4 << frame_log2_q) && beats == (13'd2 << frame_log2_q));

  elastic_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) buffered <= 8'd128);

  // handshakes
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr
  ));

  data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdat_valid && !wdat_ready |=> wdat_valid && $stable(
      wdat
  ));

  logic wr_shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_shown_q <= 1'b0;
    end else begin
      wr_shown_q <= wr_valid && !wr_ready;
    end
  end

  no_new_request_on_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_shown_q |-> !hold);

  // only the single-beat exponent bursts write part of a beat
  tile_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr.len != '0 |-> &wr.last_byte);

  // data never ahead of its request, responses never ahead of requests
  logic [15:0] request_beats_q;
  logic [15:0] data_beats_q;
  logic [15:0] requests_q;
  logic [15:0] responses_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_beats_q <= '0;
      data_beats_q    <= '0;
      requests_q      <= '0;
      responses_q     <= '0;
    end else begin
      if (wr_valid && wr_ready) begin
        request_beats_q <= request_beats_q + 16'(wr.len) + 16'd1;
        requests_q      <= requests_q + 16'd1;
      end
      if (wdat_valid && wdat_ready) begin
        data_beats_q <= data_beats_q + 16'd1;
      end
      if (wrsp_valid) begin
        responses_q <= responses_q + 16'd1;
      end
    end
  end

  data_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdat_valid |-> data_beats_q != request_beats_q);

  response_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) wrsp_valid |-> responses_q != requests_q);

  // a frame is reported done once and offers no burst after that
  logic               done_seen_q;
  logic [FRAME_W-1:0] done_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q  <= 1'b0;
      done_frame_q <= '0;
    end else if (done_valid) begin
      done_seen_q  <= 1'b1;
      done_frame_q <= done.tag.frame;
    end
  end

  done_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> !(done_seen_q && done.tag.frame == done_frame_q));

  no_request_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> !(done_seen_q && wr.tag.frame == done_frame_q));

  // the first overrun of a frame requests its abort in the next cycle, and no frame requests twice
  logic requested_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= 1'b0;
    end else if (in_valid && in_data.kind == KIND_SOF) begin
      requested_q <= 1'b0;
    end else if (abort_req) begin
      requested_q <= 1'b1;
    end
  end

  overrun_requests_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      overrun && !discard |=> abort_req && abort_tag == $past(
      tag_q
  ));

  abort_only_after_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req |-> $past(overrun && !discard));

  abort_once_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req |-> !requested_q);

  // peak fill of the elastic buffer, reported at the end of a run
  logic [7:0] peak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= '0;
    end else if (buffered > peak_q) begin
      peak_q <= buffered;
    end
  end

  final $display("cube_wr elastic peak fill: %0d beats", peak_q);

endmodule
