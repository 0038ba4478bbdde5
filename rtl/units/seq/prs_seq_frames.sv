module prs_seq_frames
  import prs_pkg::*;
#(
    localparam int unsigned OFFERS = RD_PORTS + WR_PORTS
) (
    input logic core_clk,
    input logic core_rst_n,

    // frame start
    input  logic                         ing_seq_start_req,
    input  logic           [FRAME_W-1:0] ing_seq_start_frame,
    output logic                         seq_ing_start_done,
    output prs_start_rsp_t               seq_ing_start_rsp,

    // slot view and decision
    input  logic                      armed_valid,
    input  logic      [   SLOT_W-1:0] armed_slot,
    input  logic                      armed_at_frame,
    input  logic      [  FRAME_W-1:0] armed_frame,
    input  logic                      running_valid,
    input  logic      [   SLOT_W-1:0] running_slot,
    input  prs_prof_t [NUM_SLOTS-1:0] prof,
    output logic                      start_fire,
    output logic                      start_take,
    output logic      [  FRAME_W-1:0] start_frame,
    output logic      [   SLOT_W-1:0] start_slot,
    output logic      [  FRAME_W-1:0] next_frame,

    // capture side
    // frames are matched by number; slots and the frame-start event are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 ing_seq_evt_valid,
    input  prs_ing_evt_t         ing_seq_evt,
    input  logic                 dfe_seq_stats_valid,
    input  prs_tag_t             dfe_seq_stats_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prs_cap_stats_t       dfe_seq_stats,
    output logic           [1:0] seq_cube_hold,
    input  logic                 cube_seq_done_valid,
    input  prs_cap_done_t        cube_seq_done,
    output logic                 seq_axi_capture,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 cube_seq_abort_req,
    input  prs_tag_t             cube_seq_abort_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // processing side
    output logic                                 seq_dfft_job_valid,
    input  logic                                 dfft_seq_job_ready,
    output prs_job_t                             seq_dfft_job,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 angle_seq_abort_req,
    input  prs_tag_t                             angle_seq_abort_tag,
    input  logic                                 post_seq_close_valid,
    input  prs_close_t                           post_seq_close,
    input  logic                                 post_seq_ask_valid,
    input  logic          [         FRAME_W-1:0] post_seq_ask_frame,
    output prs_abort_t                           seq_post_answer,
    input  prs_inflight_t [INFLIGHT_ENTRIES-1:0] axi_seq_inflight,
    input  logic                                 axi_seq_err_valid,
    input  prs_tag_t                             axi_seq_err_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prs_ecc_evt_t  [        ECC_SRCS-1:0] all_seq_ecc_evt,
    output prs_abort_t                           seq_all_abort,
    output prs_half_t     [      NUM_HALVES-1:0] seq_all_half,

    // requests offered to prs_axi
    input logic [OFFERS-1:0]              req_offer_valid,
    input logic [OFFERS-1:0][FRAME_W-1:0] req_offer_frame,

    // error reports and status
    output logic                                   drop_valid,
    output prs_reason_e                            drop_reason,
    output logic        [FRAME_W-1:0]              drop_frame,
    output logic                                   timeout_valid,
    output logic        [FRAME_W-1:0]              timeout_frame,
    output logic        [        1:0]              watchdog_valid,
    output logic        [        1:0][FRAME_W-1:0] watchdog_frame,
    input  logic                                   errq_busy,
    output logic                                   table_busy
);

  localparam int unsigned TABLE_DEPTH = 16;
  localparam int unsigned PTR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned HALVES = NUM_HALVES;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned WATCHDOG_W = 32;
  localparam int unsigned REQ_TIMEOUT = 0;
  localparam int unsigned REQ_AXI = 1;
  localparam int unsigned REQ_ANGLE = 2;
  localparam int unsigned REQ_ING = 3;
  localparam int unsigned REQ_CUBE = 4;
  localparam int unsigned REQ_ECC = 5;
  localparam int unsigned REQS = REQ_ECC + ECC_SRCS;
  // A unit may offer a burst of a lost frame for four cycles after the half state shows it, and the
  // offers reach the frame logic one cycle later, so the half of an aborted frame is released or
  // written by a new owner only once the abort has been shown for five cycles.
  localparam int unsigned UNIT_STOP = 4;
  localparam int unsigned RELEASE_AGE = UNIT_STOP + 1;
  localparam int unsigned AGE_W = $clog2(RELEASE_AGE + 1);

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [SLOT_W-1:0]  slot;
    logic               half;
    logic               accepted;
    logic               aborted;
    prs_reason_e        reason;
    logic               cap_done;
    logic [EXP_W-1:0]   max_exp;
    prs_cap_stats_t     stats;
    logic [FRAME_W-1:0] repeats;
  } entry_t;

  // frame table, in frame order from start to job
  entry_t         [TABLE_DEPTH-1:0]                 entry_q;
  logic           [TABLE_DEPTH-1:0]                 entry_valid_q;
  logic           [      PTR_W-1:0]                 head_q;
  logic           [      PTR_W-1:0]                 tail_q;
  logic           [        PTR_W:0]                 used_q;
  logic           [    FRAME_W-1:0]                 last_frame_q;

  // cube halves
  logic           [     HALVES-1:0]                 half_valid_q;
  logic           [     HALVES-1:0][   FRAME_W-1:0] half_frame_q;
  logic           [     HALVES-1:0]                 half_aborted_q;
  prs_reason_e    [     HALVES-1:0]                 half_reason_q;
  logic           [     HALVES-1:0]                 half_cap_done_q;
  logic           [     HALVES-1:0]                 half_closed_q;
  logic           [     HALVES-1:0]                 half_bcast_q;
  logic           [     HALVES-1:0][     AGE_W-1:0] half_age_q;
  logic           [     HALVES-1:0]                 wd_fired_q;
  logic           [     HALVES-1:0][WATCHDOG_W-1:0] wd_limit_q;
  logic           [     HALVES-1:0][WATCHDOG_W-1:0] wd_count_q;
  logic                                             hold_valid_q;
  logic                                             hold_half_q;
  logic           [    FRAME_W-1:0]                 hold_frame_q;
  logic                                             hold_cap_done_q;
  logic           [      AGE_W-1:0]                 hold_age_q;

  // chirp timer of the open frame
  logic                                             open_valid_q;
  logic           [    FRAME_W-1:0]                 open_frame_q;
  logic                                             open_half_q;
  logic           [    TIMER_W-1:0]                 open_limit_q;
  logic           [    TIMER_W-1:0]                 open_count_q;

  logic                                             start_pend_q;
  logic           [    FRAME_W-1:0]                 start_pend_frame_q;
  logic           [    FRAME_W-1:0]                 next_frame_q;
  logic                                             done_q;
  prs_start_rsp_t                                   rsp_q;
  logic                                             job_valid_q;
  prs_job_t                                         job_q;
  prs_abort_t                                       abort_q;
  logic                                             drop_valid_q;
  prs_reason_e                                      drop_reason_q;
  logic           [    FRAME_W-1:0]                 drop_frame_q;
  logic                                             timeout_valid_q;
  logic           [    FRAME_W-1:0]                 timeout_frame_q;
  logic           [     HALVES-1:0]                 wd_valid_q;
  logic           [     HALVES-1:0][   FRAME_W-1:0] wd_frame_q;

  logic                                             table_full;
  logic                                             start_in;
  logic           [    FRAME_W-1:0]                 start_frame_in;
  logic                                             take;
  logic                                             slot_ok;
  logic           [     SLOT_W-1:0]                 use_slot;
  logic                                             half_ok;
  logic                                             half_sel;
  logic                                             hand_over;
  logic                                             accept;
  prs_reason_e                                      start_reason;
  logic                                             merge;
  logic           [      PTR_W-1:0]                 last_idx;
  entry_t                                           head;
  logic                                             head_ready;
  logic                                             job_load;
  logic                                             head_repeat;
  logic           [     HALVES-1:0]                 alloc;
  logic           [     HALVES-1:0]                 close_hit;
  logic           [     HALVES-1:0]                 done_hit;
  logic           [     HALVES-1:0]                 release_half;
  logic           [     HALVES-1:0]                 half_busy;
  logic                                             hold_busy;
  logic                                             hold_offered;
  logic           [     HALVES-1:0]                 half_stopped;
  logic                                             hold_release;
  logic           [     HALVES-1:0]                 wd_run;
  logic           [     HALVES-1:0]                 wd_fire;
  logic           [     HALVES-1:0]                 abort_set;
  prs_reason_e    [     HALVES-1:0]                 abort_reason;
  logic           [     HALVES-1:0]                 done_abort;
  logic           [     HALVES-1:0]                 ask_hit;
  logic           [     HALVES-1:0]                 ask_owner;
  logic           [     HALVES-1:0]                 grant;
  logic           [     HALVES-1:0]                 refuse;
  logic           [     HALVES-1:0]                 busy_q;
  logic           [     HALVES-1:0]                 half_offered;
  prs_abort_t                                       answer_q;
  logic           [       REQS-1:0]                 req_valid;
  logic           [       REQS-1:0][   FRAME_W-1:0] req_frame;
  prs_reason_e    [       REQS-1:0]                 req_reason;
  logic                                             timer_fire;
  logic                                             start_block;
  logic                                             open_evt;

  function automatic logic frame_in_flight(input prs_inflight_t [INFLIGHT_ENTRIES-1:0] table_in,
                                           input logic [FRAME_W-1:0] frame);
    logic busy;
    busy = 1'b0;
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      if (table_in[entry].valid && table_in[entry].frame == frame && table_in[entry].count != '0) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  function automatic logic frame_offered(input logic [OFFERS-1:0] valid_in,
                                         input logic [OFFERS-1:0][FRAME_W-1:0] frame_in,
                                         input logic [FRAME_W-1:0] frame);
    logic offered;
    offered = 1'b0;
    for (int source = 0; source < OFFERS; source++) begin
      if (valid_in[source] && frame_in[source] == frame) begin
        offered = 1'b1;
      end
    end
    return offered;
  endfunction

  // frame start decision
  assign table_full     = used_q == (PTR_W + 1)'(TABLE_DEPTH);
  assign start_in       = ing_seq_start_req | start_pend_q;
  assign start_frame_in = start_pend_q ? start_pend_frame_q : ing_seq_start_frame;
  // a start waits while an abort is being recorded, so it can take the aborted frame's half, and
  // while error reports queue up, so the reports of a frame always find room
  assign start_block    = table_full | (|abort_set) | (|half_bcast_q) | errq_busy;
  assign start_fire     = start_in & ~start_block;

  assign take           = armed_valid & (~armed_at_frame | (armed_frame == start_frame_in));
  assign slot_ok        = take | running_valid;
  assign use_slot       = take ? armed_slot : running_valid ? running_slot : '0;

  always_comb begin
    half_ok   = 1'b1;
    half_sel  = 1'b0;
    hand_over = 1'b0;
    if (!half_valid_q[0]) begin
      half_sel = 1'b0;
    end else if (!half_valid_q[1]) begin
      half_sel = 1'b1;
    end else if (!hold_valid_q && half_aborted_q[0] && !half_bcast_q[0]) begin
      half_sel  = 1'b0;
      hand_over = 1'b1;
    end else if (!hold_valid_q && half_aborted_q[1] && !half_bcast_q[1]) begin
      half_sel  = 1'b1;
      hand_over = 1'b1;
    end else begin
      half_ok = 1'b0;
    end
  end

  assign accept       = slot_ok & half_ok;
  assign start_reason = !slot_ok ? RSN_NO_SLOT : !half_ok ? RSN_NO_HALF : RSN_NONE;
  assign start_take   = start_fire & take;
  assign start_frame  = start_frame_in;
  assign start_slot   = use_slot;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_pend_q       <= 1'b0;
      start_pend_frame_q <= '0;
    end else if (ing_seq_start_req && start_block) begin
      start_pend_q       <= 1'b1;
      start_pend_frame_q <= ing_seq_start_frame;
    end else if (start_fire) begin
      start_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      done_q <= 1'b0;
      rsp_q  <= '0;
    end else begin
      done_q <= start_fire;
      if (start_fire) begin
        rsp_q.accept <= accept;
        rsp_q.slot   <= use_slot;
        rsp_q.half   <= half_sel;
        rsp_q.reason <= start_reason;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      next_frame_q <= '0;
      last_frame_q <= '0;
    end else if (start_fire) begin
      next_frame_q <= start_frame_in + 1'b1;
      last_frame_q <= start_frame_in;
    end
  end

  // frame table; runs of drops with one slot and reason share an entry
  assign last_idx = tail_q - 1'b1;
  assign merge      = start_fire & ~accept & (used_q >= (PTR_W + 1)'(2)) & entry_valid_q[last_idx]
                    & ~entry_q[last_idx].accepted & (entry_q[last_idx].slot == use_slot)
                    & (entry_q[last_idx].reason == start_reason)
                    & (start_frame_in == last_frame_q + 1'b1);
  assign head = entry_q[head_q];
  assign head_ready = entry_valid_q[head_q] & (~head.accepted | head.aborted | head.cap_done);
  assign job_load = head_ready & (~job_valid_q | dfft_seq_job_ready);
  assign head_repeat = ~head.accepted & (head.repeats != '0);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
    end else begin
      if (start_fire && !merge) begin
        tail_q <= tail_q + 1'b1;
      end
      if (job_load && !head_repeat) begin
        head_q <= head_q + 1'b1;
      end
      if ((start_fire && !merge) && !(job_load && !head_repeat)) begin
        used_q <= used_q + 1'b1;
      end else if (!(start_fire && !merge) && (job_load && !head_repeat)) begin
        used_q <= used_q - 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      entry_valid_q <= '0;
      entry_q       <= '0;
    end else begin
      for (int index = 0; index < TABLE_DEPTH; index++) begin
        if (start_fire && !merge && tail_q == PTR_W'(index)) begin
          entry_valid_q[index]    <= 1'b1;
          entry_q[index]          <= '0;
          entry_q[index].frame    <= start_frame_in;
          entry_q[index].slot     <= use_slot;
          entry_q[index].half     <= half_sel & accept;
          entry_q[index].accepted <= accept;
          entry_q[index].reason   <= start_reason;
        end else if (entry_valid_q[index]) begin
          if (merge && last_idx == PTR_W'(index)) begin
            entry_q[index].repeats <= entry_q[index].repeats + 1'b1;
          end
          if (job_load && head_q == PTR_W'(index)) begin
            if (head_repeat) begin
              entry_q[index].frame   <= entry_q[index].frame + 1'b1;
              entry_q[index].repeats <= entry_q[index].repeats - 1'b1;
            end else begin
              entry_valid_q[index] <= 1'b0;
            end
          end
          if (entry_q[index].accepted) begin
            if (dfe_seq_stats_valid && dfe_seq_stats_tag.frame == entry_q[index].frame) begin
              entry_q[index].stats <= dfe_seq_stats;
            end
            if (cube_seq_done_valid && cube_seq_done.tag.frame == entry_q[index].frame) begin
              entry_q[index].cap_done <= 1'b1;
              entry_q[index].max_exp  <= cube_seq_done.max_exp;
            end
            if (!entry_q[index].aborted) begin
              for (int half = HALVES - 1; half >= 0; half--) begin
                if (half_valid_q[half] && half_frame_q[half] == entry_q[index].frame
                    && (abort_set[half] || done_abort[half])) begin
                  entry_q[index].aborted <= 1'b1;
                  entry_q[index].reason  <= abort_reason[half];
                end
              end
            end
          end
        end
      end
    end
  end

  // job to the doppler stage
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_valid_q <= 1'b0;
      job_q       <= '0;
    end else if (job_load) begin
      job_valid_q     <= 1'b1;
      job_q.tag.slot  <= head.slot;
      job_q.tag.frame <= head.frame;
      job_q.half      <= head.half;
      job_q.status    <= !head.accepted ? FST_DROPPED : head.aborted ? FST_ABORTED : FST_GOOD;
      job_q.reason    <= head.reason;
      job_q.max_exp   <= head.max_exp;
      job_q.stats     <= head.stats;
    end else if (dfft_seq_job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  // abort requests by frame
  always_comb begin
    req_valid               = '0;
    req_frame               = '0;
    req_reason              = {REQS{RSN_NONE}};
    req_valid[REQ_TIMEOUT]  = timer_fire;
    req_frame[REQ_TIMEOUT]  = open_frame_q;
    req_reason[REQ_TIMEOUT] = RSN_CHIRP_TIMEOUT;
    req_valid[REQ_AXI]      = axi_seq_err_valid;
    req_frame[REQ_AXI]      = axi_seq_err_tag.frame;
    req_reason[REQ_AXI]     = RSN_AXI_RESP;
    req_valid[REQ_ING]      = ing_seq_evt_valid & ing_seq_evt.frame_end & ing_seq_evt.aborted;
    req_frame[REQ_ING]      = ing_seq_evt.frame;
    req_reason[REQ_ING]     = ing_seq_evt.reason;
    req_valid[REQ_ANGLE]    = angle_seq_abort_req;
    req_frame[REQ_ANGLE]    = angle_seq_abort_tag.frame;
    req_reason[REQ_ANGLE]   = RSN_STEER_CRC;
    req_valid[REQ_CUBE]     = cube_seq_abort_req;
    req_frame[REQ_CUBE]     = cube_seq_abort_tag.frame;
    req_reason[REQ_CUBE]    = RSN_CAPTURE_OVR;
    for (int source = 0; source < ECC_SRCS; source++) begin
      req_valid[REQ_ECC+source]  = all_seq_ecc_evt[source].uncorr & all_seq_ecc_evt[source].tag_valid;
      req_frame[REQ_ECC+source] = all_seq_ecc_evt[source].tag.frame;
      req_reason[REQ_ECC+source] = (all_seq_ecc_evt[source].ram inside {RAM_RWIN, RAM_DWIN, RAM_CAL,
                                                                        RAM_IQ})
                                 ? RSN_ECC_TABLE : RSN_ECC_DATA;
    end
  end

  // cube halves
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      alloc[half] = start_fire & accept & (half_sel == 1'(half));
      close_hit[half] = post_seq_close_valid & half_valid_q[half]
                      & (post_seq_close.tag.frame == half_frame_q[half]);
      done_hit[half]  = cube_seq_done_valid & half_valid_q[half]
                      & (cube_seq_done.tag.frame == half_frame_q[half]);
      half_busy[half] = frame_in_flight(axi_seq_inflight, half_frame_q[half]);
      half_offered[half] = frame_offered(req_offer_valid, req_offer_frame, half_frame_q[half]);
      half_stopped[half] = ~half_aborted_q[half] | (half_age_q[half] == AGE_W'(RELEASE_AGE));
      release_half[half] = half_valid_q[half] & ~half_bcast_q[half] & ~half_busy[half] & ~half_offered[half]
                         & half_stopped[half]
                         & (half_closed_q[half] | (half_aborted_q[half] & half_cap_done_q[half]));
      wd_run[half]    = half_valid_q[half] & half_cap_done_q[half] & ~half_closed_q[half]
                      & ~half_aborted_q[half] & ~wd_fired_q[half] & (wd_limit_q[half] != '0);
      wd_fire[half] = wd_run[half] & (wd_count_q[half] > wd_limit_q[half]);

      abort_set[half] = 1'b0;
      abort_reason[half] = RSN_NONE;
      for (int source = REQS - 1; source >= 0; source--) begin
        if (req_valid[source] && req_frame[source] == half_frame_q[half]) begin
          abort_set[half]    = 1'b1;
          abort_reason[half] = req_reason[source];
        end
      end
      if (wd_fire[half]) begin
        abort_set[half]    = 1'b1;
        abort_reason[half] = RSN_WATCHDOG;
      end
      // a frame that prs_post has closed keeps its status; only its last bursts are awaited
      abort_set[half] = abort_set[half] & half_valid_q[half] & ~half_aborted_q[half]
                      & ~half_closed_q[half] & ~close_hit[half];
      done_abort[half] = done_hit[half] & (cube_seq_done.status == FST_ABORTED) & ~half_aborted_q[half]
                       & ~abort_set[half];
      if (done_abort[half]) begin
        abort_reason[half] = cube_seq_done.reason;
      end

      // A close is granted only when the frame has had no burst in flight for two cycles, because
      // an error response reaches the abort requests one cycle after its burst leaves the count.
      // A request of the frame offered to prs_axi and not yet taken holds it too. Offers come one
      // cycle late like the ask, so an offer in the cycle of the ask is seen.
      ask_owner[half] = post_seq_ask_valid & half_valid_q[half] & (half_frame_q[half] == post_seq_ask_frame);
      ask_hit[half] = ask_owner[half] & ~half_closed_q[half];
      refuse[half] = ask_hit[half] & (half_aborted_q[half] | abort_set[half]);
      grant[half] = ask_hit[half] & ~half_aborted_q[half] & ~abort_set[half] & ~half_busy[half] & ~busy_q[half]
                  & ~half_offered[half];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      half_valid_q    <= '0;
      half_frame_q    <= '0;
      half_aborted_q  <= '0;
      half_reason_q   <= {HALVES{RSN_NONE}};
      half_cap_done_q <= '0;
      half_closed_q   <= '0;
      half_bcast_q    <= '0;
      half_age_q      <= '0;
      wd_fired_q      <= '0;
      wd_limit_q      <= '0;
      wd_count_q      <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if (alloc[half]) begin
          half_valid_q[half]    <= 1'b1;
          half_frame_q[half]    <= start_frame_in;
          half_aborted_q[half]  <= 1'b0;
          half_reason_q[half]   <= RSN_NONE;
          half_cap_done_q[half] <= 1'b0;
          half_closed_q[half]   <= 1'b0;
          half_bcast_q[half]    <= 1'b0;
          half_age_q[half]      <= '0;
          wd_fired_q[half]      <= 1'b0;
          wd_limit_q[half]      <= prof[use_slot].frame_watchdog;
          wd_count_q[half]      <= '0;
        end else begin
          if (release_half[half]) begin
            half_valid_q[half] <= 1'b0;
          end
          if (done_hit[half]) begin
            half_cap_done_q[half] <= 1'b1;
          end
          if (close_hit[half] || grant[half]) begin
            half_closed_q[half] <= 1'b1;
          end
          if (abort_set[half] || done_abort[half]) begin
            half_aborted_q[half] <= 1'b1;
            half_reason_q[half]  <= abort_reason[half];
          end
          if (abort_set[half]) begin
            half_bcast_q[half] <= 1'b1;
          end else if (half == 0 || !half_bcast_q[0]) begin
            half_bcast_q[half] <= 1'b0;
          end
          if (half_aborted_q[half] && !half_stopped[half]) begin
            half_age_q[half] <= half_age_q[half] + 1'b1;
          end
          if (wd_fire[half]) begin
            wd_fired_q[half] <= 1'b1;
          end
          if (wd_run[half]) begin
            wd_count_q[half] <= wd_count_q[half] + 1'b1;
          end
        end
      end
    end
  end

  // answer to a close request; a frame that owns no half is granted at once
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      busy_q   <= '0;
      answer_q <= '0;
    end else begin
      busy_q <= half_busy;
      answer_q.valid <= (|grant) | (|refuse) | (post_seq_ask_valid & ~(|ask_owner));
      answer_q.frame <= post_seq_ask_frame;
      answer_q.reason <= RSN_NONE;
      for (int half = 0; half < HALVES; half++) begin
        if (refuse[half]) begin
          answer_q.reason <= half_aborted_q[half] ? half_reason_q[half] : abort_reason[half];
        end
      end
    end
  end

  assign seq_post_answer = answer_q;

  // a new frame may take the half of an aborted frame; cube writes wait for its bursts
  assign hold_busy = frame_in_flight(axi_seq_inflight, hold_frame_q);
  assign hold_offered = frame_offered(req_offer_valid, req_offer_frame, hold_frame_q);
  assign hold_release = hold_valid_q & hold_cap_done_q & ~hold_busy & ~hold_offered
                      & (hold_age_q == AGE_W'(RELEASE_AGE));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hold_valid_q    <= 1'b0;
      hold_half_q     <= 1'b0;
      hold_frame_q    <= '0;
      hold_cap_done_q <= 1'b0;
      hold_age_q      <= '0;
    end else if (start_fire && accept && hand_over) begin
      hold_valid_q <= 1'b1;
      hold_half_q <= half_sel;
      hold_frame_q <= half_frame_q[half_sel];
      hold_cap_done_q <= half_cap_done_q[half_sel] | done_hit[half_sel];
      hold_age_q <= half_stopped[half_sel] ? half_age_q[half_sel] : half_age_q[half_sel] + 1'b1;
    end else begin
      if (hold_release) begin
        hold_valid_q <= 1'b0;
      end
      if (hold_valid_q && hold_age_q != AGE_W'(RELEASE_AGE)) begin
        hold_age_q <= hold_age_q + 1'b1;
      end
      if (cube_seq_done_valid && cube_seq_done.tag.frame == hold_frame_q) begin
        hold_cap_done_q <= 1'b1;
      end
    end
  end

  // abort broadcast, one per cycle
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      abort_q <= '0;
    end else if (half_bcast_q[0]) begin
      abort_q <= '{valid: 1'b1, frame: half_frame_q[0], reason: half_reason_q[0]};
    end else if (half_bcast_q[1]) begin
      abort_q <= '{valid: 1'b1, frame: half_frame_q[1], reason: half_reason_q[1]};
    end else begin
      abort_q.valid <= 1'b0;
    end
  end

  // chirp timer
  assign open_evt   = ing_seq_evt_valid & (ing_seq_evt.frame == open_frame_q);
  assign timer_fire = open_valid_q & (open_limit_q != '0) & (open_count_q > open_limit_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_valid_q <= 1'b0;
      open_frame_q <= '0;
      open_half_q  <= 1'b0;
      open_limit_q <= '0;
      open_count_q <= '0;
    end else if (start_fire) begin
      open_valid_q <= accept;
      open_frame_q <= start_frame_in;
      open_half_q  <= half_sel;
      open_limit_q <= prof[use_slot].chirp_timeout;
      open_count_q <= '0;
    end else if (open_valid_q) begin
      if (timer_fire || (open_evt && ing_seq_evt.frame_end)
          || (half_aborted_q[open_half_q] && half_frame_q[open_half_q] == open_frame_q)) begin
        open_valid_q <= 1'b0;
      end else if (open_evt && (ing_seq_evt.chirp_start || ing_seq_evt.chirp_end)) begin
        open_count_q <= '0;
      end else if (open_count_q != '1) begin
        open_count_q <= open_count_q + 1'b1;
      end
    end
  end

  // error reports
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drop_valid_q    <= 1'b0;
      drop_reason_q   <= RSN_NONE;
      drop_frame_q    <= '0;
      timeout_valid_q <= 1'b0;
      timeout_frame_q <= '0;
      wd_valid_q      <= '0;
      wd_frame_q      <= '0;
    end else begin
      drop_valid_q    <= start_fire & ~accept;
      timeout_valid_q <= timer_fire;
      wd_valid_q      <= wd_fire;
      if (start_fire) begin
        drop_reason_q <= start_reason;
        drop_frame_q  <= start_frame_in;
      end
      if (timer_fire) begin
        timeout_frame_q <= open_frame_q;
      end
      for (int half = 0; half < HALVES; half++) begin
        if (wd_fire[half]) begin
          wd_frame_q[half] <= half_frame_q[half];
        end
      end
    end
  end

  assign seq_ing_start_done = done_q;
  assign seq_ing_start_rsp = rsp_q;
  assign next_frame = next_frame_q;
  // only writes into the handed-over half wait
  assign seq_cube_hold = hold_valid_q ? (2'b01 << hold_half_q) : 2'b00;
  assign seq_axi_capture = (|(half_valid_q & ~half_cap_done_q)) | (hold_valid_q & ~hold_cap_done_q);
  assign seq_dfft_job_valid = job_valid_q;
  assign seq_dfft_job = job_q;
  assign seq_all_abort = abort_q;

  // half state straight from the table flops
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      seq_all_half[half] = '{
          owned: half_valid_q[half],
          frame: half_frame_q[half],
          aborted: half_aborted_q[half],
          reason: half_reason_q[half]
      };
    end
  end

  assign drop_valid = drop_valid_q;
  assign drop_reason = drop_reason_q;
  assign drop_frame = drop_frame_q;
  assign timeout_valid = timeout_valid_q;
  assign timeout_frame = timeout_frame_q;
  assign watchdog_valid = wd_valid_q;
  assign watchdog_frame = wd_frame_q;
  assign table_busy = (used_q != '0) | job_valid_q;

endmodule
