module prs_post
  import prs_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input  logic      angle_post_valid,
    output logic      post_angle_ready,
    input  prs_beam_t angle_post_data,

    // records need no slot parameter, and only the ring settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input prs_prof_t     [NUM_SLOTS-1:0] seq_post_prof,
    input prs_regs_cfg_t                 regs_post_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input prs_abort_t                    seq_post_abort,
    input logic                          regs_post_ring_restart,

    output logic        post_axi_wr_valid,
    input  logic        axi_post_wr_ready,
    output prs_wr_req_t post_axi_wr,
    output logic        post_axi_wdat_valid,
    input  logic        axi_post_wdat_ready,
    output prs_wr_dat_t post_axi_wdat,
    input  logic        axi_post_wrsp_valid,
    input  prs_wr_rsp_t axi_post_wrsp,

    output logic                        post_seq_close_valid,
    output prs_close_t                  post_seq_close,
    output logic                        post_seq_ask_valid,
    output logic         [ FRAME_W-1:0] post_seq_ask_frame,
    input  prs_abort_t                  seq_post_answer,
    output logic         [RING_IDX_W:0] post_regs_head,
    output prs_err_evt_t                post_regs_err,

    input  prs_ecc_inj_t regs_post_ecc_inj,
    output logic         post_regs_ecc_inj_done,
    output prs_ecc_evt_t post_regs_ecc_evt
);

  localparam int BUF_RECORDS = 64;
  localparam int SEQ_W = $clog2(BUF_RECORDS) + 1;
  localparam int DIV_LATENCY = 19;
  localparam int CORDIC_LATENCY = 17;
  localparam int INFLIGHT_W = 5;
  localparam int BURST_BEATS = 16;

  typedef struct packed {
    logic                  wrap;
    logic [RING_IDX_W-1:0] index;
  } ring_ptr_t;

  // ring pointer arithmetic, the wrap bit toggles at every pass
  function automatic logic [RING_IDX_W:0] ring_used(input ring_ptr_t head, input ring_ptr_t tail,
                                                    input logic [RING_IDX_W:0] size);
    if (head.wrap == tail.wrap) begin
      return {1'b0, head.index} - {1'b0, tail.index};
    end else begin
      return size - {1'b0, tail.index} + {1'b0, head.index};
    end
  endfunction

  function automatic ring_ptr_t ring_next(input ring_ptr_t pointer,
                                          input logic [RING_IDX_W:0] size);
    if ({1'b0, pointer.index} == size - 1'b1) begin
      return '{wrap: !pointer.wrap, index: '0};
    end else begin
      return '{wrap: pointer.wrap, index: pointer.index + 1'b1};
    end
  endfunction

  function automatic logic [15:0] add_sat16(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[16] ? 16'hffff : sum[15:0];
  endfunction

  // ring settings are registered at the port, because the ready and reservation logic behind
  // them leaves no room for a register file path in the same cycle
  logic      [AXI_ADDR_W-1:0] port_base_q;
  logic      [  RING_IDX_W:0] port_size_q;
  ring_ptr_t                  tail_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      port_base_q <= '0;
      port_size_q <= '0;
      tail_q      <= '0;
    end else begin
      port_base_q <= regs_post_cfg.ring_base;
      port_size_q <= regs_post_cfg.ring_size;
      tail_q      <= regs_post_cfg.ring_tail;
    end
  end

  // ring settings, every write of them restarts the ring at index 0
  logic [AXI_ADDR_W-1:0] ring_base_q;
  logic [  RING_IDX_W:0] ring_size_q;
  logic                  restart_q;
  logic                  cfg_changed;

  assign cfg_changed = (port_base_q != ring_base_q) || (port_size_q != ring_size_q) || restart_q;

  // frame state
  typedef enum logic [2:0] {
    FRM_IDLE,
    FRM_OPEN,
    FRM_RECORD,
    FRM_DRAIN,
    FRM_ASK,
    FRM_CLOSE
  } frame_state_e;

  frame_state_e                  state_q;
  ring_ptr_t                     resv_q;
  ring_ptr_t                     frame_ptr_q;
  logic         [          32:0] frame_addr_q;
  prs_tag_t                      frame_tag_q;
  logic                          recorded_q;
  logic         [     DET_W-1:0] written_q;
  logic         [          15:0] ring_drops_q;
  logic         [          15:0] unrec_count_q;
  logic         [   FRAME_W-1:0] unrec_first_q;
  // the end marker supplies status, reason, drop counts and statistics only
  /* verilator lint_off UNUSEDSIGNAL */
  prs_det_t                      eof_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // open burst
  logic                          burst_open_q;
  logic         [          32:0] burst_addr_q;
  logic         [           4:0] burst_beats_q;

  logic         [     SEQ_W-1:0] seq_q;
  logic         [     SEQ_W-1:0] sent;
  logic         [INFLIGHT_W-1:0] inflight_q;
  logic                          burst_full;
  logic                          ring_idle;

  logic                          in_fire;
  logic                          in_data;
  logic                          in_sof;
  logic                          in_eof;
  logic                          buffer_space;
  logic                          fits;
  logic                          reserve;
  logic                          drop;
  logic         [          32:0] index_addr;
  logic                          page_last;
  logic                          ring_last;
  logic                          burst_close;
  logic         [          32:0] burst_start;
  logic                          record_we;
  logic                          frame_we;
  logic         [AXI_DATA_W-1:0] frame_record;
  logic                          pipe_valid;
  logic                          out_valid;

  // aborts: the broadcast, and an uncorrectable record read of the open frame
  prs_abort_t                    seq_abort_q;
  logic                          aborted_q;
  prs_reason_e                   abort_reason_q;
  prs_abort_t                    pending_abort_q;
  logic                          record_good_q;
  prs_ecc_evt_t                  buf_ecc_evt;
  logic                          wr_err;
  logic         [   FRAME_W-1:0] wr_err_frame;
  logic                          wr_poison;
  logic                          record_bad;
  logic                          record_poisoned_q;
  logic                          ecc_hit;
  logic                          wr_err_hit;
  logic                          poison_hit;
  logic                          frame_active;
  logic                          seq_hit;
  logic                          local_hit;
  logic                          abort_now;
  prs_reason_e                   abort_now_reason;
  logic                          frame_aborted;
  logic                          sof_fire;
  logic         [   FRAME_W-1:0] sof_frame;
  logic                          sof_pending_hit;
  logic                          sof_abort;
  prs_reason_e                   sof_reason;
  logic                          pending_keep;
  logic         [   FRAME_W-1:0] open_frame;

  assign in_data = angle_post_data.det.kind == KIND_DATA;
  assign in_sof = angle_post_data.det.kind == KIND_SOF;
  assign in_eof = !in_data && !in_sof;
  assign buffer_space = (seq_q - sent) < SEQ_W'(BUF_RECORDS);
  assign fits = ring_used(resv_q, tail_q, ring_size_q) < ring_size_q;

  assign frame_active = (state_q == FRM_OPEN) || (state_q == FRM_RECORD) || (state_q == FRM_DRAIN)
                        || (state_q == FRM_ASK);
  // the broadcast is registered on entry, because it reaches the record data and so the buffer's
  // ecc encoder, which leaves no room for the port budget
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      seq_abort_q <= '0;
    end else begin
      seq_abort_q <= seq_post_abort;
    end
  end

  assign seq_hit = seq_abort_q.valid && (seq_abort_q.frame == frame_tag_q.frame);
  assign ecc_hit = buf_ecc_evt.uncorr && buf_ecc_evt.tag_valid
                   && (buf_ecc_evt.tag.frame == frame_tag_q.frame);
  assign wr_err_hit = wr_err && (wr_err_frame == frame_tag_q.frame);
  assign poison_hit = wr_poison && (wr_err_frame == frame_tag_q.frame);
  assign local_hit = ecc_hit || wr_err_hit || poison_hit;
  assign abort_now = frame_active && !aborted_q && (seq_hit || local_hit);
  assign abort_now_reason = seq_hit ? seq_abort_q.reason :
      (ecc_hit || poison_hit) ? RSN_ECC_DATA : RSN_AXI_RESP;
  assign frame_aborted = aborted_q || abort_now;

  // answer of prs_seq to a close request, a reason other than NONE refuses it
  logic answer_hit;
  logic answer_refused;

  assign answer_hit = seq_post_answer.valid && (state_q == FRM_ASK)
                      && (seq_post_answer.frame == frame_tag_q.frame);
  assign answer_refused = answer_hit && (seq_post_answer.reason != RSN_NONE);

  // an abort that overtakes the start marker of its frame is kept for it
  assign sof_fire = in_fire && in_sof && (state_q == FRM_IDLE) && !cfg_changed;
  assign sof_frame = angle_post_data.det.tag.frame;
  assign sof_pending_hit = pending_abort_q.valid && (pending_abort_q.frame == sof_frame);
  assign sof_abort = sof_pending_hit || (seq_abort_q.valid && (seq_abort_q.frame == sof_frame));
  assign sof_reason = sof_pending_hit ? pending_abort_q.reason : seq_abort_q.reason;
  assign pending_keep = pending_abort_q.valid && !(sof_fire && !frame_after(
      pending_abort_q.frame, sof_frame
  ));
  assign open_frame = sof_fire ? sof_frame : frame_tag_q.frame;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pending_abort_q <= '0;
    end else if (seq_abort_q.valid && frame_after(
            seq_abort_q.frame, open_frame
        ) && !(pending_keep && !frame_after(
            pending_abort_q.frame, seq_abort_q.frame
        ))) begin
      pending_abort_q <= seq_abort_q;
    end else if (!pending_keep) begin
      pending_abort_q.valid <= 1'b0;
    end
  end

  always_comb begin
    unique case (state_q)
      FRM_IDLE: post_angle_ready = !in_sof || !cfg_changed;
      FRM_OPEN: begin
        if (in_data) begin
          post_angle_ready = aborted_q || !recorded_q || (buffer_space && !burst_full);
        end else begin
          post_angle_ready = (inflight_q == '0) && !burst_full && buffer_space;
        end
      end
      default:  post_angle_ready = 1'b0;
    endcase
  end

  assign in_fire = angle_post_valid && post_angle_ready;
  assign reserve = in_fire && in_data && (state_q == FRM_OPEN) && !frame_aborted && recorded_q && fits;
  assign drop = in_fire && in_data && (state_q == FRM_OPEN) && !frame_aborted && !(recorded_q && fits);

  // burst of consecutive records that stops at 16 beats, a 4 KB page end or the ring end
  assign index_addr = {1'b0, ring_base_q[31:0]} + {8'd0, resv_q.index, 5'd0};
  assign page_last = (ring_base_q[11:5] + resv_q.index[6:0]) == 7'h7f;
  assign ring_last = {1'b0, resv_q.index} == ring_size_q - 1'b1;
  assign burst_start = burst_open_q ? burst_addr_q : index_addr;
  assign burst_close = reserve && (page_last || ring_last || (burst_beats_q == 5'(BURST_BEATS - 1)));

  logic                 burst_push;
  logic [         32:0] burst_push_addr;
  logic [AXI_LEN_W-1:0] burst_push_len;

  always_comb begin
    burst_push      = 1'b0;
    burst_push_addr = burst_start;
    burst_push_len  = AXI_LEN_W'(burst_beats_q);
    if (burst_close) begin
      burst_push = 1'b1;
    end else if (in_fire && in_eof && (state_q == FRM_OPEN) && burst_open_q) begin
      burst_push     = 1'b1;
      burst_push_len = AXI_LEN_W'(burst_beats_q - 1'b1);
    end else if (frame_we) begin
      burst_push      = 1'b1;
      burst_push_addr = frame_addr_q;
      burst_push_len  = '0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      burst_open_q  <= 1'b0;
      burst_addr_q  <= '0;
      burst_beats_q <= '0;
    end else if (burst_push) begin
      burst_open_q  <= 1'b0;
      burst_beats_q <= '0;
    end else if (reserve) begin
      burst_open_q  <= 1'b1;
      burst_addr_q  <= burst_start;
      burst_beats_q <= burst_beats_q + 1'b1;
    end
  end

  // frame sequence; an abort met here overrides a good end marker, the first reason is kept
  prs_fstat_e         final_status;
  prs_reason_e        final_reason;
  logic               eof_closed;
  logic               frame_good;
  logic        [15:0] drop_total;

  assign eof_closed = (eof_q.status == FST_ABORTED) || (eof_q.status == FST_DROPPED);

  always_comb begin
    final_status = eof_q.status;
    final_reason = eof_q.reason;
    if (!eof_closed && frame_aborted) begin
      final_status = FST_ABORTED;
      final_reason = aborted_q ? abort_reason_q : abort_now_reason;
    end else if ((eof_q.status == FST_GOOD) && (ring_drops_q != '0)) begin
      final_status = FST_TRUNCATED;
    end
  end

  assign frame_good = (final_status == FST_GOOD) || (final_status == FST_TRUNCATED);
  assign drop_total = add_sat16(eof_q.drop_count, ring_drops_q);
  assign frame_we   = (state_q == FRM_RECORD) && !burst_full;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q        <= FRM_IDLE;
      ring_base_q    <= '0;
      ring_size_q    <= '0;
      resv_q         <= '0;
      post_regs_head <= '0;
      frame_ptr_q    <= '0;
      frame_addr_q   <= '0;
      frame_tag_q    <= '0;
      recorded_q     <= 1'b0;
      written_q      <= '0;
      ring_drops_q   <= '0;
      unrec_count_q  <= '0;
      unrec_first_q  <= '0;
      eof_q          <= '0;
      aborted_q      <= 1'b0;
      abort_reason_q <= RSN_NONE;
      record_good_q  <= 1'b0;
    end else begin
      if (sof_fire) begin
        aborted_q      <= sof_abort;
        abort_reason_q <= sof_reason;
      end else if (abort_now) begin
        aborted_q      <= 1'b1;
        abort_reason_q <= abort_now_reason;
      end else if (answer_refused) begin
        aborted_q      <= 1'b1;
        abort_reason_q <= seq_post_answer.reason;
      end
      unique case (state_q)
        FRM_IDLE: begin
          if (cfg_changed) begin
            ring_base_q    <= port_base_q;
            ring_size_q    <= port_size_q;
            resv_q         <= '0;
            post_regs_head <= '0;
          end else if (in_fire && in_sof) begin
            frame_tag_q  <= angle_post_data.det.tag;
            written_q    <= '0;
            ring_drops_q <= '0;
            frame_ptr_q  <= resv_q;
            frame_addr_q <= index_addr;
            recorded_q   <= fits;
            if (fits) begin
              resv_q <= ring_next(resv_q, ring_size_q);
            end else begin
              unrec_count_q <= add_sat16(unrec_count_q, 16'd1);
              if (unrec_count_q == '0) begin
                unrec_first_q <= angle_post_data.det.tag.frame;
              end
            end
            state_q <= FRM_OPEN;
          end
        end
        FRM_OPEN: begin
          if (reserve) begin
            resv_q    <= ring_next(resv_q, ring_size_q);
            written_q <= written_q + 1'b1;
          end
          if (drop) begin
            ring_drops_q <= add_sat16(ring_drops_q, 16'd1);
          end
          if (in_fire && in_eof) begin
            eof_q   <= angle_post_data.det;
            state_q <= recorded_q ? FRM_RECORD : FRM_CLOSE;
          end
        end
        FRM_RECORD: begin
          if (frame_we) begin
            record_good_q <= frame_good;
            state_q       <= FRM_DRAIN;
          end
        end
        FRM_DRAIN: begin
          // a frame record written as good before the abort, or one whose write went out
          // corrupt, is written again from a new buffer word once the earlier write has its
          // response, because AXI does not order writes on two IDs
          if (ring_idle) begin
            if ((frame_aborted && record_good_q) || record_poisoned_q) begin
              state_q <= FRM_RECORD;
            end else if (record_good_q) begin
              state_q <= FRM_ASK;
            end else begin
              state_q <= FRM_CLOSE;
            end
          end
        end
        FRM_ASK: begin
          // a good record is published only once prs_seq has granted the close, which it does
          // after the last burst of the frame has its response and no abort of it is pending
          if (frame_aborted) begin
            state_q <= FRM_RECORD;
          end else if (answer_hit) begin
            state_q <= answer_refused ? FRM_RECORD : FRM_CLOSE;
          end
        end
        default: begin
          // an aborted or dropped frame keeps only its frame record
          if (recorded_q) begin
            unrec_count_q <= '0;
            unrec_first_q <= '0;
            if (!frame_good) begin
              resv_q         <= ring_next(frame_ptr_q, ring_size_q);
              post_regs_head <= ring_next(frame_ptr_q, ring_size_q);
            end else begin
              post_regs_head <= resv_q;
            end
          end
          state_q <= FRM_IDLE;
        end
      endcase
    end
  end

  // close request
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      post_seq_ask_valid <= 1'b0;
      post_seq_ask_frame <= '0;
    end else begin
      post_seq_ask_valid <= ((state_q == FRM_DRAIN) && ring_idle && record_good_q && !frame_aborted
                             && !record_poisoned_q)
                            || ((state_q == FRM_ASK) && !frame_aborted && !answer_hit);
      if (state_q == FRM_DRAIN) begin
        post_seq_ask_frame <= frame_tag_q.frame;
      end
    end
  end

  // the frame record's last write came back poisoned or was read uncorrectable
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      record_poisoned_q <= 1'b0;
    end else if (frame_we) begin
      record_poisoned_q <= 1'b0;
    end else if (record_bad) begin
      record_poisoned_q <= 1'b1;
    end
  end

  // a ring restart is held until the frame sequence is idle
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      restart_q <= 1'b0;
    end else if (regs_post_ring_restart) begin
      restart_q <= 1'b1;
    end else if (state_q == FRM_IDLE) begin
      restart_q <= 1'b0;
    end
  end

  // frame record, an aborted or dropped frame keeps no counts or statistics
  always_comb begin
    frame_record          = '0;
    frame_record[7:0]     = REC_TYPE_FRAME;
    frame_record[9:8]     = final_status;
    frame_record[31:16]   = frame_tag_q.frame;
    frame_record[33:32]   = frame_tag_q.slot;
    frame_record[44:40]   = final_reason;
    frame_record[111:96]  = unrec_count_q;
    frame_record[127:112] = unrec_first_q;
    if (frame_good) begin
      frame_record[58:48]   = written_q;
      frame_record[79:64]   = drop_total;
      frame_record[80]      = ring_drops_q != '0;
      frame_record[81]      = eof_q.drop_fifo;
      frame_record[82]      = eof_q.drop_max;
      frame_record[151:128] = eof_q.stats.sat_count;
      frame_record[183:160] = eof_q.stats.blank_count;
      frame_record[195:192] = eof_q.max_exp;
    end
  end

  // close report
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      post_seq_close_valid <= 1'b0;
      post_seq_close       <= '0;
    end else begin
      post_seq_close_valid <= state_q == FRM_CLOSE;
      if (state_q == FRM_CLOSE) begin
        post_seq_close.tag        <= frame_tag_q;
        post_seq_close.status     <= final_status;
        post_seq_close.recorded   <= recorded_q;
        post_seq_close.det_count  <= (recorded_q && frame_good) ? written_q : '0;
        post_seq_close.drop_count <= frame_good ? drop_total : '0;
      end
    end
  end

  // ring errors, minor: the first dropped detection of a frame and a frame without a record
  logic ring_full_logged_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_full_logged_q <= 1'b0;
      post_regs_err      <= '0;
    end else begin
      post_regs_err.valid <= 1'b0;
      if (in_fire && in_sof && (state_q == FRM_IDLE)) begin
        ring_full_logged_q <= 1'b0;
        if (!fits) begin
          post_regs_err <= '{
              valid: 1'b1,
              sev: SEV_MINOR,
              reason: RSN_RING_NORECORD,
              frame: angle_post_data.det.tag.frame
          };
        end
      end else if (drop && recorded_q && !ring_full_logged_q) begin
        ring_full_logged_q <= 1'b1;
        post_regs_err <= '{
            valid: 1'b1,
            sev: SEV_MINOR,
            reason: RSN_RING_FULL,
            frame: frame_tag_q.frame
        };
      end
    end
  end

  // math pipeline: magnitude, phase and four parabolic offsets
  typedef struct packed {
    logic [SEQ_W-2:0]   seq;
    logic [FRAME_W-1:0] frame;
    logic [RANGE_W-1:0] range_bin;
    logic [DOP_W-1:0]   dop_bin;
    logic [3:0]         band_shift;
    logic [7:0]         az;
    logic [7:0]         el;
    logic [31:0]        power;
    logic [31:0]        noise;
  } side_t;

  side_t [DIV_LATENCY:0]       side_q;
  logic  [DIV_LATENCY:0]       side_valid;
  // the unit valids line up with the side data, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [          3:0]       div_valid;
  logic                        cordic_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [          3:0][15:0] offset;
  logic  [         15:0]       magnitude;
  logic  [         15:0]       phase;

  assign pipe_valid = reserve;
  assign side_valid[0] = pipe_valid;
  assign side_q[0] = '{
          seq: seq_q[SEQ_W-2:0],
          frame: frame_tag_q.frame,
          range_bin: angle_post_data.det.range_bin,
          dop_bin: angle_post_data.det.dop_bin,
          band_shift: angle_post_data.det.band_shift,
          az: angle_post_data.az,
          el: angle_post_data.el,
          power: angle_post_data.det.power,
          noise: angle_post_data.det.noise
      };

  for (genvar stage = 0; stage < DIV_LATENCY; stage++) begin : g_side
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        side_valid[stage+1] <= 1'b0;
      end else begin
        side_valid[stage+1] <= side_valid[stage];
      end
    end

    always_ff @(posedge core_clk) begin
      if (side_valid[stage]) begin
        side_q[stage+1] <= side_q[stage];
      end
    end
  end

  prs_post_cordic #(
      .PAD(DIV_LATENCY - CORDIC_LATENCY)
  ) u_cordic (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .post_cordic_valid    (pipe_valid),
      .post_cordic_beam     (angle_post_data.beam),
      .cordic_post_valid    (cordic_valid),
      .cordic_post_magnitude(magnitude),
      .cordic_post_phase    (phase)
  );

  // range, doppler, azimuth, elevation
  logic [3:0][31:0] lower;
  logic [3:0][31:0] centre;
  logic [3:0][31:0] upper;

  assign lower = {
    angle_post_data.el_lo,
    angle_post_data.az_lo,
    angle_post_data.det.dop_lo,
    angle_post_data.det.range_lo
  };
  assign centre = {
    angle_post_data.beam_power,
    angle_post_data.beam_power,
    angle_post_data.det.power,
    angle_post_data.det.power
  };
  assign upper = {
    angle_post_data.el_hi,
    angle_post_data.az_hi,
    angle_post_data.det.dop_hi,
    angle_post_data.det.range_hi
  };

  for (genvar axis = 0; axis < 4; axis++) begin : g_div
    prs_post_div u_div (
        .core_clk       (core_clk),
        .core_rst_n     (core_rst_n),
        .post_div_valid (pipe_valid),
        .post_div_lower (lower[axis]),
        .post_div_centre(centre[axis]),
        .post_div_upper (upper[axis]),
        .div_post_valid (div_valid[axis]),
        .div_post_offset(offset[axis])
    );
  end

  // detection record
  side_t                  out_side;
  logic  [AXI_DATA_W-1:0] det_record;

  assign out_valid = side_valid[DIV_LATENCY];
  assign out_side  = side_q[DIV_LATENCY];

  always_comb begin
    det_record          = '0;
    det_record[7:0]     = REC_TYPE_DET;
    det_record[31:16]   = out_side.frame;
    det_record[41:32]   = out_side.range_bin;
    det_record[56:48]   = out_side.dop_bin;
    det_record[79:64]   = offset[0];
    det_record[95:80]   = offset[1];
    det_record[103:96]  = out_side.az;
    det_record[111:104] = out_side.el;
    det_record[115:112] = out_side.band_shift;
    det_record[143:128] = offset[2];
    det_record[159:144] = offset[3];
    det_record[191:160] = out_side.power;
    det_record[223:192] = out_side.noise;
    det_record[239:224] = magnitude;
    det_record[255:240] = phase;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(pipe_valid) - INFLIGHT_W'(out_valid);
    end
  end

  // records enter the buffer in sequence order
  assign record_we = out_valid || frame_we;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      seq_q <= '0;
    end else if (pipe_valid || frame_we) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  prs_post_ring u_ring (
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .post_ring_we(record_we),
      .post_ring_waddr(out_valid ? out_side.seq : seq_q[SEQ_W-2:0]),
      .post_ring_wdata(out_valid ? det_record : frame_record),
      .ring_post_sent(sent),
      .post_ring_burst_valid(burst_push),
      .post_ring_burst_addr(burst_push_addr),
      .post_ring_burst_len(burst_push_len),
      .post_ring_burst_tag(frame_tag_q),
      .post_ring_burst_record(frame_we),
      .ring_post_burst_full(burst_full),
      .post_ring_base_hi(ring_base_q[AXI_ADDR_W-1:32]),
      .ring_post_idle(ring_idle),
      .post_axi_wr_valid(post_axi_wr_valid),
      .axi_post_wr_ready(axi_post_wr_ready),
      .post_axi_wr(post_axi_wr),
      .post_axi_wdat_valid(post_axi_wdat_valid),
      .axi_post_wdat_ready(axi_post_wdat_ready),
      .post_axi_wdat(post_axi_wdat),
      .axi_post_wrsp_valid(axi_post_wrsp_valid),
      .axi_post_wrsp(axi_post_wrsp),
      .ring_post_wr_err(wr_err),
      .ring_post_wr_err_frame(wr_err_frame),
      .ring_post_wr_poison(wr_poison),
      .ring_post_record_bad(record_bad),
      .post_ring_inj_arm     (regs_post_ecc_inj.arm && (regs_post_ecc_inj.ram == RAM_POST_BUF) &&
                              (regs_post_ecc_inj.inst == '0)),
      .post_ring_inj_double(regs_post_ecc_inj.double_bit),
      .ring_post_inj_done(post_regs_ecc_inj_done),
      .ring_post_ecc_evt(buf_ecc_evt)
  );

  assign post_regs_ecc_evt = buf_ecc_evt;

endmodule
