/* verilator lint_off SYNCASYNCNET */
module prs_post_prop
  import prs_pkg::*;
(
    input logic                 core_clk,
    input logic                 core_rst_n,
    input logic                 settled,
    input logic [RING_IDX_W:0]  ring_size,
    input logic [RING_IDX_W:0]  ring_tail,
    input logic [RING_IDX_W:0]  head,
    input logic [RING_IDX_W:0]  reserved,
    input logic                 detection_taken,
    input logic                 frame_start,
    input logic [DET_W-1:0]     written_q,
    input logic [15:0]          ring_drops_q
);

  localparam int POS_W = RING_IDX_W + 2;

  // records between two pointers, counted on a line of twice the ring size
  function automatic logic [POS_W-1:0] position(input logic [RING_IDX_W:0] pointer);
    return pointer[RING_IDX_W] ? POS_W'(ring_size) + POS_W'(pointer[RING_IDX_W-1:0]) :
        POS_W'(pointer[RING_IDX_W-1:0]);
  endfunction

  function automatic logic [POS_W-1:0] distance(input logic [RING_IDX_W:0] ahead,
                                                 input logic [RING_IDX_W:0] behind);
    logic [POS_W-1:0] span;
    span = position(ahead) + (POS_W'(ring_size) << 1) - position(behind);
    return span >= (POS_W'(ring_size) << 1) ? span - (POS_W'(ring_size) << 1) : span;
  endfunction

  // the block moves head and reservation only within one ring of the tail it has seen. The
  // host may write any tail, so only the block's own moves are checked.
  a_head_behind_tail :
  assert property (@(posedge core_clk) disable iff (!core_rst_n || !settled)
      head != $past(head) |-> distance(head, ring_tail) <= POS_W'(ring_size));

  a_reserve_behind_tail :
  assert property (@(posedge core_clk) disable iff (!core_rst_n || !settled)
      reserved != $past(reserved) |-> distance(reserved, ring_tail) <= POS_W'(ring_size));

  a_head_behind_reserve :
  assert property (@(posedge core_clk) disable iff (!core_rst_n || !settled)
      head != $past(head) || reserved != $past(reserved)
      |-> distance(reserved, ring_tail) >= distance(head, ring_tail));

  // a detection of an open frame is written or counted as a ring drop, once
  a_detection_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      detection_taken |=> (written_q == $past(written_q) + 1'b1) != (ring_drops_q == $past(
      ring_drops_q) + 16'd1 || ($past(ring_drops_q) == '1 && ring_drops_q == '1)));

  a_no_record_untaken :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !detection_taken && !frame_start |=> written_q == $past(written_q) && ring_drops_q == $past(
      ring_drops_q));

endmodule
