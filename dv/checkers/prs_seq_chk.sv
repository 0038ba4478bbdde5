module prs_seq_chk
  import prs_pkg::*;
(
    input logic                                                core_clk,
    input logic                                                core_rst_n,
    input logic                                                regs_seq_commit_valid,
    input logic                                                regs_seq_shadow_valid,
    input prs_shadow_req_t                                     regs_seq_shadow,
    input logic                                                seq_regs_shadow_ready,
    input logic                                                ing_seq_start_req,
    input logic                                                seq_ing_start_done,
    input logic                                                seq_dfft_job_valid,
    input logic                                                dfft_seq_job_ready,
    input prs_job_t                                            seq_dfft_job,
    input logic                                                seq_axi_rd_valid,
    input logic                                                axi_seq_rd_ready,
    input prs_rd_req_t                                         seq_axi_rd,
    input logic                                                seq_all_cfg_valid,
    input prs_cfg_wr_t                                         seq_all_cfg,
    input prs_abort_t                                          seq_all_abort,
    input prs_half_t       [      NUM_HALVES-1:0]              seq_all_half,
    input logic            [      NUM_HALVES-1:0]              half_bcast,
    input prs_seq_stat_t                                       seq_regs_stat,
    input prs_ecc_evt_t                                        seq_regs_ecc_evt,
    input prs_inflight_t   [INFLIGHT_ENTRIES-1:0]              axi_seq_inflight,
    input logic            [                 1:0]              half_valid,
    input logic            [                 1:0][FRAME_W-1:0] half_frame,
    input logic                                                err_overflow,
    input logic                                                repair_overflow,
    input logic            [                 7:0]              steer_held,
    input logic                                                steer_fill,
    input logic                                                steer_fill_free
);

  logic [1:0] start_open_q;
  logic [1:0] free_busy;
  logic       pending_many;
  int         pending_count;

  function automatic logic frame_busy(input prs_inflight_t [INFLIGHT_ENTRIES-1:0] table_in,
                                      input logic [FRAME_W-1:0] frame);
    logic busy;
    busy = 1'b0;
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      busy |= table_in[entry].valid && table_in[entry].frame == frame && table_in[entry].count != '0;
    end
    return busy;
  endfunction

  // frame starts answered once each
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_open_q <= '0;
    end else begin
      start_open_q <= start_open_q + 2'(ing_seq_start_req) - 2'(seq_ing_start_done);
    end
  end

  a_start_answered :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_ing_start_done |-> start_open_q != '0);

  a_start_one_open :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_seq_start_req |-> start_open_q == '0);

  // handshakes hold until taken
  a_job_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_dfft_job_valid && !dfft_seq_job_ready |=> seq_dfft_job_valid && $stable(
      seq_dfft_job
  ));

  a_rd_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_axi_rd_valid && !axi_seq_rd_ready |=> seq_axi_rd_valid && $stable(
      seq_axi_rd
  ));

  a_rd_4k :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_axi_rd_valid |-> 13'(seq_axi_rd.addr[11:0]) + 13'((seq_axi_rd.len + 1) * 32) <= 13'd4096);

  a_shadow_ready_with_request :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_regs_shadow_ready |-> regs_seq_shadow_valid);

  a_shadow_request_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      regs_seq_shadow_valid && !seq_regs_shadow_ready |=> !regs_seq_shadow_valid || $stable(
      regs_seq_shadow
  ));

  a_commit_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      regs_seq_commit_valid |=> !regs_seq_commit_valid);

  // one commit in progress at most
  always_comb begin
    pending_count = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (seq_regs_stat.slot_state[slot] inside {SLOT_CHECKING, SLOT_LOADING, SLOT_ARMED}) begin
        pending_count++;
      end
    end
    pending_many = pending_count > 1;
  end

  a_one_pending :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !pending_many);

  a_running_active :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_regs_stat.running_valid |-> seq_regs_stat.slot_state[seq_regs_stat.running_slot] == SLOT_ACTIVE);

  // no table word is written into a slot under check
  a_cfg_target :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_all_cfg_valid |-> seq_regs_stat.slot_state[seq_all_cfg.slot] != SLOT_CHECKING);

  // half ownership
  a_halves_distinct :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      &half_valid |-> half_frame[0] != half_frame[1]);

  for (genvar half = 0; half < 2; half++) begin : g_half
    assign free_busy[half] = frame_busy(axi_seq_inflight, half_frame[half]);

    a_release_drained :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        half_valid[half] ##1 !half_valid[half] |-> !$past(
        free_busy[half]
    ));
  end

  a_abort_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      seq_all_abort.valid
  ) && (!seq_all_abort.valid || seq_all_abort.reason != RSN_NONE));

  a_abort_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_all_abort.valid ##1 seq_all_abort.valid |-> seq_all_abort.frame != $past(
      seq_all_abort.frame
  ));

  // exported half state: the table itself, an abort is visible there before it is broadcast, and a
  // frame that lost its half never owns it again unaborted
  for (genvar half = 0; half < NUM_HALVES; half++) begin : g_export
    a_export_table :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        seq_all_half[half].owned == half_valid[half]
        && (!half_valid[half] || seq_all_half[half].frame == half_frame[half]));

    a_export_reason :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        seq_all_half[half].owned && seq_all_half[half].aborted |-> seq_all_half[half].reason != RSN_NONE);

    a_export_sticky :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        $past(
        seq_all_half[half].owned && seq_all_half[half].aborted
    ) && seq_all_half[half].owned && seq_all_half[half].frame == $past(
        seq_all_half[half].frame
    ) |-> seq_all_half[half].aborted);

    // a unit that looks the half up a cycle late still sees a broadcast abort
    a_export_visible :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        $rose(
        seq_all_half[half].owned && seq_all_half[half].aborted
    ) && half_bcast[half] |=> seq_all_half[half].owned && seq_all_half[half].aborted && $stable(
        seq_all_half[half].frame
    ));
  end

  a_export_distinct :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_all_half[0].owned && seq_all_half[1].owned |-> seq_all_half[0].frame != seq_all_half[1].frame);

  a_broadcast_after_export :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) seq_all_abort.valid |->
      ($past(seq_all_half[0].owned && seq_all_half[0].aborted) && $past(seq_all_half[0].frame) == seq_all_abort.frame)
      || ($past(seq_all_half[1].owned && seq_all_half[1].aborted)
          && $past(seq_all_half[1].frame) == seq_all_abort.frame));

  // steering-matrix reorder buffer: space reserved per burst, and no beat overwrites another
  a_steer_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) steer_held <= 8'd128);

  a_steer_fill_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) steer_fill |-> steer_fill_free);

  a_ecc_one_kind :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !(seq_regs_ecc_evt.corr && seq_regs_ecc_evt.uncorr));

  // error and repair queues never drop an entry
  a_no_lost_error :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !err_overflow);

  a_no_lost_repair :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !repair_overflow);

  a_outputs_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {
        seq_ing_start_done,
        seq_dfft_job_valid,
        seq_axi_rd_valid,
        seq_all_cfg_valid,
        seq_regs_shadow_ready
      }
  ));

endmodule
