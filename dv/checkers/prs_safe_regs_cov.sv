module prs_safe_regs_cov
  import prs_pkg::*;
#(
    parameter int unsigned EVENTS = ERR_SRCS + 1 + 2 * ECC_SRCS
) (
    input logic                      core_clk,
    input prs_err_evt_t [EVENTS-1:0] events
);

  // reasons logged in this cycle
  logic [31:0] logged;

  always_comb begin
    logged = '0;
    for (int index = 0; index < EVENTS; index++) begin
      if (events[index].valid) begin
        logged[events[index].reason] = 1'b1;
      end
    end
  end

  cov_err_group_order: cover property (@(posedge core_clk) logged[RSN_GROUP_ORDER]);
  cov_err_chirp_start: cover property (@(posedge core_clk) logged[RSN_CHIRP_START]);
  cov_err_chirp_end: cover property (@(posedge core_clk) logged[RSN_CHIRP_END]);
  cov_err_sample_count: cover property (@(posedge core_clk) logged[RSN_SAMPLE_COUNT]);
  cov_err_chirp_count: cover property (@(posedge core_clk) logged[RSN_CHIRP_COUNT]);
  cov_err_frame_start: cover property (@(posedge core_clk) logged[RSN_FRAME_START]);
  cov_err_chirp_timeout: cover property (@(posedge core_clk) logged[RSN_CHIRP_TIMEOUT]);
  cov_err_capture_ovr: cover property (@(posedge core_clk) logged[RSN_CAPTURE_OVR]);
  cov_err_no_half: cover property (@(posedge core_clk) logged[RSN_NO_HALF]);
  cov_err_no_slot: cover property (@(posedge core_clk) logged[RSN_NO_SLOT]);
  cov_err_ecc_data: cover property (@(posedge core_clk) logged[RSN_ECC_DATA]);
  cov_err_ecc_table: cover property (@(posedge core_clk) logged[RSN_ECC_TABLE]);
  cov_err_axi_resp: cover property (@(posedge core_clk) logged[RSN_AXI_RESP]);
  cov_err_steer_crc: cover property (@(posedge core_clk) logged[RSN_STEER_CRC]);
  cov_err_watchdog: cover property (@(posedge core_clk) logged[RSN_WATCHDOG]);
  cov_err_ingress_reset: cover property (@(posedge core_clk) logged[RSN_INGRESS_RESET]);
  cov_err_commit_crc: cover property (@(posedge core_clk) logged[RSN_COMMIT_CRC]);
  cov_err_commit_range: cover property (@(posedge core_clk) logged[RSN_COMMIT_RANGE]);
  cov_err_commit_foot: cover property (@(posedge core_clk) logged[RSN_COMMIT_FOOT]);
  cov_err_commit_busy: cover property (@(posedge core_clk) logged[RSN_COMMIT_BUSY]);
  cov_err_commit_pending: cover property (@(posedge core_clk) logged[RSN_COMMIT_PENDING]);
  cov_err_commit_steer: cover property (@(posedge core_clk) logged[RSN_COMMIT_STEER]);
  cov_err_commit_frame: cover property (@(posedge core_clk) logged[RSN_COMMIT_FRAME]);
  cov_err_commit_ecc: cover property (@(posedge core_clk) logged[RSN_COMMIT_ECC]);
  cov_err_det_fifo: cover property (@(posedge core_clk) logged[RSN_DET_FIFO]);
  cov_err_det_max: cover property (@(posedge core_clk) logged[RSN_DET_MAX]);
  cov_err_ring_full: cover property (@(posedge core_clk) logged[RSN_RING_FULL]);
  cov_err_ring_norecord: cover property (@(posedge core_clk) logged[RSN_RING_NORECORD]);
  cov_err_apb_busy_slot: cover property (@(posedge core_clk) logged[RSN_APB_BUSY_SLOT]);
  cov_err_ecc_corr: cover property (@(posedge core_clk) logged[RSN_ECC_CORR]);

endmodule
