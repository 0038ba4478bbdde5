module prs_dfe
  import prs_pkg::*;
  import prs_dfe_pkg::*;
(
    input  logic                           core_clk,
    input  logic                           core_rst_n,
    input  logic                           ing_dfe_valid,
    // segments start after markers and chirp ends, chirp_first is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  prs_cap_t                       ing_dfe_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prs_prof_t      [NUM_SLOTS-1:0] seq_dfe_prof,
    input  logic                           seq_dfe_cfg_valid,
    input  prs_cfg_wr_t                    seq_dfe_cfg,
    output logic                           dfe_rfft_valid,
    output prs_cap_t                       dfe_rfft_data,
    output logic                           dfe_seq_stats_valid,
    output prs_tag_t                       dfe_seq_stats_tag,
    output prs_cap_stats_t                 dfe_seq_stats,
    input  prs_ecc_inj_t                   regs_dfe_ecc_inj,
    output logic                           dfe_regs_ecc_inj_done,
    output prs_ecc_evt_t                   dfe_regs_ecc_evt
);

  localparam int SEG_W = 5;
  localparam int COUNT_W = 3;

  // one ring entry per input transfer, samples are kept in the lanes
  typedef struct packed {
    logic             data;
    prs_kind_e        kind;
    prs_tag_t         tag;
    prs_fstat_e       status;
    prs_reason_e      reason;
    logic             half;
    logic [1:0]       chan;
    logic             first;
    logic             last;
    logic [SEG_W-1:0] seg;
  } entry_t;

  typedef struct packed {
    logic [COUNT_W-1:0] sat;
    logic [COUNT_W-1:0] blanked;
  } count_t;

  // input side
  entry_t        [    LOOK_DEPTH-1:0] ring_q;
  entry_t                             in_entry;
  logic                               in_data;
  logic                               in_closing;
  logic                               seg_open_q;
  logic          [         SEG_W-1:0] seg_q;
  logic          [      SAMPLE_W-1:0] thresh_q;
  logic          [    LOOK_PTR_W-1:0] in_ptr_q;

  // emission
  logic          [    LOOK_PTR_W-1:0] emit_ptr_q;
  logic          [    LOOK_PTR_W-1:0] occupancy;
  logic          [    LOOK_PTR_W-1:0] closed_q;
  logic                               emit;
  entry_t                             head;
  logic          [       LOOKAHEAD:1] ahead;
  logic          [       LOOKAHEAD:1] ahead_q;
  logic          [               1:0] instant_q;
  logic                               early_q;
  logic          [               1:0] head_instant;
  logic                               head_early;
  prs_dec_e                           dec_q;
  logic          [               3:0] dc_shift_q;
  logic          [               3:0] blank_len_q;
  logic          [        SLOT_W-1:0] slot_q;
  dfe_step_t                          emit_step;
  dfe_marker_t                        emit_marker;

  // pipeline
  dfe_step_t     [         ST_LAST:1] step_q;
  dfe_marker_t   [         ST_LAST:1] marker_q;
  count_t        [ST_LAST:ST_DC_READ] count_q;
  logic          [     NUM_LANES-1:0] lane_sat;
  logic          [     NUM_LANES-1:0] lane_blanked;
  prs_cplx_t     [     NUM_LANES-1:0] lane_out;

  // output
  logic                               produce;
  logic                               out_first;
  prs_tag_t                           out_tag_q;
  logic                               out_half_q;
  logic          [       STATS_W-1:0] sat_total_q;
  logic          [       STATS_W-1:0] blank_total_q;
  logic          [       STATS_W-1:0] sat_total;
  logic          [       STATS_W-1:0] blank_total;
  prs_cap_t                           out_data;

  // i/q table and ecc
  logic                               cfg_iq;
  logic          [     NUM_LANES-1:0] lane_inj_done;
  logic          [     NUM_LANES-1:0] lane_corr;
  logic          [     NUM_LANES-1:0] lane_uncorr;
  logic          [               3:0] lane_ecc_addr [NUM_LANES];
  prs_tag_t                           ecc_tag_q;
  prs_ecc_info_t [     NUM_LANES-1:0] lane_info;
  prs_ecc_info_t                      evt_info;

  function automatic logic [STATS_W-1:0] add_sat(logic [STATS_W-1:0] total,
                                                 logic [COUNT_W-1:0] count);
    logic [STATS_W:0] sum;
    sum = (STATS_W + 1)'(total) + (STATS_W + 1)'(count);
    return sum[STATS_W] ? '1 : sum[STATS_W-1:0];
  endfunction

  // input: every transfer takes a ring entry, markers and chirp ends close a segment
  assign in_data = ing_dfe_data.kind == KIND_DATA;
  assign in_closing = ~in_data | ing_dfe_data.chirp_last;

  always_comb begin
    in_entry = '{
        data: in_data,
        kind: ing_dfe_data.kind,
        tag: ing_dfe_data.tag,
        status: ing_dfe_data.status,
        reason: ing_dfe_data.reason,
        half: ing_dfe_data.half,
        chan: ing_dfe_data.chan,
        first: in_data & ~seg_open_q,
        last: in_data & ing_dfe_data.chirp_last,
        seg: seg_q
    };
  end

  always_ff @(posedge core_clk) begin
    if (ing_dfe_valid) begin
      ring_q[in_ptr_q[LOOK_IDX_W-1:0]] <= in_entry;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_ptr_q   <= '0;
      seg_open_q <= 1'b0;
      seg_q      <= '0;
    end else if (ing_dfe_valid) begin
      in_ptr_q   <= in_ptr_q + LOOK_PTR_W'(1);
      seg_open_q <= ~in_closing;
      seg_q      <= seg_q + SEG_W'(in_closing);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      thresh_q <= '0;
    end else if (ing_dfe_valid && ing_dfe_data.kind == KIND_SOF) begin
      thresh_q <= seq_dfe_prof[ing_dfe_data.tag.slot].blank_thresh;
    end
  end

  // emission: a sample leaves once seven later instants of its segment are in,
  // or once its segment is closed, so a chirp end drains without more input
  assign occupancy = in_ptr_q - emit_ptr_q;
  assign emit = (closed_q != '0) | (occupancy > LOOK_PTR_W'(LOOKAHEAD_ITEMS));
  assign head = ring_q[emit_ptr_q[LOOK_IDX_W-1:0]];

  always_comb begin
    for (int k = 1; k <= LOOKAHEAD; k++) begin
      logic [LOOK_IDX_W-1:0] later;
      later = emit_ptr_q[LOOK_IDX_W-1:0] + LOOK_IDX_W'(NUM_LANES * k);
      ahead[k] = (occupancy > LOOK_PTR_W'(NUM_LANES * k)) & ring_q[later].data
               & (ring_q[later].seg == head.seg);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      emit_ptr_q <= '0;
    end else if (emit) begin
      emit_ptr_q <= emit_ptr_q + LOOK_PTR_W'(1);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      closed_q <= '0;
    end else if ((ing_dfe_valid && in_closing) || (emit && closed_q != '0)) begin
      if (ing_dfe_valid && in_closing) begin
        closed_q <= occupancy + LOOK_PTR_W'(1) - LOOK_PTR_W'(emit);
      end else begin
        closed_q <= closed_q - LOOK_PTR_W'(1);
      end
    end
  end

  assign head_instant = head.first ? 2'd0 : instant_q;
  assign head_early   = head.first | early_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      instant_q <= '0;
      early_q   <= 1'b1;
    end else if (emit && head.data) begin
      if (head.chan == 2'd3) begin
        instant_q <= head_instant + 2'd1;
        early_q   <= head_early & (head_instant != 2'd3);
      end else begin
        instant_q <= head_instant;
        early_q   <= head_early;
      end
    end
  end

  // parameters of the frame being emitted
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dec_q       <= DEC_1;
      dc_shift_q  <= '0;
      blank_len_q <= '0;
      slot_q      <= '0;
    end else if (emit && !head.data && head.kind == KIND_SOF) begin
      dec_q       <= seq_dfe_prof[head.tag.slot].dec;
      dc_shift_q  <= seq_dfe_prof[head.tag.slot].dc_shift;
      blank_len_q <= seq_dfe_prof[head.tag.slot].blank_len;
      slot_q      <= head.tag.slot;
    end
  end

  always_comb begin
    emit_step = '{
        valid: emit & head.data,
        sof: emit & ~head.data & (head.kind == KIND_SOF),
        chan: head.chan,
        first: head_early && head_instant == 2'd0,
        instant: head_instant,
        early: head_early,
        last: head.last,
        dec: dec_q,
        dc_shift: dc_shift_q,
        blank_len: blank_len_q,
        slot: slot_q
    };
    emit_marker = '{
        valid: emit & ~head.data,
        kind: head.kind,
        tag: head.tag,
        status: head.status,
        reason: head.reason,
        half: head.half
    };
  end

  // control pipeline, the same length in every mode
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      step_q   <= '0;
      marker_q <= '0;
      ahead_q  <= '0;
    end else begin
      step_q[1]   <= emit_step;
      marker_q[1] <= emit_marker;
      ahead_q     <= ahead;
      for (int stage = 2; stage <= ST_LAST; stage++) begin
        step_q[stage]   <= step_q[stage-1];
        marker_q[stage] <= marker_q[stage-1];
      end
      // the half-band keeps only odd instants
      if (step_q[ST_HP_IN-1].dec == DEC_4 && !step_q[ST_HP_IN-1].instant[0]) begin
        step_q[ST_HP_IN].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      count_q <= '0;
    end else begin
      count_q[ST_DC_READ] <= '{
          sat: step_q[ST_SCALE].valid ? COUNT_W'($countones(lane_sat)) : '0,
          blanked: step_q[ST_SCALE].valid ? COUNT_W'($countones(lane_blanked)) : '0
      };
      for (int stage = ST_DC_READ + 1; stage <= ST_LAST; stage++) begin
        count_q[stage] <= count_q[stage-1];
      end
    end
  end

  // lanes
  assign cfg_iq = seq_dfe_cfg_valid && seq_dfe_cfg.table_id == TBL_IQ && seq_dfe_cfg.addr[8:4] == '0;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    prs_dfe_lane u_lane (
        .clk(core_clk),
        .rst_n(core_rst_n),
        .ring_we(ing_dfe_valid),
        .ring_waddr(in_ptr_q[LOOK_IDX_W-1:0]),
        .ring_hit_en(in_data),
        .ring_wdata(ing_dfe_data.smp[lane]),
        .ring_thresh(thresh_q),
        .ring_re(emit && head.data),
        .ring_raddr(emit_ptr_q[LOOK_IDX_W-1:0]),
        .step_ahead(ahead_q),
        .step(step_q),
        .cfg_we(cfg_iq && seq_dfe_cfg.addr[1:0] == 2'(lane)),
        .cfg_waddr({seq_dfe_cfg.slot, seq_dfe_cfg.addr[3:2]}),
        .cfg_wdata(seq_dfe_cfg.data),
        .inj_arm     (regs_dfe_ecc_inj.arm && regs_dfe_ecc_inj.ram == RAM_IQ &&
                      regs_dfe_ecc_inj.inst == ECC_INST_W'(lane)),
        .inj_double(regs_dfe_ecc_inj.double_bit),
        .inj_done(lane_inj_done[lane]),
        .ecc_corr(lane_corr[lane]),
        .ecc_uncorr(lane_uncorr[lane]),
        .ecc_addr(lane_ecc_addr[lane]),
        .lane_sat(lane_sat[lane]),
        .lane_blanked(lane_blanked[lane]),
        .lane_out(lane_out[lane])
    );
  end

  assign dfe_regs_ecc_inj_done = |lane_inj_done;

  // ecc report, uncorrectable first
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ecc_tag_q <= '0;
    end else if (marker_q[ST_DC_OUT].valid && marker_q[ST_DC_OUT].kind == KIND_SOF) begin
      ecc_tag_q <= marker_q[ST_DC_OUT].tag;
    end
  end

  // the address is the table address, slot in bits 10:9 and receiver 4 k + lane below
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_ecc_info
    assign lane_info[lane] = '{
            ram: RAM_IQ,
            inst: ECC_INST_W'(lane),
            addr: {5'd0, lane_ecc_addr[lane][3:2], 5'd0, lane_ecc_addr[lane][1:0], 2'(lane)},
            tag_valid: 1'b1,
            tag: ecc_tag_q
        };
  end

  prs_ecc_merge #(
      .RAMS   (NUM_LANES),
      .INFO_W ($bits(prs_ecc_info_t)),
      .COUNT_W(ECC_COUNT_W)
  ) u_ecc_merge (
      .clk             (core_clk),
      .rst_n           (core_rst_n),
      .ram_corr        (lane_corr),
      .ram_uncorr      (lane_uncorr),
      .ram_info        (lane_info),
      .evt_corr        (dfe_regs_ecc_evt.corr),
      .evt_uncorr      (dfe_regs_ecc_evt.uncorr),
      .evt_info        (evt_info),
      .evt_corr_count  (dfe_regs_ecc_evt.corr_count),
      .evt_uncorr_count(dfe_regs_ecc_evt.uncorr_count)
  );

  assign dfe_regs_ecc_evt.ram       = evt_info.ram;
  assign dfe_regs_ecc_evt.inst      = evt_info.inst;
  assign dfe_regs_ecc_evt.addr      = evt_info.addr;
  assign dfe_regs_ecc_evt.tag_valid = evt_info.tag_valid;
  assign dfe_regs_ecc_evt.tag       = evt_info.tag;

  // output
  always_comb begin
    unique case (step_q[ST_LAST].dec)
      DEC_2: begin
        produce   = step_q[ST_LAST].instant[0];
        out_first = step_q[ST_LAST].early && step_q[ST_LAST].instant == 2'd1;
      end
      DEC_4: begin
        produce   = step_q[ST_LAST].instant == 2'd3;
        out_first = step_q[ST_LAST].early && step_q[ST_LAST].instant == 2'd3;
      end
      default: begin
        produce   = 1'b1;
        out_first = step_q[ST_LAST].first;
      end
    endcase
  end

  always_comb begin
    out_data = '0;
    out_data.tag = out_tag_q;
    out_data.half = out_half_q;
    out_data.status = FST_GOOD;
    out_data.reason = RSN_NONE;
    if (marker_q[ST_LAST].valid) begin
      out_data.kind = marker_q[ST_LAST].kind;
      out_data.tag = marker_q[ST_LAST].tag;
      out_data.half = marker_q[ST_LAST].half;
      out_data.status = marker_q[ST_LAST].status;
      out_data.reason = marker_q[ST_LAST].reason;
    end else begin
      out_data.kind = KIND_DATA;
      out_data.chan = step_q[ST_LAST].chan;
      out_data.chirp_first = out_first && step_q[ST_LAST].chan == 2'd0;
      out_data.chirp_last = step_q[ST_LAST].last;
      out_data.smp = lane_out;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_tag_q  <= '0;
      out_half_q <= 1'b0;
    end else if (marker_q[ST_LAST].valid && marker_q[ST_LAST].kind == KIND_SOF) begin
      out_tag_q  <= marker_q[ST_LAST].tag;
      out_half_q <= marker_q[ST_LAST].half;
    end
  end

  // frame counts, summed where the markers leave so they stay in frame order
  assign sat_total   = add_sat(sat_total_q, count_q[ST_LAST].sat);
  assign blank_total = add_sat(blank_total_q, count_q[ST_LAST].blanked);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sat_total_q   <= '0;
      blank_total_q <= '0;
    end else if (marker_q[ST_LAST].valid || count_q[ST_LAST] != '0) begin
      if (marker_q[ST_LAST].valid && marker_q[ST_LAST].kind == KIND_SOF) begin
        sat_total_q   <= '0;
        blank_total_q <= '0;
      end else begin
        sat_total_q   <= sat_total;
        blank_total_q <= blank_total;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dfe_rfft_valid      <= 1'b0;
      dfe_seq_stats_valid <= 1'b0;
    end else begin
      dfe_rfft_valid      <= marker_q[ST_LAST].valid | (step_q[ST_LAST].valid & produce);
      dfe_seq_stats_valid <= marker_q[ST_LAST].valid & (marker_q[ST_LAST].kind == KIND_EOF);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dfe_rfft_data <= '0;
    end else if (marker_q[ST_LAST].valid || (step_q[ST_LAST].valid && produce)) begin
      dfe_rfft_data <= out_data;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dfe_seq_stats_tag <= '0;
      dfe_seq_stats     <= '0;
    end else if (marker_q[ST_LAST].valid && marker_q[ST_LAST].kind == KIND_EOF) begin
      dfe_seq_stats_tag <= marker_q[ST_LAST].tag;
      dfe_seq_stats     <= '{sat_count: sat_total, blank_count: blank_total};
    end
  end

endmodule
