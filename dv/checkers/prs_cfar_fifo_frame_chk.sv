/* verilator lint_off SYNCASYNCNET */
module prs_cfar_fifo_frame_chk #(
    parameter int DEPTH  = 64,
    parameter int TAG_W  = 18,
    parameter int FRAMES = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      push,
    input logic                      push_first,
    input logic [         TAG_W-1:0] push_tag,
    input logic                      ram_read,
    input logic [         TAG_W-1:0] ecc_tag,
    input logic [  $clog2(FRAMES):0] frame_count,
    input logic [$clog2(FRAMES)-1:0] read_segment
);

  localparam int MODEL_W = $clog2(DEPTH) + 2;
  localparam int FRAME_INDEX_W = $clog2(FRAMES);

  // every entry belongs to the frame of the last first push at or before it
  logic                                opening;
  logic [        TAG_W-1:0]            frame_tag_q;
  logic [FRAME_INDEX_W-1:0]            segments_q;
  logic [      MODEL_W-1:0]            pushed_q;
  logic [      MODEL_W-1:0]            read_q;
  logic [        TAG_W-1:0]            model_tag_q     [2**MODEL_W];
  logic [FRAME_INDEX_W-1:0]            model_segment_q [2**MODEL_W];
  logic                                model_first_q   [2**MODEL_W];
  logic                                read_seen_q;
  logic [FRAME_INDEX_W+1:0]            unread_firsts_q;
  logic [FRAME_INDEX_W+1:0]            live;
  logic [              1:0]            report_valid_q;
  logic [              1:0][TAG_W-1:0] report_tag_q;

  assign opening = push && push_first;
  assign live = (FRAME_INDEX_W + 2)'(read_seen_q) + unread_firsts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_tag_q     <= '0;
      segments_q      <= '0;
      pushed_q        <= '0;
      read_q          <= '0;
      read_seen_q     <= 1'b0;
      unread_firsts_q <= '0;
      report_valid_q  <= '0;
      report_tag_q    <= '0;
    end else begin
      if (opening) begin
        frame_tag_q <= push_tag;
        segments_q  <= segments_q + 1'b1;
      end
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (ram_read) begin
        read_q      <= read_q + 1'b1;
        read_seen_q <= 1'b1;
      end
      if (opening != (ram_read && model_first_q[read_q])) begin
        unread_firsts_q <= opening ? unread_firsts_q + 1'b1 : unread_firsts_q - 1'b1;
      end
      report_valid_q <= {report_valid_q[0], ram_read};
      report_tag_q   <= {report_tag_q[0], model_tag_q[read_q]};
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      model_tag_q[pushed_q]     <= opening ? push_tag : frame_tag_q;
      model_segment_q[pushed_q] <= opening ? segments_q : segments_q - 1'b1;
      model_first_q[pushed_q]   <= opening;
    end
  end

  // a read takes a pushed entry and names the segment and frame of that entry
  a_read_after_push :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> read_q != pushed_q);

  a_read_segment :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> read_segment == model_segment_q[read_q]);

  a_report_frame :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid_q[1] |-> ecc_tag == report_tag_q[1]);

  // the queue holds the segment of the last read and every segment with an unread entry
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) (FRAME_INDEX_W + 2)'(frame_count) == live);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) frame_count <= (FRAME_INDEX_W + 1)'(FRAMES));

  a_queue_held :
  assert property (@(posedge clk) disable iff (!rst_n) pushed_q != read_q |-> frame_count != '0);

endmodule
