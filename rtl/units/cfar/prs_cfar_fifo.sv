module prs_cfar_fifo #(
    parameter int DEPTH    = 64,
    parameter int WIDTH    = 232,
    parameter int TAG_W    = 18,
    parameter int MARKER_W = 7,
    parameter int FRAMES   = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     push,
    input  logic [        WIDTH-1:0] push_data,
    input  logic                     push_first,
    input  logic                     push_last,
    input  logic [        TAG_W-1:0] push_tag,
    input  logic                     push_half,
    input  logic [     MARKER_W-1:0] push_marker,
    output logic                     frames_full,
    output logic                     out_valid,
    input  logic                     out_ready,
    output logic [        WIDTH-1:0] out_data,
    output logic                     out_failed,
    output logic                     out_first,
    output logic                     out_last,
    output logic [        TAG_W-1:0] out_tag,
    output logic                     out_half,
    output logic [     MARKER_W-1:0] out_marker,
    output logic [  $clog2(DEPTH):0] count,
    output logic                     ecc_corr,
    output logic                     ecc_uncorr,
    output logic [$clog2(DEPTH)-1:0] ecc_addr,
    output logic [        TAG_W-1:0] ecc_tag,
    input  logic                     inj_arm,
    input  logic                     inj_double,
    output logic                     inj_done
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int FRAME_INDEX_W = $clog2(FRAMES);

  if (FRAMES < 2 || FRAMES != (1 << FRAME_INDEX_W)) begin : g_frames_check
    $error("FRAMES must be a power of two of at least 2");
  end

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                half;
    logic [MARKER_W-1:0] start_marker;
    logic [MARKER_W-1:0] end_marker;
    logic [PTR_W:0]      first;
    logic [PTR_W:0]      last;
    logic                closed;
  } frame_t;

  // what the frame queue says of an entry, the marker fields of a start or end entry only
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                half;
    logic [MARKER_W-1:0] marker;
    logic                first;
    logic                last;
  } place_t;

  // count covers the ram and the two-entry output stage
  logic [PTR_W:0] count_q;
  logic [PTR_W:0] write_ptr_q;
  logic [PTR_W:0] read_ptr_q;
  logic [PTR_W:0] stored;
  logic ram_read;
  logic ram_data_valid_q;
  logic [WIDTH-1:0] ram_rdata;
  logic ram_ecc_corr;
  logic ram_ecc_uncorr;
  logic [PTR_W-1:0] ram_ecc_addr;
  logic [1:0] stage_count_q;
  logic stage_head_q;
  logic stage_tail_q;
  logic [1:0][WIDTH-1:0] stage_q;
  logic [1:0] stage_failed_q;
  place_t [1:0] stage_place_q;
  logic drop;
  logic pop;

  assign stored   = write_ptr_q - read_ptr_q;
  assign ram_read = stored != '0 && (2'(stage_count_q) + 2'(ram_data_valid_q) < 2'd2);
  assign pop      = (out_valid && out_ready) || drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  prs_ram_1r1w #(
      .DEPTH (DEPTH),
      .DATA_W(WIDTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (push),
      .waddr     (write_ptr_q[PTR_W-1:0]),
      .wdata     (push_data),
      .re        (ram_read),
      .raddr     (read_ptr_q[PTR_W-1:0]),
      .rdata     (ram_rdata),
      .ecc_corr  (ram_ecc_corr),
      .ecc_uncorr(ram_ecc_uncorr),
      .ecc_addr  (ram_ecc_addr),
      .inj_arm   (inj_arm),
      .inj_double(inj_double),
      .inj_done  (inj_done)
  );

  // The frame and the place of a read in it are taken from a queue of frame segments, one per
  // first entry, and never from the entry itself, because the kind and tag bits of an
  // uncorrectable word cannot be trusted. The segment also keeps the marker fields pushed with
  // its start and end entries (status and reason in prs_cfar) for the same reason.
  frame_t [FRAMES-1:0] frames_q;
  logic [FRAME_INDEX_W-1:0] frame_head_q;
  logic [FRAME_INDEX_W-1:0] frame_tail_q;
  logic [FRAME_INDEX_W-1:0] frame_open;
  logic [FRAME_INDEX_W:0] frame_count_q;
  logic [FRAME_INDEX_W-1:0] frame_next;
  logic frame_push;
  logic frame_close;
  logic frame_reached;
  logic frame_advance;
  logic read_started_q;
  logic [FRAME_INDEX_W-1:0] read_index;
  logic read_last;
  logic [MARKER_W-1:0] read_marker;
  place_t read_place;
  place_t read_place_q;

  assign frame_next = frame_head_q + 1'b1;
  assign frame_open = frame_tail_q - 1'b1;
  assign frame_push = push && push_first;
  assign frame_close = push && push_last;
  assign frame_reached = frame_count_q >= (FRAME_INDEX_W + 1)'(2) &&
      frames_q[frame_next].first == read_ptr_q;
  assign frame_advance = ram_read && frame_reached;
  assign frames_full = frame_count_q == (FRAME_INDEX_W + 1)'(FRAMES);

  // the very first read after reset opens the head segment, every later one is reached
  assign read_index = frame_reached ? frame_next : frame_head_q;
  assign read_marker = frame_reached ? frames_q[frame_next].start_marker :
      read_started_q ? frames_q[frame_head_q].end_marker : frames_q[frame_head_q].start_marker;
  assign read_last = !frame_reached && frames_q[read_index].closed &&
      frames_q[read_index].last == read_ptr_q;
  assign read_place = '{
          tag: frames_q[read_index].tag,
          half: frames_q[read_index].half,
          marker: read_marker,
          first: frame_reached || !read_started_q,
          last: read_last
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
    end else begin
      if (frame_push) begin
        frames_q[frame_tail_q] <= '{
            tag: push_tag,
            half: push_half,
            start_marker: push_marker,
            end_marker: '0,
            first: write_ptr_q,
            last: '0,
            closed: 1'b0
        };
      end
      if (frame_close) begin
        frames_q[frame_open].end_marker <= push_marker;
        frames_q[frame_open].last       <= write_ptr_q;
        frames_q[frame_open].closed     <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_head_q  <= '0;
      frame_tail_q  <= '0;
      frame_count_q <= '0;
    end else begin
      if (frame_advance) begin
        frame_head_q <= frame_next;
      end
      if (frame_push) begin
        frame_tail_q <= frame_tail_q + 1'b1;
      end
      if (frame_push != frame_advance) begin
        frame_count_q <= frame_push ? frame_count_q + 1'b1 : frame_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_started_q <= 1'b0;
      read_place_q   <= '0;
    end else if (ram_read) begin
      read_started_q <= 1'b1;
      read_place_q   <= read_place;
    end
  end

  // the ecc report is registered, because the decode of the wide word leaves no time for the
  // report merge behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr   <= 1'b0;
      ecc_uncorr <= 1'b0;
      ecc_addr   <= '0;
      ecc_tag    <= '0;
    end else begin
      ecc_corr   <= ram_ecc_corr;
      ecc_uncorr <= ram_ecc_uncorr;
      ecc_addr   <= ram_ecc_addr;
      ecc_tag    <= read_place_q.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_data_valid_q <= 1'b0;
      stage_count_q    <= '0;
      stage_head_q     <= 1'b0;
      stage_tail_q     <= 1'b0;
    end else begin
      ram_data_valid_q <= ram_read;
      if (ram_data_valid_q) begin
        stage_tail_q <= ~stage_tail_q;
      end
      if (pop) begin
        stage_head_q <= ~stage_head_q;
      end
      stage_count_q <= stage_count_q + 2'(ram_data_valid_q) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ram_data_valid_q) begin
      stage_q[stage_tail_q] <= ram_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_failed_q <= '0;
      stage_place_q  <= '0;
    end else if (ram_data_valid_q) begin
      stage_failed_q[stage_tail_q] <= ram_ecc_uncorr;
      stage_place_q[stage_tail_q]  <= read_place_q;
    end
  end

  // A failed entry that neither opens nor closes its frame leaves without being offered, because
  // nothing in it can be trusted and its frame is aborted by the report.
  assign drop = stage_count_q != '0 && stage_failed_q[stage_head_q] &&
      !stage_place_q[stage_head_q].first && !stage_place_q[stage_head_q].last;

  assign out_valid = stage_count_q != '0 && !drop;
  assign out_data = stage_q[stage_head_q];
  assign out_failed = stage_failed_q[stage_head_q];
  assign out_first = stage_place_q[stage_head_q].first;
  assign out_last = stage_place_q[stage_head_q].last;
  assign out_tag = stage_place_q[stage_head_q].tag;
  assign out_half = stage_place_q[stage_head_q].half;
  assign out_marker = stage_place_q[stage_head_q].marker;

  // the count is kept in a register of its own, because the full flag behind it holds back the
  // whole cfar evaluation in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count = count_q;

endmodule
