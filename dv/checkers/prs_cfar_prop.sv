/* verilator lint_off SYNCASYNCNET */
module prs_cfar_prop
  import prs_pkg::*;
#(
    parameter int DET_COUNT_W = 11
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
    input prs_policy_e            policy,
    input logic [DET_COUNT_W-1:0] max_dets,
    input logic [DET_COUNT_W-1:0] kept_q,
    input logic [           15:0] dropped_q,
    input logic                   frame_clear,
    input logic                   frame_closed
);

  logic taken;

  assign taken = hit_valid && hit_ready && !eval_stop;

  // a detection handed over is pushed or counted, never both
  a_push_only_taken :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) hit_push |-> taken);

  a_push_below_full :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) fifo_push |-> !fifo_full);

  a_one_entry_per_push :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !(hit_push && marker_push));

  a_stall_holds :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      policy == POLICY_STALL && hit_valid && !eval_stop && fifo_full && kept_q < max_dets |-> !hit_ready);

  a_kept_counts_push :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !frame_clear |=> kept_q == $past(kept_q) + DET_COUNT_W'($past(hit_push)));

  a_drop_counted :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !frame_clear |=> dropped_q == (($past(taken && !hit_push) && $past(dropped_q) != '1) ?
      $past(dropped_q) + 16'd1 : $past(dropped_q)));

  // the formal proof assumes this of the band search
  a_band_quiet_when_closed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) frame_closed |-> !hit_valid);

endmodule
