module prs_cfar
  import prs_pkg::*;
  import prs_cfar_pkg::*;
#(
    parameter  int MAX_RANGE_LOG2 = RANGE_LOG2_MAX,
    parameter  int MAX_DOP_LOG2   = DOP_LOG2_MAX,
    parameter  int MAX_DETS       = DET_MAX,
    localparam int RANGE_BITS     = MAX_RANGE_LOG2,
    localparam int DOP_BITS       = MAX_DOP_LOG2,
    localparam int DOP_CELLS      = 1 << MAX_DOP_LOG2,
    localparam int DET_BITS       = $clog2(MAX_DETS + 1)
) (
    input logic core_clk,
    input logic core_rst_n,

    // range-doppler stream
    input  logic    dfft_cfar_valid,
    output logic    cfar_dfft_ready,
    input  prs_rd_t dfft_cfar_data,

    // profiles, tables and aborts
    input prs_prof_t   [NUM_SLOTS-1:0] seq_cfar_prof,
    input logic                        seq_cfar_cfg_valid,
    input prs_cfg_wr_t                 seq_cfar_cfg,
    input prs_abort_t                  seq_cfar_abort,

    // detections
    output logic     cfar_angle_valid,
    input  logic     angle_cfar_ready,
    output prs_det_t cfar_angle_data,

    // errors and ecc
    output prs_err_evt_t cfar_regs_err,
    input  prs_ecc_inj_t regs_cfar_ecc_inj,
    output logic         cfar_regs_ecc_inj_done,
    output prs_ecc_evt_t cfar_regs_ecc_evt
);

  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_FRAMES = 8;
  localparam int LINE_BANKS = 26;
  localparam int REACH = 12;
  localparam int UNFOLDED_LINES = 16;
  localparam int BAND_ADDR_W = $clog2(UNFOLDED_LINES * DOP_CELLS / BAND_MAX);
  localparam int PAYLOAD_W = $bits(prs_cfar_hit_t);
  localparam int ENTRY_W = 2 + $bits(prs_tag_t) + 1 + PAYLOAD_W;
  localparam int MAP_LATENCY = 10;

  // size parameters, the product's sizes by default
  if (MAX_RANGE_LOG2 < RANGE_LOG2_MIN || MAX_RANGE_LOG2 > RANGE_LOG2_MAX) begin : g_range_check
    $error("MAX_RANGE_LOG2 must lie between RANGE_LOG2_MIN and RANGE_LOG2_MAX");
  end

  if (MAX_DOP_LOG2 < DOP_LOG2_MIN || MAX_DOP_LOG2 > DOP_LOG2_MAX) begin : g_dop_check
    $error("MAX_DOP_LOG2 must lie between DOP_LOG2_MIN and DOP_LOG2_MAX");
  end

  if (MAX_DETS < 1 || MAX_DETS > DET_MAX) begin : g_dets_check
    $error("MAX_DETS must lie between 1 and DET_MAX");
  end

  // the line store must be deeper than the range lines it holds at once
  if ((1 << MAX_RANGE_LOG2) < LINE_BANKS + UNFOLDED_LINES) begin : g_lines_check
    $error("MAX_RANGE_LOG2 leaves fewer range bins than the line store holds");
  end

  typedef struct packed {
    prs_fstat_e       status;
    prs_reason_e      reason;
    logic [DET_W-1:0] det_count;
    logic [15:0]      drop_count;
    logic             drop_fifo;
    logic             drop_max;
    logic [EXP_W-1:0] max_exp;
    prs_cap_stats_t   stats;
  } marker_t;

  // the marker fields kept by the frame queue of the fifo
  typedef struct packed {
    prs_fstat_e  status;
    prs_reason_e reason;
  } outcome_t;

  typedef struct packed {
    prs_kind_e            kind;
    prs_tag_t             tag;
    logic                 half;
    logic [PAYLOAD_W-1:0] payload;
  } entry_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_FRAME,
    ST_DRAIN,
    ST_END
  } state_e;

  state_e state_q;
  prs_tag_t tag_q;
  logic half_q;
  prs_prof_t prof_q;
  prs_fstat_e in_status_q;
  prs_reason_e in_reason_q;
  logic [EXP_W-1:0] max_exp_q;
  prs_cap_stats_t stats_q;
  logic aborted_q;
  prs_reason_e abort_reason_q;
  logic [DET_BITS-1:0] kept_q;
  logic [15:0] dropped_q;
  logic drop_fifo_q;
  logic drop_max_q;
  logic [3:0] drain_q;

  logic in_valid;
  logic in_ready;
  prs_rd_t in_beat;
  logic in_sof;
  logic in_eof;
  logic in_data;
  logic in_fire;
  logic data_room;
  logic marker_push;
  logic fifo_push;
  entry_t fifo_in;
  logic fifo_out_valid;
  entry_t fifo_out;
  logic fifo_out_failed;
  logic fifo_out_first;
  logic fifo_out_last;
  prs_tag_t fifo_out_tag;
  logic fifo_out_half;
  outcome_t fifo_in_outcome;
  outcome_t fifo_out_outcome;
  logic [$clog2(FIFO_DEPTH):0] fifo_count;
  logic fifo_full;
  logic fifo_frames_full;
  logic frame_start;
  logic eval_done;
  logic [RANGE_BITS:0] eval_line;
  logic band_idle;
  logic abort_hit;

  // input slice, so that the map and the ready logic start from flops
  prs_cfar_slice u_slice (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .in_valid (dfft_cfar_valid),
      .in_ready (cfar_dfft_ready),
      .in_data  (dfft_cfar_data),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data (in_beat)
  );

  assign in_sof = in_beat.kind == KIND_SOF;
  assign in_eof = in_beat.kind == KIND_EOF;
  assign in_data = in_beat.kind == KIND_DATA;
  assign fifo_full = fifo_count >= ($clog2(FIFO_DEPTH) + 1)'(FIFO_DEPTH);

  // cfar line length, N_d / K in ddm
  logic ddm;
  logic [3:0] line_log2;

  assign ddm = prof_q.mimo == MIMO_DDM;
  assign line_log2 = ddm ? prof_q.dop_log2 - 4'(prof_q.bands_log2) : prof_q.dop_log2;

  // a new line may only overwrite a bank that the evaluation no longer reads
  logic [4:0] range_reach;
  logic folded_room;
  logic unfolded_room;

  logic [RANGE_BITS:0] folded_limit;
  logic [RANGE_BITS:0] unfolded_limit;

  // the limits are formed before the input bin arrives, so ready waits for one compare only;
  // the reach is at most 15, below LINE_BANKS, so the limit never wraps
  assign range_reach = 5'(prof_q.rg_guard) + (5'd1 << prof_q.rg_train_log2);
  assign folded_limit = eval_line + (RANGE_BITS + 1)'(LINE_BANKS) - (RANGE_BITS + 1)'(range_reach);
  assign unfolded_limit = eval_line + (RANGE_BITS + 1)'(UNFOLDED_LINES);
  assign folded_room = (RANGE_BITS + 1)'(in_beat.range_bin) < folded_limit;
  assign unfolded_room = !ddm || (RANGE_BITS + 1)'(in_beat.range_bin) < unfolded_limit;
  assign data_room = folded_room && unfolded_room;

  always_comb begin
    in_ready = 1'b0;
    unique case (state_q)
      ST_IDLE:  in_ready = in_sof && !fifo_full && !fifo_frames_full;
      ST_FRAME: in_ready = in_data ? (aborted_q || data_room) : 1'b1;
      default:  in_ready = 1'b0;
    endcase
  end

  assign in_fire = in_valid && in_ready;
  assign abort_hit = seq_cfar_abort.valid && seq_cfar_abort.frame == tag_q.frame &&
      state_q != ST_IDLE && state_q != ST_END;

  // frame sequence
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q        <= ST_IDLE;
      tag_q          <= '0;
      half_q         <= 1'b0;
      prof_q         <= '0;
      in_status_q    <= FST_GOOD;
      in_reason_q    <= RSN_NONE;
      max_exp_q      <= '0;
      stats_q        <= '0;
      aborted_q      <= 1'b0;
      abort_reason_q <= RSN_NONE;
      drain_q        <= '0;
    end else begin
      if (abort_hit) begin
        aborted_q      <= 1'b1;
        abort_reason_q <= seq_cfar_abort.reason;
      end
      unique case (state_q)
        ST_IDLE: begin
          if (in_fire) begin
            state_q     <= ST_START;
            tag_q       <= in_beat.tag;
            half_q      <= in_beat.half;
            prof_q      <= seq_cfar_prof[in_beat.tag.slot];
            in_status_q <= in_beat.status;
            in_reason_q <= in_beat.reason;
            aborted_q   <= 1'b0;
          end
        end
        ST_START: begin
          state_q <= ST_FRAME;
        end
        ST_FRAME: begin
          if (in_fire && in_eof) begin
            state_q     <= ST_DRAIN;
            in_status_q <= in_beat.status;
            in_reason_q <= in_beat.reason;
            max_exp_q   <= in_beat.max_exp;
            stats_q     <= in_beat.stats;
            drain_q     <= 4'(MAP_LATENCY);
          end
        end
        ST_DRAIN: begin
          if (drain_q != '0) begin
            drain_q <= drain_q - 1'b1;
          end else if (eval_done && band_idle) begin
            state_q <= ST_END;
          end
        end
        ST_END: begin
          if (!fifo_full) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign frame_start = state_q == ST_START;

  // map cells
  logic cell_valid;
  logic [RANGE_BITS-1:0] cell_range;
  logic [DOP_BITS-1:0] cell_dop;
  logic [31:0] cell_power;

  prs_cfar_map #(
      .MAX_RANGE_LOG2(MAX_RANGE_LOG2),
      .MAX_DOP_LOG2  (MAX_DOP_LOG2)
  ) u_map (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .beat_valid(in_fire && in_data && state_q == ST_FRAME && !aborted_q),
      .beat      (in_beat),
      .int_shift (prof_q.int_shift),
      .cell_valid(cell_valid),
      .cell_range(cell_range),
      .cell_dop  (cell_dop),
      .cell_power(cell_power)
  );

  // band fold
  logic fold_valid;
  logic [DOP_BITS-1:0] fold_dop;
  logic [31:0] fold_power;
  logic fold_ecc_corr;
  logic fold_ecc_uncorr;
  logic [DOP_BITS-2:0] fold_ecc_addr;
  logic fold_inj_arm;
  logic fold_inj_done;

  assign fold_inj_arm = regs_cfar_ecc_inj.arm && regs_cfar_ecc_inj.ram == RAM_CFAR_FOLD &&
      regs_cfar_ecc_inj.inst == '0;

  prs_cfar_fold #(
      .MAX_DOP_LOG2(MAX_DOP_LOG2)
  ) u_fold (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .mimo      (prof_q.mimo),
      .line_log2 (line_log2),
      .bands_log2(prof_q.bands_log2),
      .cell_valid(cell_valid),
      .cell_dop  (cell_dop),
      .cell_power(cell_power),
      .fold_valid(fold_valid),
      .fold_dop  (fold_dop),
      .fold_power(fold_power),
      .ecc_corr  (fold_ecc_corr),
      .ecc_uncorr(fold_ecc_uncorr),
      .ecc_addr  (fold_ecc_addr),
      .inj_arm   (fold_inj_arm),
      .inj_double(regs_cfar_ecc_inj.double_bit),
      .inj_done  (fold_inj_done)
  );

  // line store; a frame that ends without status good is not evaluated further
  logic eval_stop;
  logic step_allow;
  logic step;
  logic [DOP_BITS+1:0] step_count;
  logic [2*REACH:0][31:0] column;
  logic [LINE_BANKS-1:0] line_ecc_corr;
  logic [LINE_BANKS-1:0] line_ecc_uncorr;
  logic [LINE_BANKS-1:0][DOP_BITS-1:0] line_ecc_addr;
  logic line_inj_done;
  logic [LINE_BANKS-1:0] line_inj_arm;

  for (genvar bank = 0; bank < LINE_BANKS; bank++) begin : g_line_inj
    assign line_inj_arm[bank] = regs_cfar_ecc_inj.arm && regs_cfar_ecc_inj.ram == RAM_CFAR_LINE &&
        regs_cfar_ecc_inj.inst == ECC_INST_W'(bank);
  end

  assign eval_stop = aborted_q || (state_q == ST_DRAIN && in_status_q != FST_GOOD);

  prs_cfar_store #(
      .BANKS         (LINE_BANKS),
      .REACH         (REACH),
      .MAX_RANGE_LOG2(MAX_RANGE_LOG2),
      .MAX_DOP_LOG2  (MAX_DOP_LOG2)
  ) u_store (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .frame_start  (frame_start),
      .stop         (eval_stop),
      .range_log2   (prof_q.range_log2),
      .line_log2    (line_log2),
      .rg_guard     (prof_q.rg_guard),
      .rg_train_log2(prof_q.rg_train_log2),
      .dp_guard     (prof_q.dp_guard),
      .dp_train_log2(prof_q.dp_train_log2),
      .eval_line    (eval_line),
      .done         (eval_done),
      .cell_valid   (fold_valid),
      .cell_dop     (fold_dop),
      .cell_power   (fold_power),
      .step_allow   (step_allow),
      .step         (step),
      .step_count   (step_count),
      .column       (column),
      .ecc_corr     (line_ecc_corr),
      .ecc_uncorr   (line_ecc_uncorr),
      .ecc_addr     (line_ecc_addr),
      .inj_arm      (line_inj_arm),
      .inj_double   (regs_cfar_ecc_inj.double_bit),
      .inj_done     (line_inj_done)
  );

  // arms, threshold and peak test
  logic ahead_valid;
  logic [DOP_BITS-1:0] ahead_dop;
  logic cand_valid;
  logic cand_ready;
  prs_cfar_hit_t cand;

  assign cand.band_shift = '0;

  prs_cfar_eval #(
      .REACH         (REACH),
      .MAX_RANGE_LOG2(MAX_RANGE_LOG2),
      .MAX_DOP_LOG2  (MAX_DOP_LOG2)
  ) u_eval (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .range_log2   (prof_q.range_log2),
      .line_log2    (line_log2),
      .mode         (prof_q.cfar_mode),
      .comb         (prof_q.cfar_comb),
      .rg_guard     (prof_q.rg_guard),
      .rg_train_log2(prof_q.rg_train_log2),
      .dp_guard     (prof_q.dp_guard),
      .dp_train_log2(prof_q.dp_train_log2),
      .os_k_range   (prof_q.os_k_range),
      .os_k_dop     (prof_q.os_k_dop),
      .alpha        (prof_q.alpha),
      .frame_start  (frame_start),
      .step         (step),
      .step_count_q (step_count),
      .eval_line    (eval_line),
      .column       (column),
      .ahead_valid  (ahead_valid),
      .ahead_dop    (ahead_dop),
      .cand_valid   (cand_valid),
      .cand_range   (cand.range_bin),
      .cand_dop     (cand.dop_bin),
      .cand_power   (cand.power),
      .cand_noise   (cand.noise),
      .cand_range_lo(cand.range_lo),
      .cand_range_hi(cand.range_hi),
      .cand_dop_lo  (cand.dop_lo),
      .cand_dop_hi  (cand.dop_hi)
  );

  assign step_allow = cand_ready;

  // band search on the unfolded cells of the candidate
  logic hit_valid;
  logic hit_ready;
  prs_cfar_hit_t hit;
  logic [BAND_MAX-1:0] band_ecc_corr;
  logic [BAND_MAX-1:0] band_ecc_uncorr;
  logic [BAND_MAX-1:0][BAND_ADDR_W-1:0] band_ecc_addr;
  logic [BAND_MAX-1:0] band_inj_arm;
  logic band_inj_done;

  for (genvar bank = 0; bank < BAND_MAX; bank++) begin : g_band_inj
    assign band_inj_arm[bank] = regs_cfar_ecc_inj.arm && regs_cfar_ecc_inj.ram == RAM_CFAR_BAND &&
        regs_cfar_ecc_inj.inst == ECC_INST_W'(bank);
  end

  prs_cfar_band #(
      .LINES         (UNFOLDED_LINES),
      .MAX_RANGE_LOG2(MAX_RANGE_LOG2),
      .MAX_DOP_LOG2  (MAX_DOP_LOG2)
  ) u_band (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .frame_start(frame_start),
      .flush      (eval_stop),
      .mimo       (prof_q.mimo),
      .slot       (tag_q.slot),
      .n_tx       (prof_q.n_tx),
      .line_log2  (line_log2),
      .bands_log2 (prof_q.bands_log2),
      .idle       (band_idle),
      .cfg_valid  (seq_cfar_cfg_valid),
      .cfg        (seq_cfar_cfg),
      .cell_valid (cell_valid),
      .cell_range (cell_range),
      .cell_dop   (cell_dop),
      .cell_power (cell_power),
      .ahead_valid(ahead_valid),
      .eval_line  (eval_line),
      .ahead_dop  (ahead_dop),
      .cand_valid (cand_valid),
      .cand_ready (cand_ready),
      .cand       (cand),
      .det_valid  (hit_valid),
      .det_ready  (hit_ready),
      .det        (hit),
      .ecc_corr   (band_ecc_corr),
      .ecc_uncorr (band_ecc_uncorr),
      .ecc_addr   (band_ecc_addr),
      .inj_arm    (band_inj_arm),
      .inj_double (regs_cfar_ecc_inj.double_bit),
      .inj_done   (band_inj_done)
  );

  // detection limits and overflow policy; with policy STALL a detection waits in the band
  // search while the fifo is full
  logic hit_take;
  logic over_max;
  logic hit_push;
  logic hit_drop_fifo;

  assign hit_take      = hit_valid && !eval_stop;
  assign hit_ready     = prof_q.policy == POLICY_DROP || !fifo_full || over_max;
  assign over_max      = hit_take && DET_W'(kept_q) >= prof_q.max_dets;
  assign hit_drop_fifo = hit_take && !over_max && fifo_full && prof_q.policy == POLICY_DROP;
  assign hit_push      = hit_take && !over_max && !fifo_full;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      kept_q      <= '0;
      dropped_q   <= '0;
      drop_fifo_q <= 1'b0;
      drop_max_q  <= 1'b0;
    end else if (state_q == ST_IDLE && in_fire) begin
      kept_q      <= '0;
      dropped_q   <= '0;
      drop_fifo_q <= 1'b0;
      drop_max_q  <= 1'b0;
    end else begin
      if (hit_push) begin
        kept_q <= kept_q + 1'b1;
      end
      if ((over_max || hit_drop_fifo) && dropped_q != '1) begin
        dropped_q <= dropped_q + 1'b1;
      end
      if (over_max) begin
        drop_max_q <= 1'b1;
      end
      if (hit_drop_fifo) begin
        drop_fifo_q <= 1'b1;
      end
    end
  end

  // first drop of each kind in a frame is logged
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cfar_regs_err <= '0;
    end else begin
      cfar_regs_err.valid  <= (over_max && !drop_max_q) || (hit_drop_fifo && !drop_fifo_q);
      cfar_regs_err.sev    <= SEV_MINOR;
      cfar_regs_err.reason <= over_max ? RSN_DET_MAX : RSN_DET_FIFO;
      cfar_regs_err.frame  <= tag_q.frame;
    end
  end

  // fifo entries
  marker_t marker;
  prs_fstat_e end_status;
  prs_reason_e end_reason;

  always_comb begin
    end_status = in_status_q;
    end_reason = in_reason_q;
    if (aborted_q) begin
      end_status = FST_ABORTED;
      end_reason = abort_reason_q;
    end else if (in_status_q == FST_GOOD && (drop_fifo_q || drop_max_q)) begin
      end_status = FST_TRUNCATED;
    end
    marker            = '0;
    marker.status     = state_q == ST_END ? end_status : in_status_q;
    marker.reason     = state_q == ST_END ? end_reason : in_reason_q;
    marker.det_count  = state_q == ST_END ? DET_W'(kept_q) : '0;
    marker.drop_count = state_q == ST_END ? dropped_q : '0;
    marker.drop_fifo  = state_q == ST_END && drop_fifo_q;
    marker.drop_max   = state_q == ST_END && drop_max_q;
    marker.max_exp    = max_exp_q;
    marker.stats      = stats_q;
  end

  assign marker_push = (state_q == ST_IDLE && in_fire) || (state_q == ST_END && !fifo_full);
  assign fifo_push   = marker_push || hit_push;

  always_comb begin
    fifo_in = '0;
    if (state_q == ST_IDLE) begin
      fifo_in.kind = KIND_SOF;
      fifo_in.tag = in_beat.tag;
      fifo_in.half = in_beat.half;
      fifo_in.payload = PAYLOAD_W'({
        in_beat.status, in_beat.reason, DET_W'(0), 16'd0, 2'b00, in_beat.max_exp, in_beat.stats
      });
    end else if (state_q == ST_END) begin
      fifo_in.kind    = KIND_EOF;
      fifo_in.tag     = tag_q;
      fifo_in.half    = half_q;
      fifo_in.payload = PAYLOAD_W'(marker);
    end else begin
      fifo_in.kind    = KIND_DATA;
      fifo_in.tag     = tag_q;
      fifo_in.half    = half_q;
      fifo_in.payload = hit;
    end
  end

  assign fifo_in_outcome = state_q == ST_IDLE ?
      '{status: in_beat.status, reason: in_beat.reason} :
      '{status: marker.status, reason: marker.reason};

  logic fifo_ecc_corr;
  logic fifo_ecc_uncorr;
  logic [5:0] fifo_ecc_addr;
  prs_tag_t fifo_ecc_tag;
  logic fifo_inj_done;
  logic fifo_inj_arm;

  assign fifo_inj_arm = regs_cfar_ecc_inj.arm && regs_cfar_ecc_inj.ram == RAM_CFAR_DET &&
      regs_cfar_ecc_inj.inst == '0;

  prs_cfar_fifo #(
      .DEPTH   (FIFO_DEPTH),
      .WIDTH   (ENTRY_W),
      .TAG_W   ($bits(prs_tag_t)),
      .MARKER_W($bits(outcome_t)),
      .FRAMES  (FIFO_FRAMES)
  ) u_fifo (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .push       (fifo_push),
      .push_data  (fifo_in),
      .push_first (state_q == ST_IDLE && in_fire),
      .push_last  (state_q == ST_END),
      .push_tag   (fifo_in.tag),
      .push_half  (fifo_in.half),
      .push_marker(fifo_in_outcome),
      .frames_full(fifo_frames_full),
      .out_valid  (fifo_out_valid),
      .out_ready  (angle_cfar_ready),
      .out_data   (fifo_out),
      .out_failed (fifo_out_failed),
      .out_first  (fifo_out_first),
      .out_last   (fifo_out_last),
      .out_tag    (fifo_out_tag),
      .out_half   (fifo_out_half),
      .out_marker (fifo_out_outcome),
      .count      (fifo_count),
      .ecc_corr   (fifo_ecc_corr),
      .ecc_uncorr (fifo_ecc_uncorr),
      .ecc_addr   (fifo_ecc_addr),
      .ecc_tag    (fifo_ecc_tag),
      .inj_arm    (fifo_inj_arm),
      .inj_double (regs_cfar_ecc_inj.double_bit),
      .inj_done   (fifo_inj_done)
  );

  // Output record, with the kind, frame, status and reason of a failed marker rebuilt from the
  // frame queue. Its counts and statistics are passed as read, because a frame with a failed
  // marker is recorded aborted or dropped and its record keeps neither.
  marker_t out_marker;
  prs_cfar_hit_t out_hit;
  prs_kind_e out_kind;

  assign out_marker = marker_t'(fifo_out.payload[$bits(marker_t)-1:0]);
  assign out_hit = prs_cfar_hit_t'(fifo_out.payload);

  always_comb begin
    out_kind = fifo_out.kind;
    if (fifo_out_failed) begin
      out_kind = fifo_out_first ? KIND_SOF : fifo_out_last ? KIND_EOF : KIND_DATA;
    end
  end

  always_comb begin
    cfar_angle_data      = '0;
    cfar_angle_data.kind = out_kind;
    cfar_angle_data.tag  = fifo_out_failed ? fifo_out_tag : fifo_out.tag;
    cfar_angle_data.half = fifo_out_failed ? fifo_out_half : fifo_out.half;
    if (out_kind == KIND_DATA) begin
      cfar_angle_data.status     = FST_GOOD;
      cfar_angle_data.reason     = RSN_NONE;
      cfar_angle_data.range_bin  = out_hit.range_bin;
      cfar_angle_data.dop_bin    = out_hit.dop_bin;
      cfar_angle_data.band_shift = out_hit.band_shift;
      cfar_angle_data.power      = out_hit.power;
      cfar_angle_data.noise      = out_hit.noise;
      cfar_angle_data.range_lo   = out_hit.range_lo;
      cfar_angle_data.range_hi   = out_hit.range_hi;
      cfar_angle_data.dop_lo     = out_hit.dop_lo;
      cfar_angle_data.dop_hi     = out_hit.dop_hi;
    end else begin
      cfar_angle_data.status     = fifo_out_failed ? fifo_out_outcome.status : out_marker.status;
      cfar_angle_data.reason     = fifo_out_failed ? fifo_out_outcome.reason : out_marker.reason;
      cfar_angle_data.det_count  = out_marker.det_count;
      cfar_angle_data.drop_count = out_marker.drop_count;
      cfar_angle_data.drop_fifo  = out_marker.drop_fifo;
      cfar_angle_data.drop_max   = out_marker.drop_max;
      cfar_angle_data.max_exp    = out_marker.max_exp;
      cfar_angle_data.stats      = out_marker.stats;
    end
  end

  assign cfar_angle_valid = fifo_out_valid;

  // ecc events in ram table order: line banks, detection fifo, band sums, unfolded-line banks
  localparam int ECC_FIFO = LINE_BANKS;
  localparam int ECC_FOLD = LINE_BANKS + 1;
  localparam int ECC_BAND = LINE_BANKS + 2;
  localparam int ECC_RAMS = LINE_BANKS + 2 + BAND_MAX;

  logic [ECC_RAMS-1:0] ram_corr;
  logic [ECC_RAMS-1:0] ram_uncorr;
  prs_ecc_info_t [ECC_RAMS-1:0] ram_info;
  prs_ecc_info_t evt_info;
  logic ecc_tag_valid;

  assign ecc_tag_valid = state_q != ST_IDLE;

  always_comb begin
    for (int bank = 0; bank < LINE_BANKS; bank++) begin
      ram_corr[bank] = line_ecc_corr[bank];
      ram_uncorr[bank] = line_ecc_uncorr[bank];
      ram_info[bank] = '{
          ram: RAM_CFAR_LINE,
          inst: ECC_INST_W'(bank),
          addr: 16'(line_ecc_addr[bank]),
          tag_valid: ecc_tag_valid,
          tag: tag_q
      };
    end

    ram_corr[ECC_FIFO] = fifo_ecc_corr;
    ram_uncorr[ECC_FIFO] = fifo_ecc_uncorr;
    ram_info[ECC_FIFO] = '{
        ram: RAM_CFAR_DET,
        inst: '0,
        addr: 16'(fifo_ecc_addr),
        tag_valid: 1'b1,
        tag: fifo_ecc_tag
    };

    ram_corr[ECC_FOLD] = fold_ecc_corr;
    ram_uncorr[ECC_FOLD] = fold_ecc_uncorr;
    ram_info[ECC_FOLD] = '{
        ram: RAM_CFAR_FOLD,
        inst: '0,
        addr: 16'(fold_ecc_addr),
        tag_valid: ecc_tag_valid,
        tag: tag_q
    };

    for (int bank = 0; bank < BAND_MAX; bank++) begin
      ram_corr[ECC_BAND+bank] = band_ecc_corr[bank];
      ram_uncorr[ECC_BAND+bank] = band_ecc_uncorr[bank];
      ram_info[ECC_BAND+bank] = '{
          ram: RAM_CFAR_BAND,
          inst: ECC_INST_W'(bank),
          addr: 16'(band_ecc_addr[bank]),
          tag_valid: ecc_tag_valid,
          tag: tag_q
      };
    end
  end

  prs_ecc_merge #(
      .RAMS   (ECC_RAMS),
      .INFO_W ($bits(prs_ecc_info_t)),
      .COUNT_W(ECC_COUNT_W)
  ) u_ecc_merge (
      .clk             (core_clk),
      .rst_n           (core_rst_n),
      .ram_corr        (ram_corr),
      .ram_uncorr      (ram_uncorr),
      .ram_info        (ram_info),
      .evt_corr        (cfar_regs_ecc_evt.corr),
      .evt_uncorr      (cfar_regs_ecc_evt.uncorr),
      .evt_info        (evt_info),
      .evt_corr_count  (cfar_regs_ecc_evt.corr_count),
      .evt_uncorr_count(cfar_regs_ecc_evt.uncorr_count)
  );

  assign cfar_regs_ecc_evt.ram       = evt_info.ram;
  assign cfar_regs_ecc_evt.inst      = evt_info.inst;
  assign cfar_regs_ecc_evt.addr      = evt_info.addr;
  assign cfar_regs_ecc_evt.tag_valid = evt_info.tag_valid;
  assign cfar_regs_ecc_evt.tag       = evt_info.tag;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cfar_regs_ecc_inj_done <= 1'b0;
    end else begin
      cfar_regs_ecc_inj_done <= line_inj_done || fifo_inj_done || fold_inj_done || band_inj_done;
    end
  end

  logic unused_prof;
  assign unused_prof = ^prof_q;

endmodule
