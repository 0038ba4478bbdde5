module prs_cfar_fifo_place_fv #(
    parameter  int DEPTH    = 4,
    parameter  int WIDTH    = 3,
    parameter  int TAG_W    = 2,
    parameter  int MARKER_W = 2,
    parameter  int FRAMES   = 2,
    localparam int PTR_W    = $clog2(DEPTH),
    localparam int CODE_W   = WIDTH + $clog2(WIDTH + $clog2(WIDTH) + 1) + 1,
    localparam int FRAME_W  = TAG_W + 2 * MARKER_W + 2 * PTR_W + 4,
    localparam int PLACE_W  = TAG_W + MARKER_W + 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   push,
    input logic                                   push_first,
    input logic                                   push_last,
    input logic [         TAG_W-1:0]              push_tag,
    input logic                                   push_half,
    input logic [      MARKER_W-1:0]              push_marker,
    input logic                                   frames_full,
    input logic                                   out_valid,
    input logic                                   out_ready,
    input logic                                   out_failed,
    input logic                                   out_first,
    input logic                                   out_last,
    input logic [         TAG_W-1:0]              out_tag,
    input logic                                   out_half,
    input logic [      MARKER_W-1:0]              out_marker,
    input logic [           PTR_W:0]              count,
    input logic                                   inj_arm,
    input logic [           PTR_W:0]              write_ptr,
    input logic [           PTR_W:0]              read_ptr,
    input logic [        FRAMES-1:0][FRAME_W-1:0] frames,
    input logic [$clog2(FRAMES)-1:0]              frame_head,
    input logic [$clog2(FRAMES)-1:0]              frame_tail,
    input logic [  $clog2(FRAMES):0]              frame_count,
    input logic                                   read_started,
    input logic [       PLACE_W-1:0]              read_place,
    input logic                                   ram_data_valid,
    input logic [               1:0]              stage_count,
    input logic                                   stage_head,
    input logic                                   stage_tail,
    input logic [               1:0]              stage_failed,
    input logic [               1:0][PLACE_W-1:0] stage_place,
    input logic                                   ram_read_valid,
    input logic [        CODE_W-1:0]              ram_read_code,
    input logic [        CODE_W-1:0]              ram_memory    [DEPTH]
);

  localparam int COUNT_W = PTR_W + 3;
  localparam int FRAME_INDEX_W = $clog2(FRAMES);

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                half;
    logic [MARKER_W-1:0] start_marker;
    logic [MARKER_W-1:0] end_marker;
    logic [PTR_W:0]      first;
    logic [PTR_W:0]      last;
    logic                closed;
  } frame_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                half;
    logic [MARKER_W-1:0] marker;
    logic                first;
    logic                last;
  } place_t;

  // the marker fields of an entry count only on a first or last entry
  function automatic logic same_place(input place_t actual, input place_t expected);
    return actual.tag == expected.tag && actual.half == expected.half &&
        actual.first == expected.first && actual.last == expected.last &&
        (!(expected.first || expected.last) || actual.marker == expected.marker);
  endfunction

  frame_t [FRAMES-1:0] slot;
  place_t read_place_q;
  place_t [1:0] stage;

  assign slot = frames;
  assign read_place_q = read_place;
  assign stage = stage_place;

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
    assume (!inj_arm);
  end

  // pushes as prs_cfar makes them: below the full marks, a first entry opens a frame and a last
  // one closes it
  logic open_q;
  logic [TAG_W-1:0] open_tag_q;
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
    assume (!push || count < (PTR_W + 1)'(DEPTH));
    assume (!push_first || (push && !push_last && !open_q && !frames_full));
    assume (!push || push_first || open_q);
  end

  // the place of the watched entry as it was pushed
  logic [ COUNT_W-1:0] pushed_q;
  logic [ COUNT_W-1:0] popped_q;
  logic                watch_written_q;
  logic                watch_first_q;
  logic                watch_last_q;
  logic [   TAG_W-1:0] watch_tag_q;
  logic                watch_half_q;
  logic [MARKER_W-1:0] watch_marker_q;
  logic [MARKER_W-1:0] push_place_marker;

  assign push_place_marker = push_first || push_last ? push_marker : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q        <= '0;
      popped_q        <= '0;
      watch_written_q <= 1'b0;
      watch_first_q   <= 1'b0;
      watch_last_q    <= 1'b0;
      watch_tag_q     <= '0;
      watch_half_q    <= 1'b0;
      watch_marker_q  <= '0;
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
        watch_marker_q  <= push_place_marker;
      end
    end
  end

  // properties
  always_comb begin
    if (started_q && rst_n) begin
      a_place :
      assert (!out_valid || popped_q != watch_index || (watch_written_q &&
          out_first == watch_first_q && out_last == watch_last_q && out_tag == watch_tag_q &&
          out_half == watch_half_q && (!(watch_first_q || watch_last_q) ||
          out_marker == watch_marker_q)));
      a_no_failed : assert (!out_valid || !out_failed);
    end
  end

  // place of every entry in the ram, kept until the entry leaves the output stage
  place_t [DEPTH-1:0] entry_q;
  logic               opened_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q <= 1'b0;
    end else if (push) begin
      opened_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr[PTR_W-1:0]] <= '{
          tag: push_first ? push_tag : open_tag_q,
          half: push_first ? push_half : open_half_q,
          marker: push_place_marker,
          first: push_first,
          last: push_last
      };
    end
  end

  // ecc state of the stored words
  logic [DEPTH-1:0] word_uncorrectable;
  logic             read_code_uncorrectable;

  for (genvar index = 0; index < DEPTH; index++) begin : g_word
    logic [WIDTH-1:0] data;
    logic             corrected;

    prs_secded_dec #(
        .DATA_W(WIDTH)
    ) u_dec (
        .code_in      (ram_memory[index]),
        .data_out     (data),
        .corrected    (corrected),
        .uncorrectable(word_uncorrectable[index])
    );
  end

  logic [WIDTH-1:0] read_code_data;
  logic             read_code_corrected;

  prs_secded_dec #(
      .DATA_W(WIDTH)
  ) u_read_dec (
      .code_in      (ram_read_code),
      .data_out     (read_code_data),
      .corrected    (read_code_corrected),
      .uncorrectable(read_code_uncorrectable)
  );

  // Queue positions of the frames with an unread first entry, in order, and the frame of every
  // stored entry. The head position counts only until the first read, because after it the head
  // is the frame of the last read.
  logic [          PTR_W:0]                    stored;
  logic [          PTR_W:0]                    in_flight;
  logic [       FRAMES-1:0]                    position_valid;
  logic [       FRAMES-1:0][FRAME_INDEX_W-1:0] position_slot;
  logic [       FRAMES-1:0][          PTR_W:0] position_distance;
  logic                                        positions_ordered;
  logic [          PTR_W:0]                    positions;
  logic [          PTR_W:0]                    window_firsts;
  logic                                        entries_placed;
  logic                                        words_clean;
  logic [  FRAME_INDEX_W:0]                    entry_position;
  logic [FRAME_INDEX_W-1:0]                    entry_slot;
  logic [          PTR_W:0]                    entry_pointer;
  logic                                        stage_matches;
  logic [      COUNT_W-1:0]                    watch_distance;

  always_comb begin
    stored = write_ptr - read_ptr;
    in_flight = (PTR_W + 1)'(stage_count) + (PTR_W + 1)'(ram_data_valid);
    positions_ordered = 1'b1;
    positions = '0;
    for (int k = 0; k < FRAMES; k++) begin
      position_slot[k] = frame_head + FRAME_INDEX_W'(k);
      position_valid[k] = (FRAME_INDEX_W + 1)'(k) < frame_count && (k != 0 || !read_started);
      position_distance[k] = slot[position_slot[k]].first - read_ptr;
      if (position_valid[k]) begin
        positions += 1'b1;
        positions_ordered &= position_distance[k] < stored &&
            entry_q[slot[position_slot[k]].first[PTR_W-1:0]].first;
      end
      for (int j = 0; j < k; j++) begin
        if (position_valid[j] && position_valid[k]) begin
          positions_ordered &= position_distance[j] < position_distance[k];
        end
      end
    end

    window_firsts = '0;
    entries_placed = 1'b1;
    words_clean = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      entry_pointer  = read_ptr + (PTR_W + 1)'(j);
      entry_position = '0;
      for (int k = 0; k < FRAMES; k++) begin
        if (position_valid[k] && position_distance[k] <= (PTR_W + 1)'(j)) begin
          entry_position += 1'b1;
        end
      end
      entry_slot = frame_head + FRAME_INDEX_W'(entry_position) - FRAME_INDEX_W'(!read_started);
      if ((PTR_W + 1)'(j) < stored) begin
        if (entry_q[entry_pointer[PTR_W-1:0]].first) begin
          window_firsts += 1'b1;
          entries_placed &= !entry_q[entry_pointer[PTR_W-1:0]].last;
        end
        entries_placed &= entry_q[entry_pointer[PTR_W-1:0]].tag == slot[entry_slot].tag &&
            entry_q[entry_pointer[PTR_W-1:0]].half == slot[entry_slot].half &&
            entry_q[entry_pointer[PTR_W-1:0]].last ==
            (slot[entry_slot].closed && slot[entry_slot].last == entry_pointer) &&
            (!entry_q[entry_pointer[PTR_W-1:0]].first ||
            entry_q[entry_pointer[PTR_W-1:0]].marker == slot[entry_slot].start_marker) &&
            (!entry_q[entry_pointer[PTR_W-1:0]].last ||
            entry_q[entry_pointer[PTR_W-1:0]].marker == slot[entry_slot].end_marker);
        words_clean &= !word_uncorrectable[entry_pointer[PTR_W-1:0]];
      end
    end

    // output stage entries in order
    stage_matches = 1'b1;
    for (int j = 0; j < 2; j++) begin
      entry_pointer = read_ptr - in_flight + (PTR_W + 1)'(j);
      if (2'(j) < stage_count) begin
        stage_matches &= same_place(stage[stage_head^1'(j)], entry_q[entry_pointer[PTR_W-1:0]]) &&
            !stage_failed[stage_head^1'(j)];
      end
    end

    watch_distance = watch_index - popped_q;
  end

  // invariants that close the induction
  always_comb begin
    if (started_q && rst_n) begin
      i_fill :
      assert (count == stored + in_flight && in_flight <= (PTR_W + 1)'(2) &&
          stored <= (PTR_W + 1)'(DEPTH) && stage_tail == (stage_head ^ stage_count[0]) &&
          ram_read_valid == ram_data_valid);
      i_counts : assert (pushed_q - popped_q == COUNT_W'(count) && pushed_q[PTR_W:0] == write_ptr);
      i_ring : assert (frame_head + FRAME_INDEX_W'(frame_count) == frame_tail);
      i_bound : assert (frame_count <= (FRAME_INDEX_W + 1)'(FRAMES));
      i_closed :
      assert (opened_q || (frame_count == '0 && write_ptr == '0 && read_ptr == '0 &&
          !read_started && frame_head == '0 && !open_q));
      i_started : assert (read_started || read_ptr == '0);
      i_first :
      assert (read_started || !opened_q || (slot[frame_head].first == read_ptr &&
          frame_count != '0));
      i_open : assert (!opened_q || (frame_count != '0 && open_q == !slot[frame_tail-1'b1].closed));
      i_open_place :
      assert (!open_q || (slot[frame_tail-1'b1].tag == open_tag_q &&
          slot[frame_tail-1'b1].half == open_half_q));
      i_positions : assert (positions_ordered);
      i_window : assert (window_firsts == positions);
      i_entries : assert (entries_placed && words_clean);
      i_read :
      assert (!ram_data_valid || same_place(read_place_q, entry_q[read_ptr[PTR_W-1:0]-1'b1]));
      i_read_code : assert (!ram_data_valid || !read_code_uncorrectable);
      i_stage : assert (stage_matches);
      i_watch :
      assert (watch_distance >= COUNT_W'(count) || (watch_written_q &&
          entry_q[watch_index[PTR_W-1:0]] == place_t
'{
              tag: watch_tag_q,
              half: watch_half_q,
              marker: watch_marker_q,
              first: watch_first_q,
              last: watch_last_q
          }
      ));
    end
  end

endmodule

bind prs_cfar_fifo prs_cfar_fifo_place_fv #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .TAG_W   (TAG_W),
    .MARKER_W(MARKER_W),
    .FRAMES  (FRAMES)
) u_place_fv (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .push_first    (push_first),
    .push_last     (push_last),
    .push_tag      (push_tag),
    .push_half     (push_half),
    .push_marker   (push_marker),
    .frames_full   (frames_full),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_failed    (out_failed),
    .out_first     (out_first),
    .out_last      (out_last),
    .out_tag       (out_tag),
    .out_half      (out_half),
    .out_marker    (out_marker),
    .count         (count),
    .inj_arm       (inj_arm),
    .write_ptr     (write_ptr_q),
    .read_ptr      (read_ptr_q),
    .frames        (frames_q),
    .frame_head    (frame_head_q),
    .frame_tail    (frame_tail_q),
    .frame_count   (frame_count_q),
    .read_started  (read_started_q),
    .read_place    (read_place_q),
    .ram_data_valid(ram_data_valid_q),
    .stage_count   (stage_count_q),
    .stage_head    (stage_head_q),
    .stage_tail    (stage_tail_q),
    .stage_failed  (stage_failed_q),
    .stage_place   (stage_place_q),
    .ram_read_valid(u_ram.read_valid_q),
    .ram_read_code (u_ram.read_code),
    .ram_memory    (u_ram.g_flop.u_core.memory)
);
