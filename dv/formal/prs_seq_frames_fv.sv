module prs_seq_frames_fv
  import prs_pkg::*;
#(
    parameter int TABLE_DEPTH = 16,
    parameter int ENTRY_BITS  = 64,
    parameter int OFFERS      = RD_PORTS + WR_PORTS
) (
    input logic                                        core_clk,
    input logic                                        core_rst_n,
    input logic                                        ing_seq_start_req,
    input logic            [                FRAME_W-1:0] ing_seq_start_frame,
    input logic                                        seq_ing_start_done,
    input logic                                        post_seq_close_valid,
    input prs_close_t                                  post_seq_close,
    input logic                                        post_seq_ask_valid,
    input logic            [                FRAME_W-1:0] post_seq_ask_frame,
    input prs_inflight_t   [       INFLIGHT_ENTRIES-1:0] axi_seq_inflight,
    input logic            [                 OFFERS-1:0] req_offer_valid,
    input logic            [   OFFERS-1:0][FRAME_W-1:0] req_offer_frame,
    input prs_half_t       [             NUM_HALVES-1:0] seq_all_half,
    input logic            [             NUM_HALVES-1:0] half_closed_q,
    input logic            [             NUM_HALVES-1:0] half_cap_done_q,
    input logic            [             NUM_HALVES-1:0] alloc,
    input logic                                        hold_valid_q,
    input logic                                        hold_half_q,
    input logic            [                FRAME_W-1:0] hold_frame_q,
    input logic                                        hold_cap_done_q,
    input logic            [                      1:0] seq_cube_hold,
    input logic                                        job_load,
    input logic                                        job_good,
    input logic                                        job_half,
    input logic            [                FRAME_W-1:0] job_frame,
    input logic            [            TABLE_DEPTH-1:0] entry_live,
    input logic            [TABLE_DEPTH*ENTRY_BITS-1:0] entry_bits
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

  // ingress: one start at a time, numbered in order
  logic waiting_q;
  logic [FRAME_W-1:0] frame_next_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      waiting_q    <= 1'b0;
      frame_next_q <= '0;
    end else begin
      if (ing_seq_start_req) begin
        waiting_q    <= 1'b1;
        frame_next_q <= frame_next_q + 1'b1;
      end else if (seq_ing_start_done) begin
        waiting_q <= 1'b0;
      end
    end
  end

  // prs_post asks for and reports a close only after the frame's job has left the table. The
  // frame number leads each table entry.
  logic close_in_table;
  logic ask_in_table;

  always_comb begin
    close_in_table = 1'b0;
    ask_in_table   = 1'b0;
    for (int entry = 0; entry < TABLE_DEPTH; entry++) begin
      if (entry_live[entry]
          && entry_bits[entry*ENTRY_BITS+ENTRY_BITS-1-:FRAME_W] == post_seq_close.tag.frame) begin
        close_in_table = 1'b1;
      end
      if (entry_live[entry]
          && entry_bits[entry*ENTRY_BITS+ENTRY_BITS-1-:FRAME_W] == post_seq_ask_frame) begin
        ask_in_table = 1'b1;
      end
    end
  end

  always_comb begin
    assume (!ing_seq_start_req || (!waiting_q && ing_seq_start_frame == frame_next_q));
    assume (!post_seq_close_valid || !close_in_table);
    assume (!post_seq_ask_valid || !ask_in_table);
  end

  // bursts in flight by frame, from the table as prs_axi shows it
  function automatic logic busy(input logic [FRAME_W-1:0] frame);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      found |= axi_seq_inflight[entry].valid && axi_seq_inflight[entry].count != '0
               && axi_seq_inflight[entry].frame == frame;
    end
    return found;
  endfunction

  function automatic logic offered(input logic [FRAME_W-1:0] frame);
    logic found;
    found = 1'b0;
    for (int source = 0; source < OFFERS; source++) begin
      found |= req_offer_valid[source] && req_offer_frame[source] == frame;
    end
    return found;
  endfunction

  // last cycle's view of each half and of the hold
  logic [NUM_HALVES-1:0] owned_last_q;
  logic [NUM_HALVES-1:0] busy_last_q;
  logic [NUM_HALVES-1:0] finished_last_q;
  logic [NUM_HALVES-1:0] alloc_last_q;
  logic [NUM_HALVES-1:0] takeover_last_q;
  logic [NUM_HALVES-1:0][FRAME_W-1:0] frame_last_q;
  logic hold_last_q;
  logic hold_busy_last_q;
  logic hold_done_last_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owned_last_q     <= '0;
      busy_last_q      <= '0;
      finished_last_q  <= '0;
      alloc_last_q     <= '0;
      takeover_last_q  <= '0;
      frame_last_q     <= '0;
      hold_last_q      <= 1'b0;
      hold_busy_last_q <= 1'b0;
      hold_done_last_q <= 1'b0;
    end else begin
      for (int half = 0; half < NUM_HALVES; half++) begin
        owned_last_q[half]    <= seq_all_half[half].owned;
        busy_last_q[half]     <= busy(seq_all_half[half].frame);
        finished_last_q[half] <= half_closed_q[half] || (seq_all_half[half].aborted && half_cap_done_q[half]);
        alloc_last_q[half]    <= alloc[half];
        takeover_last_q[half] <= alloc[half] && seq_all_half[half].owned;
        frame_last_q[half]    <= seq_all_half[half].frame;
      end
      hold_last_q      <= hold_valid_q;
      hold_busy_last_q <= busy(hold_frame_q);
      hold_done_last_q <= hold_cap_done_q;
    end
  end

  // cycles in a row that a half has shown its frame aborted, and the same count carried into a hold
  localparam int unsigned SHOWN_MIN = 6;
  logic [NUM_HALVES-1:0][2:0] shown_q;
  logic [2:0] hold_shown_q;
  logic [NUM_HALVES-1:0] offered_last_q;
  logic [NUM_HALVES-1:0] aborted_last_q;
  logic hold_offered_last_q;

  function automatic logic [2:0] count_up(input logic [2:0] count);
    return count == 3'd7 ? count : count + 1'b1;
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shown_q             <= '0;
      hold_shown_q        <= '0;
      offered_last_q      <= '0;
      aborted_last_q      <= '0;
      hold_offered_last_q <= 1'b0;
    end else begin
      for (int half = 0; half < NUM_HALVES; half++) begin
        if (!(seq_all_half[half].owned && seq_all_half[half].aborted)) begin
          shown_q[half] <= '0;
        end else if (owned_last_q[half] && frame_last_q[half] == seq_all_half[half].frame && !alloc_last_q[half]) begin
          shown_q[half] <= count_up(shown_q[half]);
        end else begin
          shown_q[half] <= 3'd1;
        end
        offered_last_q[half] <= offered(seq_all_half[half].frame);
        aborted_last_q[half] <= seq_all_half[half].owned && seq_all_half[half].aborted;
      end
      if (alloc[0] && seq_all_half[0].owned) begin
        hold_shown_q <= count_up(count_up(shown_q[0]));
      end else if (alloc[1] && seq_all_half[1].owned) begin
        hold_shown_q <= count_up(count_up(shown_q[1]));
      end else if (hold_valid_q) begin
        hold_shown_q <= count_up(hold_shown_q);
      end
      hold_offered_last_q <= offered(hold_frame_q);
    end
  end

  // properties
  logic [NUM_HALVES-1:0] released;
  logic [NUM_HALVES-1:0] takeover_ok;
  logic [NUM_HALVES-1:0] takeover_held;

  always_comb begin
    for (int half = 0; half < NUM_HALVES; half++) begin
      released[half] = owned_last_q[half] && !seq_all_half[half].owned && !alloc_last_q[half];
      takeover_ok[half] = !(alloc[half] && seq_all_half[half].owned) || (seq_all_half[half].aborted && !hold_valid_q);
      takeover_held[half] = !takeover_last_q[half]
                            || (hold_valid_q && hold_half_q == 1'(half) && hold_frame_q == frame_last_q[half]);
    end
  end

  // the two properties that need frames in sequence are run bounded, the rest unbounded
`ifdef PRS_FV_BOUNDED
  always_comb begin
    if (started_q && core_rst_n) begin
      a_one_frame_per_half : assert (!(seq_all_half[0].owned && seq_all_half[1].owned)
                                     || seq_all_half[0].frame != seq_all_half[1].frame);
      a_job_owns_half : assert (!(job_load && job_good) || (seq_all_half[job_half].owned
                                && seq_all_half[job_half].frame == job_frame && !seq_all_half[job_half].aborted
                                && half_cap_done_q[job_half]));
    end
  end
`else
  always_comb begin
    if (started_q && core_rst_n) begin
      a_release_half0_idle : assert (!released[0] || (!busy_last_q[0] && finished_last_q[0]));
      a_release_half1_idle : assert (!released[1] || (!busy_last_q[1] && finished_last_q[1]));
      a_takeover_half0_aborted : assert (takeover_ok[0]);
      a_takeover_half1_aborted : assert (takeover_ok[1]);
      a_takeover_half0_held : assert (takeover_held[0]);
      a_takeover_half1_held : assert (takeover_held[1]);
      a_hold_release_idle : assert (!(hold_last_q && !hold_valid_q) || (!hold_busy_last_q && hold_done_last_q));
      a_hold_blocks_writes : assert (!hold_valid_q || seq_cube_hold == (2'b01 << hold_half_q));
      a_release_half0_not_offered : assert (!released[0] || !offered_last_q[0]);
      a_release_half1_not_offered : assert (!released[1] || !offered_last_q[1]);
      a_release_half0_stopped : assert (!released[0] || !aborted_last_q[0] || shown_q[0] >= 3'(SHOWN_MIN));
      a_release_half1_stopped : assert (!released[1] || !aborted_last_q[1] || shown_q[1] >= 3'(SHOWN_MIN));
      a_hold_release_not_offered : assert (!(hold_last_q && !hold_valid_q) || !hold_offered_last_q);
      a_hold_release_stopped : assert (!(hold_last_q && !hold_valid_q) || hold_shown_q >= 3'(SHOWN_MIN));
    end
  end
`endif

endmodule

bind prs_seq_frames prs_seq_frames_fv #(
    .TABLE_DEPTH(TABLE_DEPTH),
    .ENTRY_BITS ($bits(entry_q[0]))
) u_frames_fv (
    .core_clk            (core_clk),
    .core_rst_n          (core_rst_n),
    .ing_seq_start_req   (ing_seq_start_req),
    .ing_seq_start_frame (ing_seq_start_frame),
    .seq_ing_start_done  (seq_ing_start_done),
    .post_seq_close_valid(post_seq_close_valid),
    .post_seq_close      (post_seq_close),
    .post_seq_ask_valid  (post_seq_ask_valid),
    .post_seq_ask_frame  (post_seq_ask_frame),
    .axi_seq_inflight    (axi_seq_inflight),
    .req_offer_valid     (req_offer_valid),
    .req_offer_frame     (req_offer_frame),
    .seq_all_half        (seq_all_half),
    .half_closed_q       (half_closed_q),
    .half_cap_done_q     (half_cap_done_q),
    .alloc               (alloc),
    .hold_valid_q        (hold_valid_q),
    .hold_half_q         (hold_half_q),
    .hold_frame_q        (hold_frame_q),
    .hold_cap_done_q     (hold_cap_done_q),
    .seq_cube_hold       (seq_cube_hold),
    .job_load            (job_load),
    .job_good            (head.accepted && !head.aborted),
    .job_half            (head.half),
    .job_frame           (head.frame),
    .entry_live          (entry_valid_q),
    .entry_bits          (entry_q)
);
