module prs_angle_batch_chk
  import prs_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic                        in_ready,
    input prs_det_t                    in_data,
    input logic                        in_idle,
    input logic                        in_setup,
    input logic                        token_push,
    input logic                        token_full,
    input logic       [NUM_HALVES-1:0] record_we,
    input prs_abort_t                  record_0,
    input prs_abort_t                  record_1,
    input prs_half_t  [NUM_HALVES-1:0] half_state,
    input logic                        sof_seen,
    input logic       [   FRAME_W-1:0] sof_frame
);

  function automatic logic record_free(input prs_abort_t record, input logic [FRAME_W-1:0] frame);
    return !record.valid || (record.frame == frame) ||
        (sof_seen && !frame_after(record.frame, sof_frame));
  endfunction

  // a frame setup starts only on an accepted start marker
  setup_on_start_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      in_idle
  ) && in_setup |-> $past(
      in_valid && in_ready && in_data.kind == KIND_SOF
  ));

  token_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> !token_full);

  // a record still waiting for its start marker is never replaced by another frame
  abort_record_kept_0 :
  assert property (@(posedge clk) disable iff (!rst_n) record_we[0] |-> record_free(
      record_0, half_state[0].frame
  ));

  abort_record_kept_1 :
  assert property (@(posedge clk) disable iff (!rst_n) record_we[1] |-> record_free(
      record_1, half_state[1].frame
  ));

endmodule
