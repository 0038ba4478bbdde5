module prs_ingress_frame
  import prs_pkg::*;
(
    input  logic                                         core_clk,
    input  logic                                         core_rst_n,
    input  logic                                         fifo_frame_valid,
    output logic                                         frame_fifo_ready,
    input  logic           [AXIS_USER_W+AXIS_DATA_W-1:0] fifo_frame_data,
    input  logic                                         fifo_frame_live,
    input  logic                                         regs_ing_enable,
    input  prs_prof_t      [              NUM_SLOTS-1:0] seq_ing_prof,
    output logic                                         ing_seq_start_req,
    output logic           [                FRAME_W-1:0] ing_seq_start_frame,
    input  logic                                         seq_ing_start_done,
    // the reason of a drop is recorded by the sequencer itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  prs_start_rsp_t                               seq_ing_start_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         ing_seq_evt_valid,
    output prs_ing_evt_t                                 ing_seq_evt,
    input  prs_abort_t                                   seq_ing_abort,
    output logic                                         ing_dfe_valid,
    output prs_cap_t                                     ing_dfe_data,
    output prs_err_evt_t                                 ing_regs_err
);

  localparam int INSTANT_W = 13;
  localparam int CHIRPS_W = 14;
  localparam int HALF_W = AXIS_DATA_W / 2;

  typedef enum logic [1:0] {
    MODE_DISCARD = 2'd0,
    MODE_PENDING = 2'd1,
    MODE_OPEN    = 2'd2
  } mode_e;

  // end marker waiting in the beat stage
  typedef struct packed {
    prs_tag_t    tag;
    logic        half;
    prs_fstat_e  status;
    prs_reason_e reason;
    logic        log;
  } close_t;

  // work left for the beat stage, in emission order
  typedef struct packed {
    logic eof_old;
    logic start;
    logic sof;
    logic low;
    logic high;
    logic eof_new;
  } work_t;

  // prefetch stage
  logic                             pre_valid_q;
  logic         [  AXIS_DATA_W-1:0] pre_data_q;
  logic         [  AXIS_USER_W-1:0] pre_user_q;
  logic                             pop;
  logic                             pop_q;
  logic                             pre_move;
  logic                             live_q;
  logic                             ing_reset_seen;

  // beat stage
  work_t                            work_q;
  logic         [$bits(work_t)-1:0] work_bits;
  work_t                            work_next;
  logic                             work_load;
  logic                             work_room;
  logic                             wait_q;
  logic         [  AXIS_DATA_W-1:0] beat_data_q;
  logic                             beat_group_q;
  logic                             beat_first_q;
  logic                             beat_last_q;
  close_t                           close_old_q;
  close_t                           close_new_q;

  // decision on the prefetched beat or a pending abort
  logic                             take_reset;
  logic                             take_abort;
  logic                             take_beat;
  logic                             beat_fs;
  logic                             beat_cs;
  logic                             beat_ce;
  logic                             beat_group;
  prs_reason_e                      open_reason;
  prs_reason_e                      first_reason;
  work_t                            beat_work;
  close_t                           beat_close_old;
  close_t                           beat_close_new;

  // frame state
  mode_e                            mode_q;
  mode_e                            mode_next;
  logic                             mode_load;
  logic                             after_good_q;
  logic                             first_fail_q;
  logic                             in_chirp_q;
  logic                             expect_group_q;
  logic         [    INSTANT_W-1:0] instant_q;
  logic         [     CHIRPS_W-1:0] chirps_q;
  logic         [    INSTANT_W-1:0] last_instant_q;
  logic         [     CHIRPS_W-1:0] last_chirp_q;
  logic                             count_load;
  logic         [      FRAME_W-1:0] frame_next_q;
  prs_tag_t                         tag_q;
  logic                             half_q;
  logic         [              3:0] prof_range_log2_q;
  prs_dec_e                         prof_dec_q;
  logic         [      CHIRP_W-1:0] prof_chirps_q;
  logic                             prof_loaded_q;

  // sequencer handshake and abort
  logic                             req_q;
  logic                             done_q;
  logic                             rsp_accept_q;
  logic         [       SLOT_W-1:0] rsp_slot_q;
  logic                             rsp_half_q;
  logic                             resolve;
  logic                             reset_pend_q;
  logic                             abort_pend_q;
  prs_reason_e                      abort_reason_q;
  logic                             abort_hit;
  logic                             stray_pend_q;
  logic                             stray_set;

  // emission
  prs_cap_t                         emit_data;
  logic                             emit_valid;
  prs_ing_evt_t                     emit_evt;
  logic                             emit_evt_valid;
  logic                             emit_log;
  prs_reason_e                      emit_log_reason;
  logic         [      FRAME_W-1:0] emit_log_frame;
  work_t                            work_done;

  // prefetch one beat, at most every second cycle
  assign ing_reset_seen = live_q & ~fifo_frame_live;
  assign pre_move = pre_valid_q & take_beat;
  assign frame_fifo_ready = (~pre_valid_q | pre_move) & ~pop_q & ~ing_reset_seen;
  assign pop = fifo_frame_valid & frame_fifo_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      live_q <= 1'b0;
      pop_q  <= 1'b0;
    end else begin
      live_q <= fifo_frame_live;
      pop_q  <= pop;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pre_valid_q <= 1'b0;
    end else if (pop || pre_move || ing_reset_seen) begin
      pre_valid_q <= pop;
    end
  end

  always_ff @(posedge core_clk) begin
    if (pop) begin
      {pre_user_q, pre_data_q} <= fifo_frame_data;
    end
  end

  // decision
  assign work_bits = work_q;
  assign work_room = ((work_bits & (work_bits - 1'b1)) == '0) & ~work_q.start;
  assign abort_hit = abort_pend_q & (mode_q == MODE_OPEN);
  assign take_reset = work_room & reset_pend_q;
  assign take_abort = work_room & ~reset_pend_q & abort_pend_q;
  assign take_beat = work_room & ~reset_pend_q & ~abort_pend_q & pre_valid_q;

  assign beat_fs = pre_user_q[TUSER_FRAME_START];
  assign beat_cs = pre_user_q[TUSER_CHIRP_START];
  assign beat_ce = pre_user_q[TUSER_CHIRP_END];
  assign beat_group = pre_user_q[TUSER_GROUP];

  // the first failing check in the order of the framing table is reported
  always_comb begin
    open_reason = RSN_NONE;
    if (beat_group != expect_group_q) begin
      open_reason = RSN_GROUP_ORDER;
    end else if (beat_cs == in_chirp_q) begin
      open_reason = RSN_CHIRP_START;
    end else if (beat_ce && !beat_group) begin
      open_reason = RSN_CHIRP_END;
    end else if (beat_group && !beat_ce && instant_q == last_instant_q) begin
      open_reason = RSN_CHIRP_END;
    end else if (beat_group && beat_ce && instant_q != last_instant_q) begin
      open_reason = RSN_SAMPLE_COUNT;
    end
  end

  always_comb begin
    first_reason = RSN_NONE;
    if (beat_group) begin
      first_reason = RSN_GROUP_ORDER;
    end else if (!beat_cs) begin
      first_reason = RSN_CHIRP_START;
    end else if (beat_ce) begin
      first_reason = RSN_CHIRP_END;
    end
  end

  always_comb begin
    beat_work = '0;
    beat_close_old = '{
        tag: tag_q,
        half: half_q,
        status: FST_ABORTED,
        reason: RSN_NONE,
        log: 1'b1
    };
    beat_close_new = '{
        tag: tag_q,
        half: half_q,
        status: FST_GOOD,
        reason: RSN_NONE,
        log: 1'b0
    };
    if (beat_fs) begin
      if (mode_q == MODE_OPEN) begin
        beat_work.eof_old = 1'b1;
        beat_close_old.reason = in_chirp_q ? RSN_FRAME_START : RSN_CHIRP_COUNT;
      end
      if (regs_ing_enable) begin
        beat_work.start = 1'b1;
        beat_work.sof = 1'b1;
        beat_close_new.tag.frame = frame_next_q;
        if (first_reason == RSN_NONE) begin
          beat_work.low  = 1'b1;
          beat_work.high = 1'b1;
        end else begin
          beat_work.eof_new = 1'b1;
          beat_close_new.status = FST_ABORTED;
          beat_close_new.reason = first_reason;
          beat_close_new.log = 1'b1;
        end
      end
    end else if (mode_q == MODE_OPEN) begin
      if (open_reason != RSN_NONE) begin
        beat_work.eof_old = 1'b1;
        beat_close_old.reason = open_reason;
      end else begin
        beat_work.low  = 1'b1;
        beat_work.high = 1'b1;
        if (beat_ce && chirps_q == last_chirp_q) begin
          beat_work.eof_new = 1'b1;
        end
      end
    end
  end

  // mode
  assign resolve = done_q & wait_q;

  always_comb begin
    mode_next = mode_q;
    mode_load = 1'b0;
    if (resolve) begin
      mode_load = 1'b1;
      mode_next = (rsp_accept_q && !first_fail_q) ? MODE_OPEN : MODE_DISCARD;
    end else if (take_reset || take_abort) begin
      mode_load = 1'b1;
      mode_next = MODE_DISCARD;
    end else if (take_beat) begin
      if (beat_fs) begin
        mode_load = 1'b1;
        mode_next = regs_ing_enable ? MODE_PENDING : MODE_DISCARD;
      end else if (mode_q == MODE_OPEN && (open_reason != RSN_NONE || beat_work.eof_new)) begin
        mode_load = 1'b1;
        mode_next = MODE_DISCARD;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mode_q <= MODE_DISCARD;
    end else if (mode_load) begin
      mode_q <= mode_next;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      after_good_q <= 1'b0;
    end else if (take_beat || take_reset || take_abort) begin
      after_good_q <= take_beat & ~beat_fs & (mode_q == MODE_OPEN) & beat_work.eof_new
                    & (open_reason == RSN_NONE);
    end
  end

  assign stray_set = take_beat & ~beat_fs & (mode_q == MODE_DISCARD) & after_good_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      first_fail_q <= 1'b0;
    end else if (take_beat && beat_fs && regs_ing_enable) begin
      first_fail_q <= first_reason != RSN_NONE;
    end
  end

  // chirp and sample counters
  assign count_load = take_beat & (beat_fs ? (regs_ing_enable & (first_reason == RSN_NONE))
                                           : ((mode_q == MODE_OPEN) & (open_reason == RSN_NONE)));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_chirp_q     <= 1'b0;
      expect_group_q <= 1'b0;
      instant_q      <= '0;
      chirps_q       <= '0;
    end else if (count_load) begin
      expect_group_q <= ~beat_group;
      if (beat_fs) begin
        in_chirp_q <= 1'b1;
        instant_q  <= '0;
        chirps_q   <= '0;
      end else begin
        in_chirp_q <= beat_cs | (in_chirp_q & ~beat_ce);
        if (beat_cs) begin
          instant_q <= '0;
        end else if (beat_group && !beat_ce) begin
          instant_q <= instant_q + INSTANT_W'(1);
        end
        if (beat_ce) begin
          chirps_q <= chirps_q + CHIRPS_W'(1);
        end
      end
    end
  end

  // frame numbers and the tag of the open frame
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_next_q <= '0;
    end else if (take_beat && beat_fs && regs_ing_enable) begin
      frame_next_q <= frame_next_q + FRAME_W'(1);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tag_q  <= '0;
      half_q <= 1'b0;
    end else if ((take_beat && beat_fs && regs_ing_enable) || (resolve && rsp_accept_q)) begin
      if (resolve) begin
        tag_q.slot <= rsp_slot_q;
        half_q     <= rsp_half_q;
      end else begin
        tag_q.frame <= frame_next_q;
      end
    end
  end

  // profile of the open frame, limits one cycle later
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prof_range_log2_q <= '0;
      prof_dec_q        <= DEC_1;
      prof_chirps_q     <= '0;
    end else if (resolve && rsp_accept_q) begin
      prof_range_log2_q <= seq_ing_prof[rsp_slot_q].range_log2;
      prof_dec_q        <= seq_ing_prof[rsp_slot_q].dec;
      prof_chirps_q     <= seq_ing_prof[rsp_slot_q].chirps;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prof_loaded_q <= 1'b0;
    end else begin
      prof_loaded_q <= resolve & rsp_accept_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_instant_q <= '0;
      last_chirp_q   <= '0;
    end else if (prof_loaded_q) begin
      last_instant_q <= (INSTANT_W'(1) << (prof_range_log2_q + 4'(prof_dec_q))) - INSTANT_W'(1);
      last_chirp_q   <= CHIRPS_W'(prof_chirps_q) - CHIRPS_W'(1);
    end
  end

  // sequencer handshake
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      done_q       <= 1'b0;
      rsp_accept_q <= 1'b0;
      rsp_slot_q   <= '0;
      rsp_half_q   <= 1'b0;
    end else begin
      done_q       <= seq_ing_start_done;
      rsp_accept_q <= seq_ing_start_rsp.accept;
      rsp_slot_q   <= seq_ing_start_rsp.slot;
      rsp_half_q   <= seq_ing_start_rsp.half;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      req_q  <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      req_q <= work_q.start & ~wait_q & ~work_q.eof_old;
      if ((work_q.start && !wait_q && !work_q.eof_old) || resolve) begin
        wait_q <= ~resolve;
      end
    end
  end

  assign ing_seq_start_req   = req_q;
  assign ing_seq_start_frame = tag_q.frame;

  // aborts: an ingress reset or a sequencer abort of the open frame
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reset_pend_q <= 1'b0;
    end else if (ing_reset_seen || take_reset) begin
      reset_pend_q <= ing_reset_seen;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      abort_pend_q   <= 1'b0;
      abort_reason_q <= RSN_NONE;
    end else if ((seq_ing_abort.valid && mode_q != MODE_DISCARD && seq_ing_abort.frame == tag_q.frame)
                 || take_abort) begin
      abort_pend_q   <= ~take_abort;
      abort_reason_q <= seq_ing_abort.reason;
    end
  end

  // beat stage
  always_comb begin
    work_done = '0;
    if (work_q.eof_old) begin
      work_done.eof_old = 1'b1;
    end else if (work_q.start) begin
      work_done.start = resolve;
    end else if (work_q.sof) begin
      work_done.sof = 1'b1;
    end else if (work_q.low) begin
      work_done.low = 1'b1;
    end else if (work_q.high) begin
      work_done.high = 1'b1;
    end else if (work_q.eof_new) begin
      work_done.eof_new = 1'b1;
    end
  end

  assign work_load = take_reset | take_abort | take_beat;

  always_comb begin
    work_next = work_q & ~work_done;
    if (resolve && !rsp_accept_q) begin
      work_next = '0;
    end
    if (take_reset) begin
      work_next = '{eof_old: mode_q == MODE_OPEN, default: 1'b0};
    end else if (take_abort) begin
      work_next = '{eof_old: abort_hit, default: 1'b0};
    end else if (take_beat) begin
      work_next = beat_work;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      work_q <= '0;
    end else if (work_load || work_done != '0 || resolve) begin
      work_q <= work_next;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      close_old_q <= '0;
      close_new_q <= '0;
    end else if (work_load) begin
      if (take_beat) begin
        close_old_q <= beat_close_old;
        close_new_q <= beat_close_new;
      end else begin
        close_old_q <= '{
            tag: tag_q,
            half: half_q,
            status: FST_ABORTED,
            reason: take_reset ? RSN_INGRESS_RESET : abort_reason_q,
            log: take_reset
        };
      end
    end else if (resolve && rsp_accept_q) begin
      close_new_q.tag.slot <= rsp_slot_q;
      close_new_q.half <= rsp_half_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_group_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else if (take_beat) begin
      beat_group_q <= beat_group;
      beat_first_q <= beat_cs;
      beat_last_q  <= beat_ce;
    end
  end

  always_ff @(posedge core_clk) begin
    if (take_beat) begin
      beat_data_q <= pre_data_q;
    end
  end

  // emission, one vector per cycle
  always_comb begin
    emit_valid = 1'b0;
    emit_data = '0;
    emit_data.status = FST_GOOD;
    emit_data.reason = RSN_NONE;
    emit_data.tag = tag_q;
    emit_data.half = half_q;
    emit_evt = '0;
    emit_evt.frame = tag_q.frame;
    emit_evt_valid = 1'b0;
    emit_log = 1'b0;
    emit_log_reason = RSN_NONE;
    emit_log_frame = tag_q.frame;
    if (work_done.eof_old) begin
      emit_valid = 1'b1;
      emit_data.kind = KIND_EOF;
      emit_data.tag = close_old_q.tag;
      emit_data.half = close_old_q.half;
      emit_data.status = close_old_q.status;
      emit_data.reason = close_old_q.reason;
      emit_evt_valid = 1'b1;
      emit_evt.frame_end = 1'b1;
      emit_evt.aborted = close_old_q.status == FST_ABORTED;
      emit_evt.reason = close_old_q.reason;
      emit_evt.frame = close_old_q.tag.frame;
      emit_log = close_old_q.log;
      emit_log_reason = close_old_q.reason;
      emit_log_frame = close_old_q.tag.frame;
    end else if (work_done.sof) begin
      emit_valid = 1'b1;
      emit_data.kind = KIND_SOF;
      emit_evt_valid = 1'b1;
      emit_evt.frame_start = 1'b1;
    end else if (work_done.low || work_done.high) begin
      emit_valid = 1'b1;
      emit_data.kind = KIND_DATA;
      emit_data.chan = {beat_group_q, work_done.high};
      emit_data.smp = work_done.high ? beat_data_q[AXIS_DATA_W-1:HALF_W] : beat_data_q[HALF_W-1:0];
      emit_data.chirp_first = work_done.low & beat_first_q;
      emit_data.chirp_last = work_done.high & beat_last_q;
      emit_evt_valid = emit_data.chirp_first | emit_data.chirp_last;
      emit_evt.chirp_start = emit_data.chirp_first;
      emit_evt.chirp_end = emit_data.chirp_last;
    end else if (work_done.eof_new) begin
      emit_valid = 1'b1;
      emit_data.kind = KIND_EOF;
      emit_data.tag = close_new_q.tag;
      emit_data.half = close_new_q.half;
      emit_data.status = close_new_q.status;
      emit_data.reason = close_new_q.reason;
      emit_evt_valid = 1'b1;
      emit_evt.frame_end = 1'b1;
      emit_evt.aborted = close_new_q.status == FST_ABORTED;
      emit_evt.reason = close_new_q.reason;
      emit_evt.frame = close_new_q.tag.frame;
      emit_log = close_new_q.log;
      emit_log_reason = close_new_q.reason;
      emit_log_frame = close_new_q.tag.frame;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stray_pend_q <= 1'b0;
    end else if (stray_set || (stray_pend_q && !emit_log)) begin
      stray_pend_q <= stray_set;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ing_dfe_valid     <= 1'b0;
      ing_seq_evt_valid <= 1'b0;
      ing_regs_err      <= '0;
    end else begin
      ing_dfe_valid     <= emit_valid;
      ing_seq_evt_valid <= emit_evt_valid;
      if (emit_log) begin
        ing_regs_err <= '{
            valid: 1'b1,
            sev: SEV_MINOR,
            reason: emit_log_reason,
            frame: emit_log_frame
        };
      end else if (stray_pend_q) begin
        ing_regs_err <= '{
            valid: 1'b1,
            sev: SEV_MINOR,
            reason: RSN_CHIRP_COUNT,
            frame: tag_q.frame
        };
      end else begin
        ing_regs_err <= '0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ing_dfe_data <= '0;
    end else if (emit_valid) begin
      ing_dfe_data <= emit_data;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ing_seq_evt <= '0;
    end else if (emit_evt_valid) begin
      ing_seq_evt <= emit_evt;
    end
  end

endmodule
