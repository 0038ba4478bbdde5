module prs_post_ring_fv
  import prs_pkg::*;
(
    input logic                  core_clk,
    input logic                  core_rst_n,
    input logic [RING_IDX_W:0]   ring_size,
    input logic [AXI_ADDR_W-1:0] ring_base,
    input logic [RING_IDX_W:0]   ring_tail,
    input logic                  ring_restart,
    input logic [RING_IDX_W:0]   head,
    input logic [RING_IDX_W:0]   reserved,
    input logic                  detection_taken,
    input logic                  frame_start,
    input logic [DET_W-1:0]      written_q,
    input logic [15:0]           ring_drops_q
);

  localparam int POS_W = RING_IDX_W + 2;
  localparam int RING_SIZE = 4;

  logic started_q = 1'b0;
  logic [RING_IDX_W:0] size_q;
  logic [AXI_ADDR_W-1:0] base_q;

  // fixed ring settings, never written again, so the ring is never restarted
  // A four-record ring reaches full and wraps within the depth of the proof.
  always_ff @(posedge core_clk) begin
    started_q <= 1'b1;
    size_q    <= size_q;
    base_q    <= base_q;
  end

  always_comb begin
    if (!started_q) begin
      assume (!core_rst_n);
    end
    assume (size_q == (RING_IDX_W + 1)'(RING_SIZE));
    assume (ring_size == size_q);
    assume (ring_base == base_q);
    assume (!ring_restart);
  end

  // records between two pointers, counted on a line of twice the ring size
  function automatic logic [POS_W-1:0] position(input logic [RING_IDX_W:0] pointer);
    return pointer[RING_IDX_W] ? POS_W'(size_q) + POS_W'(pointer[RING_IDX_W-1:0]) : POS_W'(pointer[RING_IDX_W-1:0]);
  endfunction

  function automatic logic [POS_W-1:0] distance(input logic [RING_IDX_W:0] ahead,
                                                 input logic [RING_IDX_W:0] behind);
    logic [POS_W-1:0] span;
    span = position(ahead) + (POS_W'(size_q) << 1) - position(behind);
    return span >= (POS_W'(size_q) << 1) ? span - (POS_W'(size_q) << 1) : span;
  endfunction

  // the host reads forward from its tail and never past the published head
  logic [RING_IDX_W:0] tail_last_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tail_last_q <= '0;
    end else begin
      tail_last_q <= ring_tail;
    end
  end

  always_comb begin
    assume (!core_rst_n || ring_tail[RING_IDX_W-1:0] < size_q[RING_IDX_W-1:0] || size_q[RING_IDX_W]);
    assume (!core_rst_n || distance(head, ring_tail) <= distance(head, tail_last_q));
  end

  // ring accounting of detections
  logic taken_last_q;
  logic start_last_q;
  logic [DET_W-1:0] written_last_q;
  logic [15:0] drops_last_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      taken_last_q   <= 1'b0;
      start_last_q   <= 1'b1;
      written_last_q <= '0;
      drops_last_q   <= '0;
    end else begin
      taken_last_q   <= detection_taken;
      start_last_q   <= frame_start;
      written_last_q <= written_q;
      drops_last_q   <= ring_drops_q;
    end
  end

  logic written_step;
  logic drops_step;

  assign written_step = written_q == written_last_q + 1'b1;
  assign drops_step   = ring_drops_q == drops_last_q + 1'b1 || (drops_last_q == '1 && ring_drops_q == '1);

  // properties
  always_comb begin
    if (started_q && core_rst_n) begin
      a_head_behind_tail : assert (distance(head, ring_tail) <= POS_W'(size_q));
      a_reserve_behind_tail : assert (distance(reserved, ring_tail) <= POS_W'(size_q));
      a_head_behind_reserve : assert (distance(reserved, ring_tail) >= distance(head, ring_tail));
      a_detection_once : assert (start_last_q || (taken_last_q ? (written_step != drops_step)
                                 : (written_q == written_last_q && ring_drops_q == drops_last_q)));
    end
  end

endmodule

bind prs_post prs_post_ring_fv u_ring_fv (
    .core_clk       (core_clk),
    .core_rst_n     (core_rst_n),
    .ring_size      (regs_post_cfg.ring_size),
    .ring_base      (regs_post_cfg.ring_base),
    .ring_tail      (regs_post_cfg.ring_tail),
    .ring_restart   (regs_post_ring_restart),
    .head           (post_regs_head),
    .reserved       (resv_q),
    .detection_taken(in_fire && in_data && state_q == FRM_OPEN && !frame_aborted),
    .frame_start    (in_fire && in_sof && state_q == FRM_IDLE),
    .written_q      (written_q),
    .ring_drops_q   (ring_drops_q)
);
