module prs_cube_wr
  import prs_pkg::*;
(
    input  logic                          core_clk,
    input  logic                          core_rst_n,
    input  logic                          rfft_cube_valid,
    input  prs_rng_t                      rfft_cube_data,
    input  prs_prof_t     [NUM_SLOTS-1:0] seq_cube_prof,
    input  prs_regs_cfg_t                 regs_cube_cfg,
    input  logic          [          1:0] seq_cube_hold,
    input  prs_abort_t                    seq_cube_abort,
    output logic                          cube_axi_wr_valid,
    input  logic                          axi_cube_wr_ready,
    output prs_wr_req_t                   cube_axi_wr,
    output logic                          cube_axi_wdat_valid,
    input  logic                          axi_cube_wdat_ready,
    output prs_wr_dat_t                   cube_axi_wdat,
    input  logic                          axi_cube_wrsp_valid,
    input  prs_wr_rsp_t                   axi_cube_wrsp,
    output logic                          cube_seq_done_valid,
    output prs_cap_done_t                 cube_seq_done,
    output logic                          cube_seq_abort_req,
    output prs_tag_t                      cube_seq_abort_tag,
    output prs_err_evt_t                  cube_regs_err,
    input  prs_ecc_inj_t                  regs_cube_ecc_inj,
    output logic                          cube_regs_ecc_inj_done,
    output prs_ecc_evt_t                  cube_regs_ecc_evt
);

  localparam int BUF_DEPTH = 128;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int BURSTS = 32;
  localparam int BURST_W = $clog2(BURSTS);
  localparam int FRAMES = 4;
  localparam int FRAME_IDX_W = $clog2(FRAMES);
  localparam int TILE_BEATS = 8;
  localparam int TILE_BYTES = 256;
  localparam int CHIRPS_PER_BEAT = 32;
  localparam int BYTE_W = $clog2(AXI_STRB_W);

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic                   exponents;
    logic [BYTE_W-1:0]      last_byte;
    logic [FRAME_IDX_W-1:0] frame_idx;
  } burst_t;

  typedef struct packed {
    prs_tag_t         tag;
    logic             half;
    prs_fstat_e       status;
    prs_reason_e      reason;
    logic [EXP_W-1:0] max_exp;
    logic             closed;
    logic             reported;
    logic [7:0]       pending;
  } frame_t;

  // frame table, oldest first
  frame_t                   frames_q         [FRAMES];
  logic   [     FRAMES-1:0] frame_used_q;
  logic   [  FRAME_IDX_W:0] frame_head_q;
  logic   [  FRAME_IDX_W:0] frame_tail_q;
  logic   [FRAME_IDX_W-1:0] open_idx;
  logic                     frame_table_full;

  assign open_idx = frame_tail_q[FRAME_IDX_W-1:0] - 1'b1;
  assign frame_table_full = (frame_tail_q - frame_head_q) == (FRAME_IDX_W + 1)'(FRAMES);

  // input side: open frame
  logic                       is_sof;
  logic                       is_eof;
  logic                       is_data;
  logic                       open_q;
  logic                       discard_q;
  logic      [AXI_ADDR_W-1:0] chirp_addr_q;
  logic      [AXI_ADDR_W-1:0] tile_addr_q;
  logic      [AXI_ADDR_W-1:0] stride_q;
  logic      [AXI_ADDR_W-1:0] exp_addr_q;
  logic      [   CHIRP_W-1:0] chirp_q;
  logic      [           2:0] beat_in_tile_q;
  logic      [         127:0] low_half_q;
  logic      [AXI_DATA_W-1:0] exp_data_q;
  logic      [AXI_STRB_W-1:0] exp_strb_q;
  prs_prof_t                  sof_prof;
  logic      [AXI_ADDR_W-1:0] sof_base;
  logic                       abort_open;

  assign is_sof = rfft_cube_valid && rfft_cube_data.kind == KIND_SOF;
  assign is_eof = rfft_cube_valid && rfft_cube_data.kind == KIND_EOF;
  assign is_data = rfft_cube_valid && rfft_cube_data.kind == KIND_DATA && open_q && !discard_q;
  assign sof_prof = seq_cube_prof[rfft_cube_data.tag.slot];
  assign sof_base = rfft_cube_data.half ? regs_cube_cfg.cube_base1 : regs_cube_cfg.cube_base0;
  assign abort_open = seq_cube_abort.valid && open_q
      && seq_cube_abort.frame == frames_q[open_idx].tag.frame;

  // an abort can name a frame whose start marker is still in the range fft;
  // keep the latest one and drop that frame's data as soon as it arrives
  logic                      late_valid_q;
  logic        [FRAME_W-1:0] late_frame_q;
  prs_reason_e               late_reason_q;
  logic                      late_hit;

  assign late_hit = is_sof && late_valid_q && late_frame_q == rfft_cube_data.tag.frame;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      late_valid_q  <= 1'b0;
      late_frame_q  <= '0;
      late_reason_q <= RSN_NONE;
    end else if (seq_cube_abort.valid) begin
      late_valid_q  <= 1'b1;
      late_frame_q  <= seq_cube_abort.frame;
      late_reason_q <= seq_cube_abort.reason;
    end else if (late_hit || (is_sof && frame_after(rfft_cube_data.tag.frame, late_frame_q))) begin
      late_valid_q <= 1'b0;
    end
  end

  // beat and burst pushes
  logic                  beat_push;
  logic [AXI_DATA_W-1:0] beat_data;
  logic                  tile_done;
  logic                  exp_trigger;
  logic                  exp_push;
  logic                  buf_room;
  logic                  burst_room;
  logic                  overflow;
  logic                  drop;
  logic [  BUF_ADDR_W:0] buf_wr_q;
  logic [  BUF_ADDR_W:0] buf_commit_q;
  logic [  BUF_ADDR_W:0] buf_free_q;
  logic                  chirp_end;
  logic                  exp_beat_full;

  assign chirp_end = is_data && rfft_cube_data.chirp_last;
  assign exp_beat_full = chirp_end && chirp_q[4:0] == 5'd31;
  assign beat_push = is_data && rfft_cube_data.chan[0];
  assign beat_data = {rfft_cube_data.smp, low_half_q};
  assign tile_done = beat_push && beat_in_tile_q == 3'(TILE_BEATS - 1);
  assign exp_trigger   = (exp_beat_full || (is_eof && open_q && !discard_q && exp_strb_q != '0))
                         && !drop;

  // one beat of room for a tile beat, and one more when the chirp also closes an exponent beat
  logic [BURST_W:0] burst_wr_q;
  logic [BURST_W:0] burst_free_q;

  assign buf_room = (buf_wr_q - buf_free_q) <= (BUF_ADDR_W + 1)'(BUF_DEPTH - 2);
  assign burst_room = (burst_wr_q - burst_free_q) <= (BURST_W + 1)'(BURSTS - 2);
  assign drop = overflow || abort_open;
  assign overflow   = (is_data || (is_eof && open_q && !discard_q && exp_strb_q != '0))
                      && (!buf_room || !burst_room);

  always_ff @(posedge core_clk) begin
    if (is_data && !rfft_cube_data.chan[0]) begin
      low_half_q <= rfft_cube_data.smp;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q         <= 1'b0;
      discard_q      <= 1'b0;
      chirp_addr_q   <= '0;
      tile_addr_q    <= '0;
      stride_q       <= '0;
      exp_addr_q     <= '0;
      chirp_q        <= '0;
      beat_in_tile_q <= '0;
      exp_data_q     <= '0;
      exp_strb_q     <= '0;
    end else if (is_sof) begin
      open_q <= !frame_table_full;
      discard_q <= late_hit;
      chirp_addr_q <= sof_base;
      tile_addr_q <= sof_base;
      stride_q <= AXI_ADDR_W'(sof_prof.chirps) << 8;
      exp_addr_q <= sof_base + (AXI_ADDR_W'(sof_prof.chirps) << (5'(sof_prof.range_log2) + 5'd6));
      chirp_q <= '0;
      beat_in_tile_q <= '0;
      exp_data_q <= '0;
      exp_strb_q <= '0;
    end else if (is_eof) begin
      open_q <= 1'b0;
    end else begin
      if (overflow || abort_open) begin
        discard_q <= 1'b1;
      end
      if (beat_push && !drop) begin
        beat_in_tile_q <= beat_in_tile_q + 1'b1;
      end
      if (tile_done && !drop) begin
        tile_addr_q <= rfft_cube_data.chirp_last ? chirp_addr_q + AXI_ADDR_W'(TILE_BYTES)
                                                 : tile_addr_q + stride_q;
      end
      if (chirp_end && !drop) begin
        chirp_q                       <= chirp_q + 1'b1;
        chirp_addr_q                  <= chirp_addr_q + AXI_ADDR_W'(TILE_BYTES);
        exp_data_q[chirp_q[4:0]*8+:8] <= {4'd0, rfft_cube_data.exponent};
        exp_strb_q[chirp_q[4:0]]      <= 1'b1;
        if (exp_beat_full) begin
          exp_strb_q <= '0;
          exp_addr_q <= exp_addr_q + AXI_ADDR_W'(CHIRPS_PER_BEAT);
        end
      end
    end
  end

  // exponent beat as it is pushed, this chirp's byte included, chirps in bytes 0 to exp_beat_last
  logic [AXI_DATA_W-1:0] exp_beat;
  logic [    BYTE_W-1:0] exp_beat_last;

  always_comb begin
    exp_beat = exp_data_q;
    exp_beat_last = BYTE_W'(chirp_q[4:0]) - BYTE_W'(1);
    if (chirp_end) begin
      exp_beat[chirp_q[4:0]*8+:8] = {4'd0, rfft_cube_data.exponent};
      exp_beat_last = BYTE_W'(chirp_q[4:0]);
    end
  end

  // the exponent beat goes in one cycle later, when no tile beat can arrive
  logic [ AXI_DATA_W-1:0] exp_hold_data_q;
  logic [     BYTE_W-1:0] exp_hold_last_q;
  logic [ AXI_ADDR_W-1:0] exp_hold_addr_q;
  logic [FRAME_IDX_W-1:0] exp_hold_idx_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      exp_push <= 1'b0;
    end else begin
      exp_push <= exp_trigger;
    end
  end

  always_ff @(posedge core_clk) begin
    if (exp_trigger) begin
      exp_hold_data_q <= exp_beat;
      exp_hold_last_q <= exp_beat_last;
      exp_hold_addr_q <= exp_addr_q;
      exp_hold_idx_q  <= open_idx;
    end
  end

  // beat buffer, a tile becomes visible once complete, a drop or an end marker discards a partial tile
  logic                  buf_we;
  logic [BUF_ADDR_W-1:0] buf_waddr;
  logic [AXI_DATA_W-1:0] buf_wdata;

  assign buf_we    = (beat_push && !drop) || exp_push;
  assign buf_waddr = BUF_ADDR_W'(buf_wr_q);
  assign buf_wdata = exp_push ? exp_hold_data_q : beat_data;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      buf_wr_q     <= '0;
      buf_commit_q <= '0;
    end else if (drop || is_eof) begin
      // a deferred exponent beat always follows a complete tile, so it lands on the commit point
      buf_wr_q     <= buf_commit_q + (BUF_ADDR_W + 1)'(exp_push);
      buf_commit_q <= buf_commit_q + (BUF_ADDR_W + 1)'(exp_push);
    end else if (beat_push || exp_push) begin
      buf_wr_q <= buf_wr_q + 1'b1;
      if (tile_done || exp_push) begin
        buf_commit_q <= buf_wr_q + 1'b1;
      end
    end
  end

  // burst queue
  burst_t bursts_q[BURSTS];
  logic burst_skip_q[BURSTS];
  logic [BURST_W:0] burst_req_q;
  logic [BURST_W:0] burst_data_q;
  logic tile_push;

  assign tile_push = tile_done && !drop;

  always_ff @(posedge core_clk) begin
    if (tile_push) begin
      bursts_q[burst_wr_q[BURST_W-1:0]] <= '{
          addr: tile_addr_q,
          exponents: 1'b0,
          last_byte: '1,
          frame_idx: open_idx
      };
    end
    if (exp_push) begin
      bursts_q[burst_wr_q[BURST_W-1:0]] <= '{
          addr: exp_hold_addr_q,
          exponents: 1'b1,
          last_byte: exp_hold_last_q,
          frame_idx: exp_hold_idx_q
      };
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      burst_wr_q <= '0;
    end else begin
      burst_wr_q <= burst_wr_q + (BURST_W + 1)'(tile_push) + (BURST_W + 1)'(exp_push);
    end
  end

  // requests, in queue order, skipping the bursts of aborted frames
  burst_t req_head;
  logic   req_pending;
  logic   req_skip;
  logic   req_presented_q;
  logic   req_held;
  logic   req_done;

  assign req_head = bursts_q[burst_req_q[BURST_W-1:0]];
  assign req_pending = burst_req_q != burst_wr_q;
  assign req_skip    = req_pending && !req_presented_q
      && frames_q[req_head.frame_idx].status == FST_ABORTED;
  assign req_held = seq_cube_hold[frames_q[req_head.frame_idx].half];
  assign cube_axi_wr_valid = req_pending && !req_skip && (req_presented_q || !req_held);
  assign req_done = req_skip || (cube_axi_wr_valid && axi_cube_wr_ready);

  always_comb begin
    cube_axi_wr           = '0;
    cube_axi_wr.addr      = req_head.addr;
    cube_axi_wr.len       = req_head.exponents ? '0 : AXI_LEN_W'(TILE_BEATS - 1);
    cube_axi_wr.tag       = frames_q[req_head.frame_idx].tag;
    cube_axi_wr.last_byte = req_head.last_byte;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      req_presented_q <= 1'b0;
      burst_req_q     <= '0;
    end else begin
      req_presented_q <= cube_axi_wr_valid && !axi_cube_wr_ready;
      if (req_done) begin
        burst_req_q <= burst_req_q + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (req_done) begin
      burst_skip_q[burst_req_q[BURST_W-1:0]] <= req_skip;
    end
  end

  // data, never ahead of its request
  burst_t                  data_head;
  logic                    data_pending;
  logic                    data_skip;
  logic   [           2:0] data_beat_q;
  logic   [           2:0] data_last_beat;
  logic   [  BUF_ADDR_W:0] buf_rd_q;
  logic                    buf_re;
  logic   [           1:0] credit_q;
  logic                    out_take;
  logic   [AXI_DATA_W-1:0] buf_rdata;
  logic                    buf_corr;
  logic                    buf_uncorr;
  logic   [BUF_ADDR_W-1:0] buf_ecc_addr;
  logic                    buf_inj_done;

  typedef struct packed {
    logic                   last;
    logic [FRAME_IDX_W-1:0] frame_idx;
  } beat_meta_t;

  beat_meta_t                  read_meta_q;
  logic                        read_valid_q;
  beat_meta_t                  skid_meta_q  [2];
  logic       [AXI_DATA_W-1:0] skid_data_q  [2];

  assign data_head      = bursts_q[burst_data_q[BURST_W-1:0]];
  assign data_pending   = burst_data_q != burst_req_q;
  assign data_skip      = data_pending && burst_skip_q[burst_data_q[BURST_W-1:0]];
  assign data_last_beat = data_head.exponents ? 3'd0 : 3'(TILE_BEATS - 1);
  assign buf_re         = data_pending && !data_skip && credit_q != '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      burst_data_q <= '0;
      data_beat_q  <= '0;
      buf_rd_q     <= '0;
    end else if (data_skip) begin
      burst_data_q <= burst_data_q + 1'b1;
      buf_rd_q     <= buf_rd_q + (data_head.exponents ? (BUF_ADDR_W + 1)'(1)
                                                      : (BUF_ADDR_W + 1)'(TILE_BEATS));
    end else if (buf_re) begin
      buf_rd_q    <= buf_rd_q + 1'b1;
      data_beat_q <= data_beat_q == data_last_beat ? '0 : data_beat_q + 1'b1;
      if (data_beat_q == data_last_beat) begin
        burst_data_q <= burst_data_q + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= buf_re;
    end
  end

  always_ff @(posedge core_clk) begin
    if (buf_re) begin
      read_meta_q <= '{last: data_beat_q == data_last_beat, frame_idx: data_head.frame_idx};
    end
  end

  // two-entry skid, a credit per entry covers the read in flight
  assign out_take = cube_axi_wdat_valid && axi_cube_wdat_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      credit_q <= 2'd2;
    end else begin
      credit_q <= credit_q - 2'(buf_re) + 2'(out_take);
    end
  end

  logic [1:0] skid_count_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      skid_count_q <= '0;
    end else begin
      skid_count_q <= skid_count_q + 2'(read_valid_q) - 2'(out_take);
    end
  end


  always_ff @(posedge core_clk) begin
    if (out_take) begin
      skid_data_q[0] <= skid_data_q[1];
      skid_meta_q[0] <= skid_meta_q[1];
    end
    if (read_valid_q) begin
      if (skid_count_q == 2'd0 || (skid_count_q == 2'd1 && out_take)) begin
        skid_data_q[0] <= buf_rdata;
        skid_meta_q[0] <= read_meta_q;
      end else begin
        skid_data_q[1] <= buf_rdata;
        skid_meta_q[1] <= read_meta_q;
      end
    end
  end

  assign cube_axi_wdat_valid = skid_count_q != 2'd0;
  assign cube_axi_wdat.data  = skid_data_q[0];
  assign cube_axi_wdat.last  = skid_meta_q[0].last;

  // a beat leaves the buffer when sent or skipped
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      buf_free_q   <= '0;
      burst_free_q <= '0;
    end else begin
      buf_free_q <= buf_free_q + (BUF_ADDR_W + 1)'(out_take)
          + (data_skip ? (data_head.exponents ? (BUF_ADDR_W + 1)'(1) : (BUF_ADDR_W + 1)'(TILE_BEATS))
                       : '0);
      burst_free_q <= burst_free_q + (BURST_W + 1)'(out_take && skid_meta_q[0].last)
          + (BURST_W + 1)'(data_skip);
    end
  end

  prs_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .DATA_W(AXI_DATA_W)
  ) u_buffer (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .we(buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata),
      .re(buf_re),
      .raddr(BUF_ADDR_W'(buf_rd_q)),
      .rdata(buf_rdata),
      .ecc_corr(buf_corr),
      .ecc_uncorr(buf_uncorr),
      .ecc_addr(buf_ecc_addr),
      .inj_arm   (regs_cube_ecc_inj.arm && regs_cube_ecc_inj.ram == RAM_CUBE_BUF &&
                  regs_cube_ecc_inj.inst == '0),
      .inj_double(regs_cube_ecc_inj.double_bit),
      .inj_done(buf_inj_done)
  );

  assign cube_regs_ecc_inj_done = buf_inj_done;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cube_regs_ecc_evt <= '0;
    end else begin
      cube_regs_ecc_evt <= '{
          corr: buf_corr && !buf_uncorr,
          uncorr: buf_uncorr,
          ram: RAM_CUBE_BUF,
          addr: 16'(buf_ecc_addr),
          tag_valid: 1'b1,
          tag: frames_q[read_meta_q.frame_idx].tag,
          inst: '0,
          corr_count: ECC_COUNT_W'(buf_corr && !buf_uncorr),
          uncorr_count: ECC_COUNT_W'(buf_uncorr)
      };
    end
  end

  // frame table: open at the start marker, close after the end marker and the last response
  logic [FRAMES-1:0] response_hit;
  logic [FRAME_IDX_W-1:0] head_idx;
  logic frame_done;

  always_comb begin
    response_hit = '0;
    for (int entry = FRAMES - 1; entry >= 0; entry--) begin
      if (axi_cube_wrsp_valid && frame_used_q[entry]
          && frames_q[entry].tag.frame == axi_cube_wrsp.tag.frame && frames_q[entry].pending != '0) begin
        response_hit = '0;
        response_hit[entry] = 1'b1;
      end
    end
  end

  assign head_idx = frame_head_q[FRAME_IDX_W-1:0];
  assign frame_done = frame_head_q != frame_tail_q && frames_q[head_idx].closed
      && frames_q[head_idx].pending == '0 && !(exp_push && exp_hold_idx_q == head_idx);

  // report an overrun once no burst of the frame is offered, ahead of its end marker, because
  // prs_seq learns of it no other way and must mark the half before the next frame start. the
  // bursts still queued are skipped, so prs_axi already counts every write the half can receive.
  logic [FRAMES-1:0] overrun_ready;
  logic [FRAME_IDX_W-1:0] report_idx;
  logic report_any;
  logic done_send;
  logic report_send;

  always_comb begin
    report_any = 1'b0;
    report_idx = '0;
    for (int entry = FRAMES - 1; entry >= 0; entry--) begin
      overrun_ready[entry] = frame_used_q[entry] && frames_q[entry].status == FST_ABORTED
          && frames_q[entry].reason == RSN_CAPTURE_OVR && !frames_q[entry].reported
          && !(cube_axi_wr_valid && req_head.frame_idx == FRAME_IDX_W'(entry))
          && !(frame_done && head_idx == FRAME_IDX_W'(entry));
      if (overrun_ready[entry]) begin
        report_any = 1'b1;
        report_idx = FRAME_IDX_W'(entry);
      end
    end
  end

  assign done_send   = frame_done && !frames_q[head_idx].reported;
  assign report_send = report_any && !done_send;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_head_q <= '0;
      frame_tail_q <= '0;
      frame_used_q <= '0;
      for (int entry = 0; entry < FRAMES; entry++) begin
        frames_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < FRAMES; entry++) begin
        logic [7:0] pending;
        pending = frames_q[entry].pending;
        if (FRAME_IDX_W'(entry) == open_idx && open_q) begin
          pending = pending + 8'(tile_push);
        end
        if (FRAME_IDX_W'(entry) == exp_hold_idx_q && exp_push) begin
          pending = pending + 1'b1;
        end
        if (req_skip && req_head.frame_idx == FRAME_IDX_W'(entry)) begin
          pending = pending - 1'b1;
        end
        if (response_hit[entry]) begin
          pending = pending - 1'b1;
        end
        frames_q[entry].pending <= pending;
        if (report_send && report_idx == FRAME_IDX_W'(entry)) begin
          frames_q[entry].reported <= 1'b1;
        end
        if (seq_cube_abort.valid && frame_used_q[entry]
            && frames_q[entry].tag.frame == seq_cube_abort.frame
            && frames_q[entry].status != FST_ABORTED) begin
          frames_q[entry].status <= FST_ABORTED;
          frames_q[entry].reason <= seq_cube_abort.reason;
        end
        if (response_hit[entry] && axi_cube_wrsp.err && frames_q[entry].status != FST_ABORTED) begin
          frames_q[entry].status <= FST_ABORTED;
          frames_q[entry].reason <= RSN_AXI_RESP;
        end
      end
      if (open_q) begin
        if (overflow && frames_q[open_idx].status != FST_ABORTED) begin
          frames_q[open_idx].status <= FST_ABORTED;
          frames_q[open_idx].reason <= RSN_CAPTURE_OVR;
        end
        if (chirp_end && !overflow && rfft_cube_data.exponent > frames_q[open_idx].max_exp) begin
          frames_q[open_idx].max_exp <= rfft_cube_data.exponent;
        end
        if (is_eof) begin
          frames_q[open_idx].closed <= 1'b1;
          if (rfft_cube_data.status == FST_ABORTED && frames_q[open_idx].status != FST_ABORTED) begin
            frames_q[open_idx].status <= FST_ABORTED;
            frames_q[open_idx].reason <= rfft_cube_data.reason;
          end
        end
      end
      if (is_sof && !frame_table_full) begin
        frames_q[frame_tail_q[FRAME_IDX_W-1:0]] <= '{
            tag: rfft_cube_data.tag,
            half: rfft_cube_data.half,
            status: late_hit ? FST_ABORTED : FST_GOOD,
            reason: late_hit ? late_reason_q : RSN_NONE,
            max_exp: '0,
            closed: 1'b0,
            reported: 1'b0,
            pending: '0
        };
        frame_used_q[frame_tail_q[FRAME_IDX_W-1:0]] <= 1'b1;
        frame_tail_q <= frame_tail_q + 1'b1;
      end
      if (frame_done) begin
        frame_used_q[head_idx] <= 1'b0;
        frame_head_q <= frame_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cube_seq_done_valid <= 1'b0;
      cube_seq_done       <= '0;
    end else begin
      cube_seq_done_valid <= done_send || report_send;
      if (done_send) begin
        cube_seq_done <= '{
            tag: frames_q[head_idx].tag,
            status: frames_q[head_idx].status,
            reason: frames_q[head_idx].reason,
            max_exp: frames_q[head_idx].max_exp
        };
      end else if (report_send) begin
        cube_seq_done <= '{
            tag: frames_q[report_idx].tag,
            status: FST_ABORTED,
            reason: RSN_CAPTURE_OVR,
            max_exp: frames_q[report_idx].max_exp
        };
      end
    end
  end

  // fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{rfft_cube_data.chirp_first, rfft_cube_data.tag, rfft_cube_data.chan[1],
                           regs_cube_cfg, sof_prof, data_head.last_byte, data_head.addr,
                           axi_cube_wrsp.burst, axi_cube_wrsp.poison};

  // capture overrun, logged and sent as an abort request once per frame
  logic overrun_first;

  assign overrun_first = overflow && !discard_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cube_regs_err <= '0;
    end else begin
      cube_regs_err <= '{
          valid: overrun_first,
          sev: SEV_MINOR,
          reason: RSN_CAPTURE_OVR,
          frame: frames_q[open_idx].tag.frame
      };
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cube_seq_abort_req <= 1'b0;
    end else begin
      cube_seq_abort_req <= overrun_first;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cube_seq_abort_tag <= '0;
    end else if (overrun_first) begin
      cube_seq_abort_tag <= frames_q[open_idx].tag;
    end
  end

endmodule
