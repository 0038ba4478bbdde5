/* verilator lint_off SYNCASYNCNET */
module prs_seq_frames_prop
  import prs_pkg::*;
(
    input logic                                         core_clk,
    input logic                                         core_rst_n,
    input prs_inflight_t [      INFLIGHT_ENTRIES-1:0]   axi_seq_inflight,
    input logic          [   RD_PORTS+WR_PORTS-1:0]      req_offer_valid,
    input logic          [   RD_PORTS+WR_PORTS-1:0][FRAME_W-1:0] req_offer_frame,
    input prs_half_t     [            NUM_HALVES-1:0]   seq_all_half,
    input logic          [            NUM_HALVES-1:0]   half_closed_q,
    input logic          [            NUM_HALVES-1:0]   half_cap_done_q,
    input logic          [            NUM_HALVES-1:0]   alloc,
    input logic                                         hold_valid_q,
    input logic                                         hold_half_q,
    input logic          [               FRAME_W-1:0]   hold_frame_q,
    input logic                                         hold_cap_done_q,
    input logic          [                       1:0]   seq_cube_hold,
    input logic                                         job_load,
    input logic                                         job_good,
    input logic                                         job_half,
    input logic          [               FRAME_W-1:0]   job_frame
);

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
    for (int source = 0; source < RD_PORTS + WR_PORTS; source++) begin
      found |= req_offer_valid[source] && req_offer_frame[source] == frame;
    end
    return found;
  endfunction

  // cycles in a row that a half has shown its frame aborted, carried into a hold on a take-over
  localparam int unsigned SHOWN_MIN = 6;
  logic [NUM_HALVES-1:0][2:0] shown_q;
  logic [2:0] hold_shown_q;

  function automatic logic [2:0] count_up(input logic [2:0] count);
    return count == 3'd7 ? count : count + 1'b1;
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shown_q      <= '0;
      hold_shown_q <= '0;
    end else begin
      for (int half = 0; half < NUM_HALVES; half++) begin
        if (!(seq_all_half[half].owned && seq_all_half[half].aborted) || alloc[half]) begin
          shown_q[half] <= '0;
        end else begin
          shown_q[half] <= count_up(shown_q[half]);
        end
      end
      if (alloc[0] && seq_all_half[0].owned) begin
        hold_shown_q <= count_up(shown_q[0]);
      end else if (alloc[1] && seq_all_half[1].owned) begin
        hold_shown_q <= count_up(shown_q[1]);
      end else if (hold_valid_q) begin
        hold_shown_q <= count_up(hold_shown_q);
      end
    end
  end

  a_one_frame_per_half :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_all_half[0].owned && seq_all_half[1].owned |-> seq_all_half[0].frame != seq_all_half[1].frame);

  for (genvar half = 0; half < NUM_HALVES; half++) begin : g_half
    a_release_idle :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        seq_all_half[half].owned && !alloc[half] ##1 !seq_all_half[half].owned |-> $past(
        !busy(seq_all_half[half].frame)
        && (half_closed_q[half] || (seq_all_half[half].aborted && half_cap_done_q[half]))));

    a_release_not_offered :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        seq_all_half[half].owned && !alloc[half] ##1 !seq_all_half[half].owned |-> $past(
        !offered(seq_all_half[half].frame)));

    a_release_stopped :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        seq_all_half[half].owned && seq_all_half[half].aborted && !alloc[half] ##1 !seq_all_half[half].owned
        |-> shown_q[half] >= 3'(SHOWN_MIN));

    a_takeover_aborted :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        alloc[half] && seq_all_half[half].owned |-> seq_all_half[half].aborted && !hold_valid_q);

    a_takeover_held :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        alloc[half] && seq_all_half[half].owned |=> hold_valid_q && hold_half_q == 1'(half)
        && hold_frame_q == $past(seq_all_half[half].frame));
  end

  a_hold_release_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hold_valid_q ##1 !hold_valid_q |-> $past(!busy(hold_frame_q) && hold_cap_done_q));

  a_hold_release_not_offered :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hold_valid_q ##1 !hold_valid_q |-> $past(!offered(hold_frame_q)));

  a_hold_release_stopped :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hold_valid_q ##1 !hold_valid_q |-> hold_shown_q >= 3'(SHOWN_MIN));

  a_hold_blocks_writes :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      hold_valid_q |-> seq_cube_hold == (2'b01 << hold_half_q));

  a_job_owns_half :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      job_load && job_good |-> seq_all_half[job_half].owned && seq_all_half[job_half].frame == job_frame
      && !seq_all_half[job_half].aborted && half_cap_done_q[job_half]);

endmodule
