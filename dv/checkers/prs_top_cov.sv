module prs_top_cov
  import prs_pkg::*;
(
    input logic                                  core_clk,
    input logic                                  core_rst_n,
    input logic                                  ing_clk,
    input logic                                  ing_rst_n,
    input logic                                  apb_psel,
    input logic                                  s_axis_tvalid,
    input prs_prof_t        [     NUM_SLOTS-1:0] seq_all_prof,
    input prs_half_t        [    NUM_HALVES-1:0] seq_all_half,
    input prs_seq_stat_t                         seq_regs_stat,
    input logic                                  ing_seq_start_req,
    input logic             [       FRAME_W-1:0] ing_seq_start_frame,
    input logic                                  seq_ing_start_done,
    input prs_start_rsp_t                        seq_ing_start_rsp,
    input logic                                  ing_seq_evt_valid,
    input prs_ing_evt_t                          ing_seq_evt,
    input logic                                  cube_seq_done_valid,
    input prs_cap_done_t                         cube_seq_done,
    input logic                                  seq_dfft_job_valid,
    input logic                                  dfft_seq_job_ready,
    input prs_job_t                              seq_dfft_job,
    input logic                                  dfft_cfar_valid,
    input logic                                  cfar_dfft_ready,
    input prs_rd_t                               dfft_cfar_data,
    input logic                                  post_seq_close_valid,
    input prs_close_t                            post_seq_close
);

  // profile of a frame closed with its detections
  prs_prof_t closed_prof;
  logic      closed_whole;

  assign closed_prof  = seq_all_prof[post_seq_close.tag.slot];
  assign closed_whole = post_seq_close_valid
      && (post_seq_close.status == FST_GOOD || post_seq_close.status == FST_TRUNCATED);

  cov_dec1: cover property (@(posedge core_clk) closed_whole && closed_prof.dec == DEC_1);
  cov_dec2: cover property (@(posedge core_clk) closed_whole && closed_prof.dec == DEC_2);
  cov_dec4: cover property (@(posedge core_clk) closed_whole && closed_prof.dec == DEC_4);
  cov_range128: cover property (@(posedge core_clk) closed_whole && closed_prof.range_log2 == 4'd7);
  cov_range1024: cover property (@(posedge core_clk) closed_whole && closed_prof.range_log2 == 4'd10);
  cov_doppler32: cover property (@(posedge core_clk) closed_whole && closed_prof.dop_log2 == 4'd5);
  cov_doppler512: cover property (@(posedge core_clk) closed_whole && closed_prof.dop_log2 == 4'd9);
  cov_tdm_tx1: cover property (@(posedge core_clk)
      closed_whole && closed_prof.mimo == MIMO_TDM && closed_prof.n_tx == 4'd1);
  cov_tdm_tx12: cover property (@(posedge core_clk)
      closed_whole && closed_prof.mimo == MIMO_TDM && closed_prof.n_tx == 4'd12);
  cov_tdm_padded: cover property (@(posedge core_clk)
      closed_whole && closed_prof.mimo == MIMO_TDM
      && 32'(closed_prof.loops) < (32'd1 << closed_prof.dop_log2));
  cov_ddm_k2: cover property (@(posedge core_clk)
      closed_whole && closed_prof.mimo == MIMO_DDM && closed_prof.bands_log2 == 3'd1);
  cov_ddm_k16: cover property (@(posedge core_clk)
      closed_whole && closed_prof.mimo == MIMO_DDM && closed_prof.bands_log2 == 3'd4);
  cov_cfar_ca: cover property (@(posedge core_clk) closed_whole && closed_prof.cfar_mode == CFAR_CA);
  cov_cfar_go: cover property (@(posedge core_clk) closed_whole && closed_prof.cfar_mode == CFAR_GO);
  cov_cfar_so: cover property (@(posedge core_clk) closed_whole && closed_prof.cfar_mode == CFAR_SO);
  cov_cfar_os: cover property (@(posedge core_clk) closed_whole && closed_prof.cfar_mode == CFAR_OS);
  cov_policy_stall: cover property (@(posedge core_clk) closed_whole && closed_prof.policy == POLICY_STALL);
  cov_policy_drop: cover property (@(posedge core_clk) closed_whole && closed_prof.policy == POLICY_DROP);
  cov_beams1: cover property (@(posedge core_clk) closed_whole && closed_prof.beams == BEAM_W'(1));
  cov_beams256: cover property (@(posedge core_clk) closed_whole && closed_prof.beams == BEAM_W'(256));

  // half ownership and capture state
  logic [NUM_HALVES-1:0]              owned_q;
  logic [NUM_HALVES-1:0]              aborted_q;
  logic [NUM_HALVES-1:0][FRAME_W-1:0] frame_q;
  logic [NUM_HALVES-1:0]              captured_q;
  logic [NUM_HALVES-1:0]              new_owner;
  logic [NUM_HALVES-1:0]              abort_new;

  always_comb begin
    for (int half = 0; half < NUM_HALVES; half++) begin
      new_owner[half] = seq_all_half[half].owned && (!owned_q[half] || seq_all_half[half].frame != frame_q[half]);
      abort_new[half] = seq_all_half[half].owned && seq_all_half[half].aborted
          && (new_owner[half] || !aborted_q[half]);
    end
  end

  // a capture that ends aborted leaves the frame in its capture state
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owned_q    <= '0;
      aborted_q  <= '0;
      frame_q    <= '0;
      captured_q <= '0;
    end else begin
      for (int half = 0; half < NUM_HALVES; half++) begin
        owned_q[half]   <= seq_all_half[half].owned;
        aborted_q[half] <= seq_all_half[half].aborted;
        frame_q[half]   <= seq_all_half[half].frame;
        if (new_owner[half] || !seq_all_half[half].owned) begin
          captured_q[half] <= 1'b0;
        end
        if (cube_seq_done_valid && cube_seq_done.status == FST_GOOD && seq_all_half[half].owned
            && cube_seq_done.tag.frame == seq_all_half[half].frame) begin
          captured_q[half] <= 1'b1;
        end
      end
    end
  end

  // new aborts by reason and state
  logic [31:0] capture_abort;
  logic [31:0] process_abort;

  always_comb begin
    capture_abort = '0;
    process_abort = '0;
    for (int half = 0; half < NUM_HALVES; half++) begin
      if (abort_new[half] && !captured_q[half]) begin
        capture_abort[seq_all_half[half].reason] = 1'b1;
      end
      if (abort_new[half] && captured_q[half]) begin
        process_abort[seq_all_half[half].reason] = 1'b1;
      end
    end
  end

  cov_abort_capture_group_order: cover property (@(posedge core_clk) capture_abort[RSN_GROUP_ORDER]);
  cov_abort_capture_chirp_start: cover property (@(posedge core_clk) capture_abort[RSN_CHIRP_START]);
  cov_abort_capture_chirp_end: cover property (@(posedge core_clk) capture_abort[RSN_CHIRP_END]);
  cov_abort_capture_sample_count: cover property (@(posedge core_clk) capture_abort[RSN_SAMPLE_COUNT]);
  cov_abort_capture_chirp_count: cover property (@(posedge core_clk) capture_abort[RSN_CHIRP_COUNT]);
  cov_abort_capture_frame_start: cover property (@(posedge core_clk) capture_abort[RSN_FRAME_START]);
  cov_abort_capture_chirp_timeout: cover property (@(posedge core_clk) capture_abort[RSN_CHIRP_TIMEOUT]);
  cov_abort_capture_overrun: cover property (@(posedge core_clk) capture_abort[RSN_CAPTURE_OVR]);
  cov_abort_capture_ecc_data: cover property (@(posedge core_clk) capture_abort[RSN_ECC_DATA]);
  cov_abort_capture_ecc_table: cover property (@(posedge core_clk) capture_abort[RSN_ECC_TABLE]);
  cov_abort_capture_axi_resp: cover property (@(posedge core_clk) capture_abort[RSN_AXI_RESP]);
  cov_abort_capture_ingress_reset: cover property (@(posedge core_clk) capture_abort[RSN_INGRESS_RESET]);
  cov_abort_process_ecc_data: cover property (@(posedge core_clk) process_abort[RSN_ECC_DATA]);
  cov_abort_process_ecc_table: cover property (@(posedge core_clk) process_abort[RSN_ECC_TABLE]);
  cov_abort_process_axi_resp: cover property (@(posedge core_clk) process_abort[RSN_AXI_RESP]);
  cov_abort_process_steer_crc: cover property (@(posedge core_clk) process_abort[RSN_STEER_CRC]);
  cov_abort_process_watchdog: cover property (@(posedge core_clk) process_abort[RSN_WATCHDOG]);

  // chirp in progress at the ingress, and the frame in the doppler unit
  logic               in_chirp_q;
  logic [3:0]         chirp_recent_q;
  logic               doppler_busy_q;
  logic [FRAME_W-1:0] doppler_frame_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_chirp_q      <= 1'b0;
      chirp_recent_q  <= '0;
      doppler_busy_q  <= 1'b0;
      doppler_frame_q <= '0;
    end else begin
      if (ing_seq_evt_valid) begin
        in_chirp_q <= ing_seq_evt.chirp_start
            || (in_chirp_q && !ing_seq_evt.chirp_end && !ing_seq_evt.frame_end && !ing_seq_evt.aborted);
      end
      chirp_recent_q <= {chirp_recent_q[2:0], in_chirp_q};
      if (seq_dfft_job_valid && dfft_seq_job_ready) begin
        doppler_busy_q  <= 1'b1;
        doppler_frame_q <= seq_dfft_job.tag.frame;
      end else if (dfft_cfar_valid && cfar_dfft_ready && dfft_cfar_data.kind == KIND_EOF
                   && dfft_cfar_data.tag.frame == doppler_frame_q) begin
        doppler_busy_q <= 1'b0;
      end
    end
  end

  // the abort shows in the half state a few cycles after the unit presents it
  logic midchirp_abort;

  always_comb begin
    midchirp_abort = 1'b0;
    for (int half = 0; half < NUM_HALVES; half++) begin
      if (abort_new[half] && !captured_q[half] && (in_chirp_q || chirp_recent_q != '0) && doppler_busy_q
          && doppler_frame_q != seq_all_half[half].frame) begin
        midchirp_abort = 1'b1;
      end
    end
  end

  cov_abort_midchirp_in_doppler: cover property (@(posedge core_clk) midchirp_abort);

  // Back-to-back frames of the largest and smallest range size. The answer to a frame-start request
  // comes in a later cycle than the request, so the frame number is kept from the request.
  logic               start_accept;
  logic [3:0]         start_range;
  logic [FRAME_W-1:0] start_frame;
  logic [FRAME_W-1:0] req_frame_q;
  logic               last_valid_q;
  logic [3:0]         last_range_q;
  logic [FRAME_W-1:0] last_frame_q;

  assign start_accept = seq_ing_start_done && seq_ing_start_rsp.accept;
  assign start_range  = seq_all_prof[seq_ing_start_rsp.slot].range_log2;
  assign start_frame  = ing_seq_start_req ? ing_seq_start_frame : req_frame_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      req_frame_q <= '0;
    end else if (ing_seq_start_req) begin
      req_frame_q <= ing_seq_start_frame;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_valid_q <= 1'b0;
      last_range_q <= '0;
      last_frame_q <= '0;
    end else if (start_accept) begin
      last_valid_q <= 1'b1;
      last_range_q <= start_range;
      last_frame_q <= start_frame;
    end
  end

  cov_range_1024_then_128: cover property (@(posedge core_clk)
      start_accept && last_valid_q && start_frame == last_frame_q + 1'b1
      && last_range_q == 4'd10 && start_range == 4'd7);
  cov_range_128_then_1024: cover property (@(posedge core_clk)
      start_accept && last_valid_q && start_frame == last_frame_q + 1'b1
      && last_range_q == 4'd7 && start_range == 4'd10);

  // Each reset alone in mid-traffic, then an access in the first cycle after its release. These flops
  // take no reset of their own, so the start-up reset, which asserts both resets, clears them.
  logic core_rst_q;
  logic core_busy_q;
  logic core_alone_q;
  logic ing_rst_q;
  logic ing_busy_q;
  logic ing_alone_q;

  always_ff @(posedge core_clk) begin
    core_rst_q  <= core_rst_n;
    core_busy_q <= core_rst_n && (seq_regs_stat.capture_busy || seq_regs_stat.process_busy);
    if (!ing_rst_n || core_rst_n) begin
      core_alone_q <= 1'b0;
    end else if (core_rst_q && core_busy_q) begin
      core_alone_q <= 1'b1;
    end
  end

  always_ff @(posedge ing_clk) begin
    ing_rst_q  <= ing_rst_n;
    ing_busy_q <= ing_rst_n && s_axis_tvalid;
    if (!core_rst_n || ing_rst_n) begin
      ing_alone_q <= 1'b0;
    end else if (ing_rst_q && ing_busy_q) begin
      ing_alone_q <= 1'b1;
    end
  end

  cov_core_reset_apb_first_cycle: cover property (@(posedge core_clk) core_alone_q && core_rst_n && apb_psel);
  cov_ing_reset_beat_first_cycle: cover property (@(posedge ing_clk) ing_alone_q && ing_rst_n && s_axis_tvalid);

endmodule
