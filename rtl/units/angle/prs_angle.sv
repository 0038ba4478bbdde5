module prs_angle
  import prs_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input  logic     cfar_angle_valid,
    output logic     angle_cfar_ready,
    input  prs_det_t cfar_angle_data,

    input prs_prof_t     [NUM_SLOTS-1:0] seq_angle_prof,
    input logic                          seq_angle_cfg_valid,
    input prs_cfg_wr_t                   seq_angle_cfg,
    // only the cube half bases are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input prs_regs_cfg_t                 regs_angle_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input prs_abort_t                    seq_angle_abort,
    input prs_mark_t                     dfft_angle_mark,

    output logic        gather_axi_rd_valid,
    input  logic        axi_gather_rd_ready,
    output prs_rd_req_t gather_axi_rd,
    input  logic        axi_gather_rdat_valid,
    input  prs_rd_dat_t axi_gather_rdat,

    output logic        steer_axi_rd_valid,
    input  logic        axi_steer_rd_ready,
    output prs_rd_req_t steer_axi_rd,
    input  logic        axi_steer_rdat_valid,
    input  prs_rd_dat_t axi_steer_rdat,

    output logic      angle_post_valid,
    input  logic      post_angle_ready,
    output prs_beam_t angle_post_data,

    output logic         angle_seq_abort_req,
    output prs_tag_t     angle_seq_abort_tag,
    output prs_err_evt_t angle_regs_err,

    input  prs_ecc_inj_t regs_angle_ecc_inj,
    output logic         angle_regs_ecc_inj_done,
    output prs_ecc_evt_t angle_regs_ecc_evt
);

  localparam int LANES = 32;
  localparam int LANE_W = $clog2(LANES);
  localparam int VEC_ADDR_W = 6;
  localparam int TOKENS = 4;
  localparam int TOKEN_W = $clog2(TOKENS);
  localparam int OUT_DEPTH = 3;
  localparam int BEAM_IDX_W = 8;

  // abort events: the broadcast and a local steering-matrix crc failure
  prs_abort_t local_abort_q;

  function automatic logic abort_hit(input logic seq_valid, input logic [FRAME_W-1:0] seq_frame,
                                     input logic local_valid, input logic [FRAME_W-1:0] local_frame,
                                     input logic [FRAME_W-1:0] frame);
    return (seq_valid && (seq_frame == frame)) || (local_valid && (local_frame == frame));
  endfunction

  function automatic prs_reason_e abort_reason(
      input logic seq_valid, input logic [FRAME_W-1:0] seq_frame, input prs_reason_e seq_reason,
      input prs_reason_e local_reason, input logic [FRAME_W-1:0] frame);
    return (seq_valid && (seq_frame == frame)) ? seq_reason : local_reason;
  endfunction

  // ordered tokens between the input and the output
  typedef enum logic [1:0] {
    TOKEN_SOF,
    TOKEN_EOF,
    TOKEN_BATCH
  } token_kind_e;

  typedef struct packed {
    token_kind_e kind;
    logic        aborted;
    prs_reason_e reason;
    prs_det_t    det;
  } token_t;

  // detection fields kept for the output
  typedef struct packed {
    logic [RANGE_W-1:0] range_bin;
    logic [DOP_W-1:0]   dop_bin;
    logic [3:0]         band_shift;
    logic [31:0]        power;
    logic [31:0]        noise;
    logic [31:0]        range_lo;
    logic [31:0]        range_hi;
    logic [31:0]        dop_lo;
    logic [31:0]        dop_hi;
  } desc_t;

  // input side
  typedef enum logic [1:0] {
    IN_IDLE,
    IN_SETUP,
    IN_FRAME
  } in_state_e;

  in_state_e                    in_state_q;
  prs_tag_t                     in_tag_q;
  logic                         in_half_q;
  prs_prof_t                    in_prof_q;
  logic                         in_aborted_q;
  prs_reason_e                  in_reason_q;
  logic        [           1:0] setup_step_q;
  logic        [          13:0] chirps_q;
  logic        [          28:0] exp_off_q;
  logic        [           1:0] exp_pages_q;
  logic        [          16:0] cube_pages_q;
  logic        [AXI_ADDR_W-1:0] cube_base_q;
  logic                         buf_q;
  logic        [      LANE_W:0] count_q;
  logic                         closed_q;
  prs_abort_t                   pending_abort_q;

  logic                         token_full;
  logic                         token_push;
  token_t                       token_in;
  logic                         engine_idle;
  logic                         gather_idle;
  logic                         in_fire;
  logic                         in_data;
  logic                         in_sof;
  logic                         in_eof;
  logic                         batch_empty;
  logic                         close_batch;
  logic                         handover;
  logic                         discard;
  logic                         accept_det;
  logic                         in_abort_now;

  assign in_data = cfar_angle_data.kind == KIND_DATA;
  assign in_sof = cfar_angle_data.kind == KIND_SOF;
  assign in_eof = !in_data && !in_sof;
  assign batch_empty = (count_q == '0) && !closed_q;
  assign in_abort_now = abort_hit(
      seq_angle_abort.valid,
      seq_angle_abort.frame,
      local_abort_q.valid,
      local_abort_q.frame,
      in_tag_q.frame
  );

  always_comb begin
    angle_cfar_ready = 1'b0;
    unique case (in_state_q)
      IN_SETUP: angle_cfar_ready = 1'b0;
      IN_FRAME: begin
        if (in_data) begin
          angle_cfar_ready = in_aborted_q || (!closed_q && !close_batch && (count_q != (LANE_W + 1)'(LANES)));
        end else begin
          angle_cfar_ready = batch_empty && gather_idle && !token_full;
        end
      end
      default:  angle_cfar_ready = in_data || !token_full;
    endcase
  end

  assign in_fire = cfar_angle_valid && angle_cfar_ready;
  assign accept_det = in_fire && in_data && (in_state_q == IN_FRAME) && !in_aborted_q && !in_abort_now;

  // a batch closes when it is full, at a marker, or when the engine waits and all data is in
  assign close_batch = (in_state_q == IN_FRAME) && !closed_q && (count_q != '0) && !in_aborted_q
                       && engine_idle && !token_full
                       && ((count_q == (LANE_W + 1)'(LANES)) || (cfar_angle_valid && !in_data) || gather_idle);
  assign handover = closed_q && gather_idle;
  assign discard = in_aborted_q && !closed_q && (count_q != '0) && gather_idle;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_state_q   <= IN_IDLE;
      in_tag_q     <= '0;
      in_half_q    <= 1'b0;
      in_prof_q    <= '0;
      setup_step_q <= '0;
    end else begin
      unique case (in_state_q)
        IN_SETUP: begin
          setup_step_q <= setup_step_q + 1'b1;
          if (setup_step_q == 2'd3) begin
            in_state_q <= IN_FRAME;
          end
        end
        IN_FRAME: begin
          if (in_fire && in_eof) begin
            in_state_q <= IN_IDLE;
          end else if (in_fire && in_sof) begin
            in_tag_q     <= cfar_angle_data.tag;
            in_half_q    <= cfar_angle_data.half;
            in_prof_q    <= seq_angle_prof[cfar_angle_data.tag.slot];
            setup_step_q <= '0;
            in_state_q   <= IN_SETUP;
          end
        end
        default: begin
          if (in_fire && in_sof) begin
            in_tag_q     <= cfar_angle_data.tag;
            in_half_q    <= cfar_angle_data.half;
            in_prof_q    <= seq_angle_prof[cfar_angle_data.tag.slot];
            setup_step_q <= '0;
            in_state_q   <= IN_SETUP;
          end
        end
      endcase
    end
  end

  // frame abort state of the input side
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_aborted_q    <= 1'b0;
      in_reason_q     <= RSN_NONE;
      pending_abort_q <= '0;
    end else begin
      if (in_fire && in_sof) begin
        in_aborted_q <= pending_abort_q.valid && (pending_abort_q.frame == cfar_angle_data.tag.frame);
        in_reason_q <= pending_abort_q.reason;
      end else if (in_abort_now && !in_aborted_q) begin
        in_aborted_q <= 1'b1;
        in_reason_q <= abort_reason(
            seq_angle_abort.valid,
            seq_angle_abort.frame,
            seq_angle_abort.reason,
            local_abort_q.reason,
            in_tag_q.frame
        );
      end
      // an abort of a frame not yet seen is kept for its start marker
      if (seq_angle_abort.valid && frame_after(seq_angle_abort.frame, in_tag_q.frame)) begin
        pending_abort_q <= seq_angle_abort;
      end else if (in_fire && in_sof && pending_abort_q.valid && !frame_after(
              pending_abort_q.frame, cfar_angle_data.tag.frame
          )) begin
        pending_abort_q.valid <= 1'b0;
      end
    end
  end

  // cube address of the frame: half base + exponent table offset + exponent table size
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chirps_q     <= '0;
      exp_off_q    <= '0;
      exp_pages_q  <= '0;
      cube_pages_q <= '0;
      cube_base_q  <= '0;
    end else if (in_state_q == IN_SETUP) begin
      unique case (setup_step_q)
        2'd0: chirps_q <= 14'(in_prof_q.n_tx * in_prof_q.loops);
        2'd1: begin
          exp_off_q   <= 29'(chirps_q) << (5'(in_prof_q.range_log2) + 5'd6);
          exp_pages_q <= 2'((chirps_q + 14'd4095) >> 12);
        end
        2'd2: cube_pages_q <= 17'(exp_off_q >> 12) + 17'(exp_pages_q);
        default: begin
          cube_base_q <= {
            (in_half_q ? regs_angle_cfg.cube_base1[AXI_ADDR_W-1:12]
                                     : regs_angle_cfg.cube_base0[AXI_ADDR_W-1:12])
                          + (AXI_ADDR_W - 12)'(cube_pages_q),
            12'd0
          };
        end
      endcase
    end
  end

  // batch of the input side
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      buf_q    <= 1'b0;
      count_q  <= '0;
      closed_q <= 1'b0;
    end else begin
      if (handover || discard) begin
        count_q  <= '0;
        closed_q <= 1'b0;
        buf_q    <= handover ? !buf_q : buf_q;
      end else begin
        if (accept_det) begin
          count_q <= count_q + 1'b1;
        end
        if (close_batch) begin
          closed_q <= 1'b1;
        end
      end
    end
  end

  // descriptor ram, two batches of 32
  desc_t            desc_in;
  desc_t            desc_out;
  logic             desc_re;
  logic  [LANE_W:0] desc_raddr;
  logic             desc_corr;
  logic             desc_uncorr;
  logic  [LANE_W:0] desc_ecc_addr;
  logic             desc_inj_done;

  assign desc_in = '{
          range_bin: cfar_angle_data.range_bin,
          dop_bin: cfar_angle_data.dop_bin,
          band_shift: cfar_angle_data.band_shift,
          power: cfar_angle_data.power,
          noise: cfar_angle_data.noise,
          range_lo: cfar_angle_data.range_lo,
          range_hi: cfar_angle_data.range_hi,
          dop_lo: cfar_angle_data.dop_lo,
          dop_hi: cfar_angle_data.dop_hi
      };

  prs_ram_1r1w #(
      .DEPTH (2 * LANES),
      .DATA_W($bits(desc_t))
  ) u_desc_ram (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .we        (accept_det),
      .waddr     ({buf_q, count_q[LANE_W-1:0]}),
      .wdata     (desc_in),
      .re        (desc_re),
      .raddr     (desc_raddr),
      .rdata     (desc_out),
      .ecc_corr  (desc_corr),
      .ecc_uncorr(desc_uncorr),
      .ecc_addr  (desc_ecc_addr),
      .inj_arm   (regs_angle_ecc_inj.arm && regs_angle_ecc_inj.ram == RAM_ANGLE_DSC &&
                  regs_angle_ecc_inj.inst == '0),
      .inj_double(regs_angle_ecc_inj.double_bit),
      .inj_done  (desc_inj_done)
  );

  // gather
  logic                                       lane_we;
  logic      [    LANE_W-1:0]                 lane_sel;
  logic      [VEC_ADDR_W-1:0]                 lane_waddr;
  prs_cplx_t [           7:0]                 lane_wdata;
  logic                                       cal_inj_done;
  logic      [           7:0]                 cal_corr;
  logic      [           7:0]                 cal_uncorr;
  logic      [           7:0][          15:0] cal_ecc_addr;
  logic      [           7:0]                 inj_cal;
  logic      [     LANES-1:0]                 inj_vec;
  logic      [     LANES-1:0]                 inj_acc;
  logic                                       inj_steer;

  // calibration bank, lane vector and lane accumulator instances by their index
  always_comb begin
    for (int bank = 0; bank < 8; bank++) begin
      inj_cal[bank] = regs_angle_ecc_inj.arm && regs_angle_ecc_inj.ram == RAM_CAL &&
          regs_angle_ecc_inj.inst == ECC_INST_W'(bank);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      inj_vec[lane] = regs_angle_ecc_inj.arm && regs_angle_ecc_inj.ram == RAM_ANGLE_VEC &&
          regs_angle_ecc_inj.inst == ECC_INST_W'(lane);
      inj_acc[lane] = regs_angle_ecc_inj.arm && regs_angle_ecc_inj.ram == RAM_ANGLE_ACC &&
          regs_angle_ecc_inj.inst == ECC_INST_W'(lane);
    end
  end

  assign inj_steer = regs_angle_ecc_inj.arm && regs_angle_ecc_inj.ram == RAM_ANGLE_STR &&
      regs_angle_ecc_inj.inst == '0;

  prs_angle_gather u_gather (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .angle_gather_tag       (in_tag_q),
      .angle_gather_base      (cube_base_q),
      .angle_gather_n_tx      (in_prof_q.n_tx),
      .angle_gather_dop_log2  (in_prof_q.dop_log2),
      .angle_gather_buf       (buf_q),
      .angle_gather_push      (accept_det),
      .angle_gather_lane      (count_q[LANE_W-1:0]),
      .angle_gather_range     (cfar_angle_data.range_bin),
      .angle_gather_dop       (cfar_angle_data.dop_bin),
      .angle_gather_count     (count_q),
      .angle_gather_reset     (handover || discard),
      .angle_gather_stop      (in_aborted_q),
      .gather_angle_idle      (gather_idle),
      .dfft_angle_mark        (dfft_angle_mark),
      .seq_angle_cfg_valid    (seq_angle_cfg_valid),
      .seq_angle_cfg          (seq_angle_cfg),
      .gather_axi_rd_valid    (gather_axi_rd_valid),
      .axi_gather_rd_ready    (axi_gather_rd_ready),
      .gather_axi_rd          (gather_axi_rd),
      .axi_gather_rdat_valid  (axi_gather_rdat_valid),
      .axi_gather_rdat        (axi_gather_rdat),
      .gather_lane_we         (lane_we),
      .gather_lane_sel        (lane_sel),
      .gather_lane_waddr      (lane_waddr),
      .gather_lane_wdata      (lane_wdata),
      .angle_gather_inj_arm   (inj_cal),
      .angle_gather_inj_double(regs_angle_ecc_inj.double_bit),
      .gather_angle_inj_done  (cal_inj_done),
      .gather_angle_ecc_corr  (cal_corr),
      .gather_angle_ecc_uncorr(cal_uncorr),
      .gather_angle_ecc_addr  (cal_ecc_addr)
  );

  // engine
  logic                                   engine_done;
  logic                                   engine_aborted;
  logic                                   engine_crc_fail;
  prs_tag_t                               engine_tag;
  logic                                   engine_buf;
  logic      [  LANE_W:0]                 engine_count;
  logic                                   engine_release;
  logic                                   engine_abort;
  logic      [LANE_W-1:0]                 out_lane;
  prs_cplx_t                              result_peak;
  logic      [      31:0]                 result_power;
  logic      [       7:0]                 result_az;
  logic      [       7:0]                 result_el;
  logic      [       3:0][          31:0] result_nb;
  logic                                   engine_inj_done;
  logic      [ LANES-1:0]                 vec_corr;
  logic      [ LANES-1:0]                 vec_uncorr;
  logic      [ LANES-1:0][VEC_ADDR_W-1:0] vec_ecc_addr;
  logic      [ LANES-1:0]                 acc_corr;
  logic      [ LANES-1:0]                 acc_uncorr;
  logic      [ LANES-1:0][BEAM_IDX_W-1:0] acc_ecc_addr;
  logic                                   steer_corr;
  logic                                   steer_uncorr;
  logic      [       5:0]                 steer_ecc_addr;

  assign engine_abort = abort_hit(
      seq_angle_abort.valid,
      seq_angle_abort.frame,
      local_abort_q.valid,
      local_abort_q.frame,
      engine_tag.frame
  );

  prs_angle_engine u_engine (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n),
      .angle_engine_claim        (close_batch),
      .angle_engine_buf          (buf_q),
      .angle_engine_count        (count_q),
      .angle_engine_tag          (in_tag_q),
      .angle_engine_prof         (in_prof_q),
      .angle_engine_ready        (handover),
      .angle_engine_abort        (engine_abort),
      .angle_engine_release      (engine_release),
      .engine_angle_idle         (engine_idle),
      .engine_angle_done         (engine_done),
      .engine_angle_aborted      (engine_aborted),
      .engine_angle_crc_fail     (engine_crc_fail),
      .engine_angle_tag          (engine_tag),
      .engine_angle_buf          (engine_buf),
      .engine_angle_count        (engine_count),
      .gather_lane_we            (lane_we),
      .gather_lane_sel           (lane_sel),
      .gather_lane_waddr         (lane_waddr),
      .gather_lane_wdata         (lane_wdata),
      .angle_engine_lane         (out_lane),
      .engine_angle_peak         (result_peak),
      .engine_angle_power        (result_power),
      .engine_angle_az           (result_az),
      .engine_angle_el           (result_el),
      .engine_angle_nb           (result_nb),
      .steer_axi_rd_valid        (steer_axi_rd_valid),
      .axi_steer_rd_ready        (axi_steer_rd_ready),
      .steer_axi_rd              (steer_axi_rd),
      .axi_steer_rdat_valid      (axi_steer_rdat_valid),
      .axi_steer_rdat            (axi_steer_rdat),
      .angle_engine_vec_inj_arm  (inj_vec),
      .angle_engine_acc_inj_arm  (inj_acc),
      .angle_engine_steer_inj_arm(inj_steer),
      .angle_engine_inj_double   (regs_angle_ecc_inj.double_bit),
      .engine_angle_inj_done     (engine_inj_done),
      .engine_angle_vec_corr     (vec_corr),
      .engine_angle_vec_uncorr   (vec_uncorr),
      .engine_angle_vec_addr     (vec_ecc_addr),
      .engine_angle_acc_corr     (acc_corr),
      .engine_angle_acc_uncorr   (acc_uncorr),
      .engine_angle_acc_addr     (acc_ecc_addr),
      .engine_angle_steer_corr   (steer_corr),
      .engine_angle_steer_uncorr (steer_uncorr),
      .engine_angle_steer_addr   (steer_ecc_addr)
  );

  assign angle_regs_ecc_inj_done = cal_inj_done | engine_inj_done | desc_inj_done;

  // token fifo
  token_t [ TOKENS-1:0] token_q;
  logic   [  TOKEN_W:0] token_count_q;
  logic   [TOKEN_W-1:0] token_rd_q;
  logic   [TOKEN_W-1:0] token_wr_q;
  logic                 token_pop;
  token_t               token_head;
  logic                 token_valid;

  assign token_full  = token_count_q == (TOKEN_W + 1)'(TOKENS);
  assign token_valid = token_count_q != '0;
  assign token_head  = token_q[token_rd_q];

  always_comb begin
    token_push = 1'b0;
    token_in   = '0;
    if (close_batch) begin
      token_push       = 1'b1;
      token_in.kind    = TOKEN_BATCH;
      token_in.det.tag = in_tag_q;
    end else if (in_fire && in_sof) begin
      token_push = 1'b1;
      token_in.kind = TOKEN_SOF;
      token_in.det = cfar_angle_data;
      token_in.aborted = pending_abort_q.valid && (pending_abort_q.frame == cfar_angle_data.tag.frame);
      token_in.reason = pending_abort_q.reason;
    end else if (in_fire && in_eof && (in_state_q != IN_SETUP)) begin
      token_push = 1'b1;
      token_in.kind = TOKEN_EOF;
      token_in.det = cfar_angle_data;
      token_in.aborted = in_aborted_q || in_abort_now;
      token_in.reason = in_aborted_q ? in_reason_q : abort_reason(
        seq_angle_abort.valid,
        seq_angle_abort.frame,
        seq_angle_abort.reason,
        local_abort_q.reason,
        in_tag_q.frame
      );
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      token_q       <= '0;
      token_count_q <= '0;
      token_rd_q    <= '0;
      token_wr_q    <= '0;
    end else begin
      for (int index = 0; index < TOKENS; index++) begin
        if (!token_q[index].aborted && abort_hit(
                seq_angle_abort.valid,
                seq_angle_abort.frame,
                local_abort_q.valid,
                local_abort_q.frame,
                token_q[index].det.tag.frame
            )) begin
          token_q[index].aborted <= 1'b1;
          token_q[index].reason <= abort_reason(
              seq_angle_abort.valid,
              seq_angle_abort.frame,
              seq_angle_abort.reason,
              local_abort_q.reason,
              token_q[index].det.tag.frame
          );
        end
      end
      if (token_push) begin
        token_q[token_wr_q] <= token_in;
        token_wr_q          <= token_wr_q + 1'b1;
      end
      if (token_pop) begin
        token_rd_q <= token_rd_q + 1'b1;
      end
      token_count_q <= token_count_q + (TOKEN_W + 1)'(token_push) - (TOKEN_W + 1)'(token_pop);
    end
  end

  // output side
  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_WAIT,
    OUT_EMIT,
    OUT_RELEASE
  } out_state_e;

  out_state_e                out_state_q;
  logic        [FRAME_W-1:0] out_frame_q;
  logic                      out_aborted_q;
  prs_reason_e               out_reason_q;
  logic        [   LANE_W:0] emit_lane_q;
  logic                      emit_read;
  logic                      emit_read_q;
  logic        [ LANE_W-1:0] emit_read_lane_q;
  logic                      out_abort_now;
  logic        [        1:0] out_count_q;
  logic                      out_push;
  prs_beam_t                 out_in;
  logic                      marker_push;
  logic                      crc_abort;

  assign out_abort_now = abort_hit(
      seq_angle_abort.valid,
      seq_angle_abort.frame,
      local_abort_q.valid,
      local_abort_q.frame,
      out_frame_q
  );

  // a marker goes straight to the output fifo, which must have room for it and the read in flight
  assign marker_push = (out_state_q == OUT_IDLE) && token_valid && (token_head.kind != TOKEN_BATCH)
                       && ((out_count_q + 2'(emit_read_q)) < 2'(OUT_DEPTH));
  assign token_pop   = ((out_state_q == OUT_IDLE) && token_valid && (token_head.kind == TOKEN_BATCH))
                       || marker_push;
  assign emit_read   = (out_state_q == OUT_EMIT) && (emit_lane_q < engine_count) && !out_aborted_q
                       && !out_abort_now && ((out_count_q + 2'(emit_read_q)) < 2'(OUT_DEPTH));
  assign desc_re = emit_read;
  assign desc_raddr = {engine_buf, emit_lane_q[LANE_W-1:0]};
  assign out_lane = emit_read_lane_q;
  assign crc_abort = (out_state_q == OUT_WAIT) && engine_done && engine_crc_fail && !engine_aborted;
  assign engine_release = out_state_q == OUT_RELEASE;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_state_q   <= OUT_IDLE;
      out_frame_q   <= '0;
      out_aborted_q <= 1'b0;
      out_reason_q  <= RSN_NONE;
      emit_lane_q   <= '0;
    end else begin
      if (out_abort_now && !out_aborted_q) begin
        out_aborted_q <= 1'b1;
        out_reason_q <= abort_reason(
            seq_angle_abort.valid,
            seq_angle_abort.frame,
            seq_angle_abort.reason,
            local_abort_q.reason,
            out_frame_q
        );
      end
      unique case (out_state_q)
        OUT_IDLE: begin
          if (token_pop && (token_head.kind == TOKEN_SOF)) begin
            out_frame_q   <= token_head.det.tag.frame;
            out_aborted_q <= token_head.aborted;
            out_reason_q  <= token_head.reason;
          end else if (token_pop && (token_head.kind == TOKEN_BATCH)) begin
            if (token_head.aborted && !out_aborted_q) begin
              out_aborted_q <= 1'b1;
              out_reason_q  <= token_head.reason;
            end
            out_state_q <= OUT_WAIT;
          end
        end
        OUT_WAIT: begin
          if (engine_done) begin
            emit_lane_q <= '0;
            out_state_q <= (engine_aborted || engine_crc_fail || out_aborted_q) ? OUT_RELEASE : OUT_EMIT;
          end
        end
        OUT_EMIT: begin
          if (emit_read) begin
            emit_lane_q <= emit_lane_q + 1'b1;
          end else if (!emit_read_q && ((emit_lane_q == engine_count) || out_aborted_q || out_abort_now)) begin
            out_state_q <= OUT_RELEASE;
          end
        end
        default: out_state_q <= OUT_IDLE;
      endcase
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      emit_read_q      <= 1'b0;
      emit_read_lane_q <= '0;
    end else begin
      emit_read_q <= emit_read;
      if (emit_read) begin
        emit_read_lane_q <= emit_lane_q[LANE_W-1:0];
      end
    end
  end

  // end marker status: an abort seen anywhere on the way wins over good or truncated
  function automatic prs_det_t end_marker(input prs_det_t det, input logic aborted,
                                          input prs_reason_e reason);
    prs_det_t marker;
    marker = det;
    if (aborted && (det.status != FST_ABORTED) && (det.status != FST_DROPPED)) begin
      marker.status = FST_ABORTED;
      marker.reason = reason;
    end
    return marker;
  endfunction

  always_comb begin
    out_push = 1'b0;
    out_in   = '0;
    if (emit_read_q) begin
      out_push              = 1'b1;
      out_in.det.kind       = KIND_DATA;
      out_in.det.tag        = engine_tag;
      out_in.det.range_bin  = desc_out.range_bin;
      out_in.det.dop_bin    = desc_out.dop_bin;
      out_in.det.band_shift = desc_out.band_shift;
      out_in.det.power      = desc_out.power;
      out_in.det.noise      = desc_out.noise;
      out_in.det.range_lo   = desc_out.range_lo;
      out_in.det.range_hi   = desc_out.range_hi;
      out_in.det.dop_lo     = desc_out.dop_lo;
      out_in.det.dop_hi     = desc_out.dop_hi;
      out_in.az             = result_az;
      out_in.el             = result_el;
      out_in.beam           = result_peak;
      out_in.beam_power     = result_power;
      out_in.az_lo          = result_nb[0];
      out_in.az_hi          = result_nb[1];
      out_in.el_lo          = result_nb[2];
      out_in.el_hi          = result_nb[3];
    end else if (marker_push) begin
      out_push = 1'b1;
      if (token_head.kind == TOKEN_EOF) begin
        out_in.det = end_marker(
          token_head.det,
          token_head.aborted || out_aborted_q || out_abort_now,
          token_head.aborted ? token_head.reason : (out_aborted_q ? out_reason_q : abort_reason(
            seq_angle_abort.valid,
            seq_angle_abort.frame,
            seq_angle_abort.reason,
            local_abort_q.reason,
            out_frame_q))
        );
      end else begin
        out_in.det = token_head.det;
      end
    end
  end

  // output fifo
  prs_beam_t [OUT_DEPTH-1:0] out_q;
  logic      [          1:0] out_rd_q;
  logic      [          1:0] out_wr_q;
  logic                      out_pop;

  assign angle_post_valid = out_count_q != '0;
  assign angle_post_data  = out_q[out_rd_q];
  assign out_pop          = angle_post_valid && post_angle_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_count_q <= '0;
      out_rd_q    <= '0;
      out_wr_q    <= '0;
    end else begin
      if (out_push) begin
        out_wr_q <= (out_wr_q == 2'(OUT_DEPTH - 1)) ? '0 : out_wr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_q <= (out_rd_q == 2'(OUT_DEPTH - 1)) ? '0 : out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + 2'(out_push) - 2'(out_pop);
    end
  end

  always_ff @(posedge core_clk) begin
    if (out_push) begin
      out_q[out_wr_q] <= out_in;
    end
  end

  // steering-matrix crc failure: request the abort, log it and abort locally at once
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      angle_seq_abort_req <= 1'b0;
      angle_seq_abort_tag <= '0;
      angle_regs_err      <= '0;
      local_abort_q       <= '0;
    end else begin
      angle_seq_abort_req  <= crc_abort;
      angle_regs_err.valid <= crc_abort;
      local_abort_q.valid  <= crc_abort;
      if (crc_abort) begin
        angle_seq_abort_tag   <= engine_tag;
        angle_regs_err.sev    <= SEV_MAJOR;
        angle_regs_err.reason <= RSN_STEER_CRC;
        angle_regs_err.frame  <= engine_tag.frame;
        local_abort_q.frame   <= engine_tag.frame;
        local_abort_q.reason  <= RSN_STEER_CRC;
      end
    end
  end

  // ecc events of every ram of the unit
  localparam int ECC_SOURCES = 8 + 2 * LANES + 2;

  logic          [ECC_SOURCES-1:0] src_corr;
  logic          [ECC_SOURCES-1:0] src_uncorr;
  prs_ecc_info_t [ECC_SOURCES-1:0] src_info;
  prs_ecc_info_t                   evt_info;

  always_comb begin
    for (int bank = 0; bank < 8; bank++) begin
      src_corr[bank]   = cal_corr[bank];
      src_uncorr[bank] = cal_uncorr[bank];
      src_info[bank]   = '{
          ram: RAM_CAL,
          inst: ECC_INST_W'(bank),
          addr: 16'(cal_ecc_addr[bank]),
          tag_valid: 1'b1,
          tag: in_tag_q
      };
    end
    for (int lane = 0; lane < LANES; lane++) begin
      src_corr[8+lane]         = vec_corr[lane];
      src_uncorr[8+lane]       = vec_uncorr[lane];
      src_info[8+lane]         = '{
          ram: RAM_ANGLE_VEC,
          inst: ECC_INST_W'(lane),
          addr: 16'(vec_ecc_addr[lane]),
          tag_valid: 1'b1,
          tag: engine_tag
      };
      src_corr[8+LANES+lane]   = acc_corr[lane];
      src_uncorr[8+LANES+lane] = acc_uncorr[lane];
      src_info[8+LANES+lane]   = '{
          ram: RAM_ANGLE_ACC,
          inst: ECC_INST_W'(lane),
          addr: 16'(acc_ecc_addr[lane]),
          tag_valid: 1'b1,
          tag: engine_tag
      };
    end
    src_corr[8+2*LANES]   = steer_corr;
    src_uncorr[8+2*LANES] = steer_uncorr;
    src_info[8+2*LANES]   = '{
        ram: RAM_ANGLE_STR,
        inst: '0,
        addr: 16'(steer_ecc_addr),
        tag_valid: 1'b1,
        tag: engine_tag
    };
    src_corr[9+2*LANES]   = desc_corr;
    src_uncorr[9+2*LANES] = desc_uncorr;
    src_info[9+2*LANES]   = '{
        ram: RAM_ANGLE_DSC,
        inst: '0,
        addr: 16'(desc_ecc_addr),
        tag_valid: 1'b1,
        tag: engine_tag
    };
  end

  prs_ecc_merge #(
      .RAMS   (ECC_SOURCES),
      .INFO_W ($bits(prs_ecc_info_t)),
      .COUNT_W(ECC_COUNT_W)
  ) u_ecc_merge (
      .clk             (core_clk),
      .rst_n           (core_rst_n),
      .ram_corr        (src_corr),
      .ram_uncorr      (src_uncorr),
      .ram_info        (src_info),
      .evt_corr        (angle_regs_ecc_evt.corr),
      .evt_uncorr      (angle_regs_ecc_evt.uncorr),
      .evt_info        (evt_info),
      .evt_corr_count  (angle_regs_ecc_evt.corr_count),
      .evt_uncorr_count(angle_regs_ecc_evt.uncorr_count)
  );

  assign angle_regs_ecc_evt.ram       = evt_info.ram;
  assign angle_regs_ecc_evt.inst      = evt_info.inst;
  assign angle_regs_ecc_evt.addr      = evt_info.addr;
  assign angle_regs_ecc_evt.tag_valid = evt_info.tag_valid;
  assign angle_regs_ecc_evt.tag       = evt_info.tag;

endmodule
