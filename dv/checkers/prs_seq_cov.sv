module prs_seq_cov
  import prs_pkg::*;
(
    input logic        core_clk,
    input logic        core_rst_n,
    input logic        regs_seq_commit_valid,
    input logic        start_fire,
    input logic        reject_req_valid,
    input prs_reason_e reject_req_reason,
    input logic        reject_eng_valid,
    input prs_reason_e reject_eng_reason
);

  cov_commit_on_frame_start: cover property (@(posedge core_clk) core_rst_n && regs_seq_commit_valid && start_fire);

  // rejections at the request
  cov_reject_busy: cover property (@(posedge core_clk) reject_req_valid && reject_req_reason == RSN_COMMIT_BUSY);
  cov_reject_pending: cover property (@(posedge core_clk)
      reject_req_valid && reject_req_reason == RSN_COMMIT_PENDING);
  cov_reject_frame_request: cover property (@(posedge core_clk)
      reject_req_valid && reject_req_reason == RSN_COMMIT_FRAME);

  // rejections by the check and load
  cov_reject_ecc: cover property (@(posedge core_clk) reject_eng_valid && reject_eng_reason == RSN_COMMIT_ECC);
  cov_reject_crc: cover property (@(posedge core_clk) reject_eng_valid && reject_eng_reason == RSN_COMMIT_CRC);
  cov_reject_range: cover property (@(posedge core_clk)
      reject_eng_valid && reject_eng_reason == RSN_COMMIT_RANGE);
  cov_reject_foot: cover property (@(posedge core_clk) reject_eng_valid && reject_eng_reason == RSN_COMMIT_FOOT);
  cov_reject_steer: cover property (@(posedge core_clk)
      reject_eng_valid && reject_eng_reason == RSN_COMMIT_STEER);
  cov_reject_frame_load: cover property (@(posedge core_clk)
      reject_eng_valid && reject_eng_reason == RSN_COMMIT_FRAME);

endmodule
