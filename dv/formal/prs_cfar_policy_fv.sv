module prs_cfar_policy_fv
  import prs_pkg::*;
#(
    parameter int DET_COUNT_W = 10,
    parameter int COUNT_W     = 7
) (
    input logic                   core_clk,
    input logic                   core_rst_n,
    input logic                   hit_valid,
    input logic                   hit_ready,
    input logic                   eval_stop,
    input logic                   hit_push,
    input logic                   marker_push,
    input logic                   fifo_push,
    input logic                   fifo_full,
    input logic                   frames_full,
    input logic [      COUNT_W-1:0] fifo_count,
    input prs_policy_e            policy,
    input logic [DET_COUNT_W-1:0] max_dets,
    input logic [DET_COUNT_W-1:0] kept_q,
    input logic [           15:0] dropped_q,
    input logic                   frame_clear,
    input logic                   frame_closed
);

  logic started_q = 1'b0;

  always_ff @(posedge core_clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!core_rst_n);
    end
  end

  // The band search is cut, so it is assumed to offer nothing once the frame has drained.
  // The simulation checker asserts this.
  always_comb begin
    assume (!frame_closed || !hit_valid);
  end

  // the band search hands a detection over when it sees ready
  logic taken;
  logic taken_last_q;
  logic pushed_last_q;
  logic clear_last_q;
  logic [DET_COUNT_W-1:0] kept_last_q;
  logic [15:0] dropped_last_q;

  assign taken = hit_valid && hit_ready && !eval_stop;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      taken_last_q   <= 1'b0;
      pushed_last_q  <= 1'b0;
      clear_last_q   <= 1'b1;
      kept_last_q    <= '0;
      dropped_last_q <= '0;
    end else begin
      taken_last_q   <= taken;
      pushed_last_q  <= hit_push;
      clear_last_q   <= frame_clear;
      kept_last_q    <= kept_q;
      dropped_last_q <= dropped_q;
    end
  end

  // a frame start is the first push into the fifo of its frame, so it opens a queue segment
  logic opened_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      opened_q <= 1'b0;
    end else if (frame_clear) begin
      opened_q <= 1'b1;
    end
  end

  // properties
  always_comb begin
    if (started_q && core_rst_n) begin
      a_push_only_taken : assert (!hit_push || taken);
      a_push_below_full : assert (!fifo_push || !fifo_full);
      a_one_entry_per_push : assert (!(hit_push && marker_push));
      a_stall_holds : assert (!(policy == POLICY_STALL && hit_valid && !eval_stop && fifo_full && kept_q < max_dets) || !hit_ready);
      a_kept_counts_push : assert (clear_last_q || kept_q == kept_last_q + DET_COUNT_W'(pushed_last_q));
      a_start_waits_queue : assert (!frame_clear || !frames_full);
      a_push_in_frame : assert (!fifo_push || frame_clear || opened_q);
      a_drop_counted : assert (clear_last_q || dropped_q == ((taken_last_q && !pushed_last_q && dropped_last_q != '1) ? dropped_last_q + 16'd1 : dropped_last_q));
    end
  end

endmodule

bind prs_cfar prs_cfar_policy_fv #(
    .DET_COUNT_W($bits(kept_q)),
    .COUNT_W    ($bits(fifo_count))
) u_policy_fv (
    .core_clk    (core_clk),
    .core_rst_n  (core_rst_n),
    .hit_valid   (hit_valid),
    .hit_ready   (hit_ready),
    .eval_stop   (eval_stop),
    .hit_push    (hit_push),
    .marker_push (marker_push),
    .fifo_push   (fifo_push),
    .fifo_full   (fifo_full),
    .frames_full (fifo_frames_full),
    .fifo_count  (fifo_count),
    .policy      (prof_q.policy),
    .max_dets    (prof_q.max_dets),
    .kept_q      (kept_q),
    .dropped_q   (dropped_q),
    .frame_clear (state_q == ST_IDLE && in_fire),
    .frame_closed(state_q == ST_IDLE || state_q == ST_END)
);
