module prs_cfar_fifo_frame_fv #(
    parameter int DEPTH    = 8,
    parameter int TAG_W    = 2,
    parameter int MARKER_W = 2,
    parameter int FRAMES   = 4
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 push,
    input logic                                                 push_first,
    input logic [         TAG_W-1:0]                            push_tag,
    input logic                                                 frames_full,
    input logic [   $clog2(DEPTH):0]                            count,
    input logic                                                 ram_read,
    input logic                                                 ecc_corr,
    input logic                                                 ecc_uncorr,
    input logic [         TAG_W-1:0]                            ecc_tag,
    input logic [  $clog2(FRAMES):0]                            frame_count,
    input logic [$clog2(FRAMES)-1:0]                            read_segment,
    input logic [   $clog2(DEPTH):0]                            write_ptr,
    input logic [   $clog2(DEPTH):0]                            read_ptr,
    input logic [        FRAMES-1:0][TAG_W+2*MARKER_W+2*$clog2(DEPTH)+3:0] frames,
    input logic [$clog2(FRAMES)-1:0]                            frame_head,
    input logic [$clog2(FRAMES)-1:0]                            frame_tail,
    input logic [         TAG_W-1:0]                            read_tag,
    input logic [               1:0]                            stage_count,
    input logic                                                 ram_data_valid
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int FRAME_INDEX_W = $clog2(FRAMES);

  // the queue slots as prs_cfar_fifo packs them
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                half;
    logic [MARKER_W-1:0] start_marker;
    logic [MARKER_W-1:0] end_marker;
    logic [PTR_W:0]      first;
    logic [PTR_W:0]      last;
    logic                closed;
  } frame_t;

  frame_t [FRAMES-1:0] slot;

  assign slot = frames;

  // reset first, and a watched entry picked by the solver
  logic started_q = 1'b0;
  logic [PTR_W:0] watch_index;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    watch_index <= watch_index;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // prs_cfar opens a frame with its first push, and holds a start marker back below the fifo
  // and queue limits, which the policy proof and the prs_cfar checker show
  logic opening;
  logic opened_q;

  assign opening = push && push_first;

  always_comb begin
    assume (!push || count < (PTR_W + 1)'(DEPTH));
    assume (!push || push_first || opened_q);
    assume (!opening || !frames_full);
  end

  // reference frames, one segment per first push
  logic [        TAG_W-1:0] frame_tag_q;
  logic [FRAME_INDEX_W-1:0] segments_q;
  logic [        TAG_W-1:0] entry_tag;
  logic [FRAME_INDEX_W-1:0] entry_segment;
  logic [          PTR_W:0] pushed_q;
  logic [          PTR_W:0] read_q;
  logic [        DEPTH-1:0] first_q;
  logic                     read_first;
  logic                     read_seen_q;
  logic [FRAME_INDEX_W+1:0] unread_firsts_q;
  logic [FRAME_INDEX_W+1:0] live;

  assign entry_tag = opening ? push_tag : frame_tag_q;
  assign entry_segment = opening ? segments_q : segments_q - 1'b1;
  assign read_first = first_q[read_q[PTR_W-1:0]];
  assign live = (FRAME_INDEX_W + 2)'(read_seen_q) + unread_firsts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q        <= 1'b0;
      frame_tag_q     <= '0;
      segments_q      <= '0;
      pushed_q        <= '0;
      read_q          <= '0;
      first_q         <= '0;
      read_seen_q     <= 1'b0;
      unread_firsts_q <= '0;
    end else begin
      if (opening) begin
        opened_q    <= 1'b1;
        frame_tag_q <= push_tag;
        segments_q  <= segments_q + 1'b1;
      end
      if (push) begin
        pushed_q                     <= pushed_q + 1'b1;
        first_q[pushed_q[PTR_W-1:0]] <= opening;
      end
      if (ram_read) begin
        read_q      <= read_q + 1'b1;
        read_seen_q <= 1'b1;
      end
      if (opening != (ram_read && read_first)) begin
        unread_firsts_q <= opening ? unread_firsts_q + 1'b1 : unread_firsts_q - 1'b1;
      end
    end
  end

  // the watched entry and its report two cycles after its read
  logic                     watch_push;
  logic                     watch_read;
  logic [        TAG_W-1:0] watch_tag_q;
  logic [FRAME_INDEX_W-1:0] watch_segment_q;
  logic [              1:0] watch_read_q;

  assign watch_push = push && pushed_q == watch_index;
  assign watch_read = ram_read && read_q == watch_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_tag_q     <= '0;
      watch_segment_q <= '0;
      watch_read_q    <= '0;
    end else begin
      if (watch_push) begin
        watch_tag_q     <= entry_tag;
        watch_segment_q <= entry_segment;
      end
      watch_read_q <= {watch_read_q[0], watch_read};
    end
  end

  // properties
  always_comb begin
    if (started_q && rst_n) begin
      a_read_after_push : assert (!ram_read || read_q != pushed_q);
      a_read_segment : assert (!watch_read || read_segment == watch_segment_q);
      a_report_frame : assert (!watch_read_q[1] || ecc_tag == watch_tag_q);
      a_queue_count : assert ((FRAME_INDEX_W + 2)'(frame_count) == live);
      a_queue_bound : assert (frame_count <= (FRAME_INDEX_W + 1)'(FRAMES));
      a_queue_held : assert (pushed_q == read_q || frame_count != '0);
    end
  end

  // Queue positions of the segments with an unread first entry, in order. The position of the
  // head segment counts only until the first read, because it is the segment of the last read.
  logic [          PTR_W:0]                    stored;
  logic [       FRAMES-1:0]                    position_valid;
  logic [       FRAMES-1:0][FRAME_INDEX_W-1:0] position_slot;
  logic [       FRAMES-1:0][          PTR_W:0] position_distance;
  logic                                        positions_ordered;
  logic [FRAME_INDEX_W+1:0]                    window_firsts;
  logic [          PTR_W:0]                    watch_distance;
  logic                                        watch_stored;
  logic [  FRAME_INDEX_W:0]                    watch_position;
  logic [FRAME_INDEX_W-1:0]                    watch_slot;

  always_comb begin
    stored = write_ptr - read_ptr;
    positions_ordered = 1'b1;
    for (int k = 0; k < FRAMES; k++) begin
      position_slot[k] = frame_head + FRAME_INDEX_W'(k);
      position_valid[k] = (FRAME_INDEX_W + 1)'(k) < frame_count && (k != 0 || !read_seen_q);
      position_distance[k] = slot[position_slot[k]].first - read_ptr;
      if (position_valid[k]) begin
        positions_ordered &= position_distance[k] < stored &&
            first_q[slot[position_slot[k]].first[PTR_W-1:0]];
      end
      for (int j = 0; j < k; j++) begin
        if (position_valid[j] && position_valid[k]) begin
          positions_ordered &= position_distance[j] < position_distance[k];
        end
      end
    end

    window_firsts = '0;
    for (int j = 0; j < DEPTH; j++) begin
      if ((PTR_W + 1)'(j) < stored && first_q[PTR_W'(read_ptr)+PTR_W'(j)]) begin
        window_firsts += 1'b1;
      end
    end

    watch_distance = watch_index - read_ptr;
    watch_stored   = watch_distance < stored;
    watch_position = '0;
    for (int k = 0; k < FRAMES; k++) begin
      if (position_valid[k] && position_distance[k] <= watch_distance) begin
        watch_position += 1'b1;
      end
    end
    watch_slot = frame_head + FRAME_INDEX_W'(watch_position) - FRAME_INDEX_W'(!read_seen_q);
  end

  // invariants that close the induction
  always_comb begin
    if (started_q && rst_n) begin
      i_pointers : assert (pushed_q == write_ptr && read_q == read_ptr);
      i_fill :
      assert (count == stored + (PTR_W + 1)'(stage_count) + (PTR_W + 1)'(ram_data_valid) &&
          3'(stage_count) + 3'(ram_data_valid) <= 3'd2 && stored <= (PTR_W + 1)'(DEPTH));
      i_tail : assert (segments_q == frame_tail);
      i_ring : assert (frame_head + FRAME_INDEX_W'(frame_count) == frame_tail);
      i_closed :
      assert (opened_q || (frame_count == '0 && pushed_q == '0 && read_q == '0 &&
          !read_seen_q && frame_head == '0));
      i_open : assert (!opened_q || frame_count != '0);
      i_latest : assert (!opened_q || slot[frame_tail-1'b1].tag == frame_tag_q);
      i_first : assert (read_seen_q || !opened_q || slot[frame_head].first == read_ptr);
      i_positions : assert (positions_ordered);
      i_window : assert (window_firsts == unread_firsts_q);
      i_watch :
      assert (!watch_stored || (watch_segment_q == watch_slot &&
          slot[watch_segment_q].tag == watch_tag_q));
      i_watch_read :
      assert (!watch_read_q[0] || (read_tag == watch_tag_q && read_q == watch_index + 1'b1));
      i_watch_report :
      assert (!watch_read_q[1] || (read_q - watch_index) inside {(PTR_W + 1)'(1), (PTR_W + 1)'(2)});
    end
  end

  // frames of one entry, a full queue in reused slots, reads past the pointer wrap, reports of a
  // later frame and of a frame with nothing left to read
  logic single_q;
  logic wrapped_q;
  logic reused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_q  <= 1'b0;
      wrapped_q <= 1'b0;
      reused_q  <= 1'b0;
    end else begin
      if (ram_read) begin
        single_q <= read_first && read_seen_q;
      end
      if (opening && segments_q == '1) begin
        wrapped_q <= 1'b1;
      end
      if (opening && wrapped_q) begin
        reused_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      c_single_frames : cover (ram_read && read_first && single_q);
      c_queue_full : cover (frames_full && count < (PTR_W + 1)'(DEPTH) && reused_q);
      c_pointer_wrap : cover (ram_read && read_first && read_seen_q && read_q == '0);
      c_report_later : cover (ecc_uncorr && watch_read_q[1] && ecc_tag != frame_tag_q);
      c_report_emptied :
      cover (ecc_corr && pushed_q == read_q && frame_count == (FRAME_INDEX_W + 1)'(1));
    end
  end

endmodule

bind prs_cfar_fifo prs_cfar_fifo_frame_fv #(
    .DEPTH   (DEPTH),
    .TAG_W   (TAG_W),
    .MARKER_W(MARKER_W),
    .FRAMES  (FRAMES)
) u_frame_fv (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .push_first    (push_first),
    .push_tag      (push_tag),
    .frames_full   (frames_full),
    .count         (count),
    .ram_read      (ram_read),
    .ecc_corr      (ecc_corr),
    .ecc_uncorr    (ecc_uncorr),
    .ecc_tag       (ecc_tag),
    .frame_count   (frame_count_q),
    .read_segment  (read_index),
    .write_ptr     (write_ptr_q),
    .read_ptr      (read_ptr_q),
    .frames        (frames_q),
    .frame_head    (frame_head_q),
    .frame_tail    (frame_tail_q),
    .read_tag      (read_place_q.tag),
    .stage_count   (stage_count_q),
    .ram_data_valid(ram_data_valid_q)
);
