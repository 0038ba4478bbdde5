module prs_angle_tb
  import prs_pkg::*;
#(
    parameter int MAC_LANES = prs_angle_pkg::ANGLE_LANES,
    parameter int MAX_BEAMS = BEAM_MAX
) (
    input logic clk,
    input logic rst_n,

    // detections from the cfar side
    input  logic        det_valid,
    output logic        det_ready,
    input  logic [ 1:0] det_kind,
    input  logic [ 1:0] det_slot,
    input  logic [15:0] det_frame,
    input  logic        det_half,
    input  logic [ 1:0] det_status,
    input  logic [ 4:0] det_reason,
    input  logic [ 9:0] det_range,
    input  logic [ 8:0] det_dop,
    input  logic [ 3:0] det_band_shift,
    input  logic [31:0] det_power,
    input  logic [31:0] det_noise,
    input  logic [31:0] det_range_lo,
    input  logic [31:0] det_range_hi,
    input  logic [31:0] det_dop_lo,
    input  logic [31:0] det_dop_hi,
    input  logic [15:0] det_drop_count,
    input  logic        det_drop_fifo,
    input  logic        det_drop_max,
    input  logic [ 3:0] det_max_exp,
    input  logic [23:0] det_sat,
    input  logic [23:0] det_blank,

    // slot profile
    input logic        prof_we,
    input logic [ 1:0] prof_slot,
    input logic [ 3:0] prof_range_log2,
    input logic        prof_mimo,
    input logic [ 2:0] prof_bands_log2,
    input logic [ 3:0] prof_n_tx,
    input logic [ 9:0] prof_loops,
    input logic [ 3:0] prof_dop_log2,
    input logic [ 8:0] prof_n_az,
    input logic [ 8:0] prof_n_el,
    input logic [ 3:0] prof_beam_shift,
    input logic [39:0] prof_steer_base,
    input logic [31:0] prof_steer_crc,

    // calibration and band table writes
    input logic        cfg_valid,
    input logic [ 2:0] cfg_table,
    input logic [ 1:0] cfg_slot,
    input logic [ 8:0] cfg_addr,
    input logic [31:0] cfg_data,

    // registers
    input logic [39:0] cube_base0,
    input logic [39:0] cube_base1,
    input logic [39:0] ring_base,
    input logic [20:0] ring_size,
    input logic [20:0] ring_tail,

    // abort broadcast and watermark
    input logic        abort_valid,
    input logic [15:0] abort_frame,
    input logic [ 4:0] abort_reason,
    input logic [ 1:0] half_owned,
    input logic [ 1:0] half_aborted,
    input logic [31:0] half_frames,
    input logic [ 9:0] half_reasons,
    input logic        mark_valid,
    input logic [15:0] mark_frame,
    input logic [ 9:0] mark_bin,

    // gather reads
    output logic         g_req_valid,
    input  logic         g_req_ready,
    output logic [ 39:0] g_req_addr,
    output logic [  3:0] g_req_len,
    output logic [ 15:0] g_req_offset,
    output logic [ 17:0] g_req_tag,
    input  logic         g_dat_valid,
    input  logic [255:0] g_dat_data,
    input  logic [ 15:0] g_dat_offset,
    input  logic         g_dat_last,

    // steering reads
    output logic         s_req_valid,
    input  logic         s_req_ready,
    output logic [ 39:0] s_req_addr,
    output logic [  3:0] s_req_len,
    output logic [ 15:0] s_req_offset,
    output logic [ 17:0] s_req_tag,
    input  logic         s_dat_valid,
    input  logic [255:0] s_dat_data,
    input  logic [ 15:0] s_dat_offset,
    input  logic         s_dat_last,

    // ring writes
    output logic         w_req_valid,
    input  logic         w_req_ready,
    output logic [ 39:0] w_req_addr,
    output logic [  3:0] w_req_len,
    output logic [ 17:0] w_req_tag,
    output logic [  4:0] w_req_last_byte,
    output logic         w_dat_valid,
    input  logic         w_dat_ready,
    output logic [255:0] w_dat_data,
    output logic         w_dat_last,
    input  logic         w_rsp_valid,
    input  logic [ 17:0] w_rsp_tag,
    input  logic         w_rsp_err,

    // stall between the two units
    input logic link_stall,

    // ecc injection into prs_angle and its events
    input  logic        inj_arm,
    input  logic        inj_double,
    input  logic [ 4:0] inj_ram,
    input  logic [ 5:0] inj_inst,
    output logic        angle_inj_done,
    output logic        angle_ecc_corr,
    output logic        angle_ecc_uncorr,
    output logic [ 4:0] angle_ecc_ram,
    output logic [ 5:0] angle_ecc_inst,
    output logic [15:0] angle_ecc_addr,
    output logic [17:0] angle_ecc_tag,

    // sizes of the unit
    output logic [5:0] size_lanes,
    output logic [8:0] size_beams,

    // beams passed from prs_angle to prs_post
    output logic         beam_fire,
    output logic [  1:0] beam_kind,
    output logic [ 15:0] beam_frame,
    output logic [  1:0] beam_status,
    output logic [  4:0] beam_reason,
    output logic [  9:0] beam_range,
    output logic [  8:0] beam_dop,
    output logic [  7:0] beam_az,
    output logic [  7:0] beam_el,
    output logic [ 31:0] beam_peak,
    output logic [ 31:0] beam_power,
    output logic [127:0] beam_nb,

    // closes, head, errors
    output logic        close_valid,
    output logic [17:0] close_tag,
    output logic [ 1:0] close_status,
    output logic        close_recorded,
    output logic [10:0] close_det_count,
    output logic [15:0] close_drop_count,
    output logic [20:0] head,
    output logic        abort_req,
    output logic [17:0] abort_tag,
    output logic        angle_err_valid,
    output logic [ 4:0] angle_err_reason,
    output logic [15:0] angle_err_frame,
    output logic        post_err_valid,
    output logic [ 4:0] post_err_reason,
    output logic [15:0] post_err_frame,
    output logic        ecc_event,
    output logic        engine_busy,
    output logic [ 1:0] engine_slot,
    output logic        engine_aborted,
    output logic        close_window,
    output logic        batch_empty,
    output logic        batch_handover,
    output logic        batch_discard
);

  prs_det_t                      det;
  prs_prof_t     [NUM_SLOTS-1:0] prof_q;
  prs_cfg_wr_t                   cfg;
  prs_regs_cfg_t                 regs;
  prs_abort_t                    abort_bcast;
  prs_half_t  [NUM_HALVES-1:0]   half_in;
  prs_mark_t                     mark;
  prs_rd_req_t                   g_req;
  prs_rd_dat_t                   g_dat;
  prs_rd_req_t                   s_req;
  prs_rd_dat_t                   s_dat;
  prs_wr_req_t                   w_req;
  prs_wr_dat_t                   w_dat;
  prs_wr_rsp_t                   w_rsp;
  logic                          angle_post_valid;
  logic                          post_angle_ready;
  prs_beam_t                     beam;
  prs_close_t                    close_data;
  prs_err_evt_t                  angle_err;
  prs_err_evt_t                  post_err;
  prs_ecc_evt_t                  angle_ecc;
  prs_ecc_evt_t                  post_ecc;
  prs_ecc_inj_t                  angle_inj;
  logic                          post_inj_done;
  logic                          link_open;
  logic                          link_hold_q;

  // a stall may only start before a beam is offered, so the offer holds until taken
  assign link_open = !link_stall || link_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_hold_q <= 1'b0;
    end else begin
      link_hold_q <= angle_post_valid && link_open && !post_angle_ready;
    end
  end

  always_comb begin
    det                   = '0;
    det.kind              = prs_kind_e'(det_kind);
    det.tag.slot          = det_slot;
    det.tag.frame         = det_frame;
    det.status            = prs_fstat_e'(det_status);
    det.reason            = prs_reason_e'(det_reason);
    det.half              = det_half;
    det.range_bin         = det_range;
    det.dop_bin           = det_dop;
    det.band_shift        = det_band_shift;
    det.power             = det_power;
    det.noise             = det_noise;
    det.range_lo          = det_range_lo;
    det.range_hi          = det_range_hi;
    det.dop_lo            = det_dop_lo;
    det.dop_hi            = det_dop_hi;
    det.drop_count        = det_drop_count;
    det.drop_fifo         = det_drop_fifo;
    det.drop_max          = det_drop_max;
    det.max_exp           = det_max_exp;
    det.stats.sat_count   = det_sat;
    det.stats.blank_count = det_blank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_q <= '0;
    end else if (prof_we) begin
      prof_q[prof_slot].range_log2 <= prof_range_log2;
      prof_q[prof_slot].mimo       <= prs_mimo_e'(prof_mimo);
      prof_q[prof_slot].bands_log2 <= prof_bands_log2;
      prof_q[prof_slot].n_tx       <= prof_n_tx;
      prof_q[prof_slot].loops      <= prof_loops;
      prof_q[prof_slot].dop_log2   <= prof_dop_log2;
      prof_q[prof_slot].n_az       <= prof_n_az;
      prof_q[prof_slot].n_el       <= prof_n_el;
      prof_q[prof_slot].beams      <= 9'(prof_n_az * prof_n_el);
      prof_q[prof_slot].beam_shift <= prof_beam_shift;
      prof_q[prof_slot].steer_base <= prof_steer_base;
      prof_q[prof_slot].steer_crc  <= prof_steer_crc;
    end
  end

  always_comb begin
    cfg                = '0;
    cfg.table_id       = prs_table_e'(cfg_table);
    cfg.slot           = cfg_slot;
    cfg.addr           = cfg_addr;
    cfg.data           = cfg_data;
    regs               = '0;
    regs.enable        = 1'b1;
    regs.cube_base0    = cube_base0;
    regs.cube_base1    = cube_base1;
    regs.ring_base     = ring_base;
    regs.ring_size     = ring_size;
    regs.ring_tail     = ring_tail;
    abort_bcast        = '0;
    abort_bcast.valid  = abort_valid;
    abort_bcast.frame  = abort_frame;
    abort_bcast.reason = prs_reason_e'(abort_reason);
    for (int h = 0; h < NUM_HALVES; h++) begin
      half_in[h].owned   = half_owned[h];
      half_in[h].frame   = half_frames[16*h+:16];
      half_in[h].aborted = half_aborted[h];
      half_in[h].reason  = prs_reason_e'(half_reasons[5*h+:5]);
    end
    mark               = '0;
    mark.valid         = mark_valid;
    mark.frame         = mark_frame;
    mark.range_bin     = mark_bin;
    g_dat              = '0;
    g_dat.data         = g_dat_data;
    g_dat.offset       = g_dat_offset;
    g_dat.last         = g_dat_last;
    s_dat              = '0;
    s_dat.data         = s_dat_data;
    s_dat.offset       = s_dat_offset;
    s_dat.last         = s_dat_last;
    w_rsp              = '0;
    w_rsp.tag          = w_rsp_tag;
    w_rsp.err          = w_rsp_err;
  end

  assign angle_inj = '{
          arm: inj_arm,
          double_bit: inj_double,
          ram: prs_ram_id_e'(inj_ram),
          inst: inj_inst
      };

  prs_angle #(
      .MAC_LANES(MAC_LANES),
      .MAX_BEAMS(MAX_BEAMS)
  ) u_angle (
      .core_clk               (clk),
      .core_rst_n             (rst_n),
      .cfar_angle_valid       (det_valid),
      .angle_cfar_ready       (det_ready),
      .cfar_angle_data        (det),
      .seq_angle_prof         (prof_q),
      .seq_angle_cfg_valid    (cfg_valid),
      .seq_angle_cfg          (cfg),
      .regs_angle_cfg         (regs),
      .seq_angle_half         (half_in),
      .dfft_angle_mark        (mark),
      .gather_axi_rd_valid    (g_req_valid),
      .axi_gather_rd_ready    (g_req_ready),
      .gather_axi_rd          (g_req),
      .axi_gather_rdat_valid  (g_dat_valid),
      .axi_gather_rdat        (g_dat),
      .steer_axi_rd_valid     (s_req_valid),
      .axi_steer_rd_ready     (s_req_ready),
      .steer_axi_rd           (s_req),
      .axi_steer_rdat_valid   (s_dat_valid),
      .axi_steer_rdat         (s_dat),
      .angle_post_valid       (angle_post_valid),
      .post_angle_ready       (post_angle_ready & link_open),
      .angle_post_data        (beam),
      .angle_seq_abort_req    (abort_req),
      .angle_seq_abort_tag    (abort_tag),
      .angle_regs_err         (angle_err),
      .regs_angle_ecc_inj     (angle_inj),
      .angle_regs_ecc_inj_done(angle_inj_done),
      .angle_regs_ecc_evt     (angle_ecc)
  );

  // close requests granted on the next cycle, because the testbench broadcasts every abort at once
  logic                         ask_valid;
  logic         [FRAME_W-1:0]   ask_frame;
  prs_abort_t                   answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer <= '0;
    end else begin
      answer.valid  <= ask_valid;
      answer.frame  <= ask_frame;
      answer.reason <= RSN_NONE;
    end
  end

  prs_post u_post (
      .core_clk              (clk),
      .core_rst_n            (rst_n),
      .angle_post_valid      (angle_post_valid & link_open),
      .post_angle_ready      (post_angle_ready),
      .angle_post_data       (beam),
      .seq_post_prof         (prof_q),
      .regs_post_cfg         (regs),
      .seq_post_abort        (abort_bcast),
      .regs_post_ring_restart(1'b0),
      .post_axi_wr_valid     (w_req_valid),
      .axi_post_wr_ready     (w_req_ready),
      .post_axi_wr           (w_req),
      .post_axi_wdat_valid   (w_dat_valid),
      .axi_post_wdat_ready   (w_dat_ready),
      .post_axi_wdat         (w_dat),
      .axi_post_wrsp_valid   (w_rsp_valid),
      .axi_post_wrsp         (w_rsp),
      .post_seq_close_valid  (close_valid),
      .post_seq_close        (close_data),
      .post_seq_ask_valid    (ask_valid),
      .post_seq_ask_frame    (ask_frame),
      .seq_post_answer       (answer),
      .post_regs_head        (head),
      .post_regs_err         (post_err),
      .regs_post_ecc_inj     ('0),
      .post_regs_ecc_inj_done(post_inj_done),
      .post_regs_ecc_evt     (post_ecc)
  );

  assign g_req_addr = g_req.addr;
  assign g_req_len = g_req.len;
  assign g_req_offset = g_req.offset;
  assign g_req_tag = g_req.tag;
  assign s_req_addr = s_req.addr;
  assign s_req_len = s_req.len;
  assign s_req_offset = s_req.offset;
  assign s_req_tag = s_req.tag;
  assign w_req_addr = w_req.addr;
  assign w_req_len = w_req.len;
  assign w_req_tag = w_req.tag;
  assign w_req_last_byte = w_req.last_byte;
  assign w_dat_data = w_dat.data;
  assign w_dat_last = w_dat.last;

  assign beam_fire = angle_post_valid & post_angle_ready & link_open;
  assign beam_kind = beam.det.kind;
  assign beam_frame = beam.det.tag.frame;
  assign beam_status = beam.det.status;
  assign beam_reason = beam.det.reason;
  assign beam_range = beam.det.range_bin;
  assign beam_dop = beam.det.dop_bin;
  assign beam_az = beam.az;
  assign beam_el = beam.el;
  assign beam_peak = beam.beam;
  assign beam_power = beam.beam_power;
  assign beam_nb = {beam.el_hi, beam.el_lo, beam.az_hi, beam.az_lo};

  assign close_tag = close_data.tag;
  assign close_status = close_data.status;
  assign close_recorded = close_data.recorded;
  assign close_det_count = close_data.det_count;
  assign close_drop_count = close_data.drop_count;
  assign angle_err_valid = angle_err.valid;
  assign angle_err_reason = angle_err.reason;
  assign angle_err_frame = angle_err.frame;
  assign post_err_valid = post_err.valid;
  assign post_err_reason = post_err.reason;
  assign post_err_frame = post_err.frame;
  assign ecc_event = post_ecc.corr | post_ecc.uncorr | post_inj_done;
  assign angle_ecc_corr = angle_ecc.corr;
  assign angle_ecc_uncorr = angle_ecc.uncorr;
  assign angle_ecc_ram = angle_ecc.ram;
  assign angle_ecc_inst = angle_ecc.inst;
  assign angle_ecc_addr = angle_ecc.addr;
  assign angle_ecc_tag = angle_ecc.tag;
  assign size_lanes = 6'(MAC_LANES);
  assign size_beams = 9'(MAX_BEAMS);

  // engine occupancy from the vectors being ready, for the batch overhead figure
  assign engine_busy = !u_angle.u_engine.engine_angle_idle && u_angle.u_engine.ready_q;
  assign engine_slot = u_angle.u_engine.engine_angle_tag.slot;
  assign engine_aborted = u_angle.u_engine.engine_angle_aborted;

  // the cycle in which a partial batch closes, for the race of a detection with the close
  assign close_window = u_angle.u_batch.in_state_q == 2'd2 && !u_angle.u_batch.closed_q
                        && u_angle.batch_count != '0 && u_angle.engine_idle && u_angle.gather_idle;
  assign batch_empty = u_angle.batch_count == '0;
  assign batch_handover = u_angle.handover;
  assign batch_discard = u_angle.discard;

  // optional trace of batch events
  logic trace_q;
  initial trace_q = $test$plusargs("trace");
  always_ff @(posedge clk) begin
    if (trace_q && u_angle.close_batch)
      $display(
          "claim count %0d buf %0d frame %0d",
          u_angle.batch_count,
          u_angle.batch_buf,
          u_angle.batch_tag.frame
      );
    if (trace_q && u_angle.handover) $display("handover buf %0d", u_angle.batch_buf);
    if (trace_q && u_angle.accept_det)
      $display("accept lane %0d buf %0d", u_angle.batch_count, u_angle.batch_buf);
    if (trace_q && u_angle.u_engine.state_q == 3'd2 && u_angle.u_engine.steer_done && u_angle.u_engine.ready_q)
      $display("stream done");
    if (trace_q && u_angle.engine_release) $display("release");
    if (trace_q && u_angle.lane_we && u_angle.lane_sel == 0)
      $display("write lane 0 addr %0d data %h", u_angle.lane_waddr, u_angle.lane_wdata);
    if (trace_q && u_angle.u_engine.g_lane[0].u_lane.vec_read_q)
      $display("lane 0 word %h", u_angle.u_engine.g_lane[0].u_lane.vec_rdata);
  end

endmodule
