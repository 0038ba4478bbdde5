module cfar_modes_tb
  import prs_pkg::*;
#(
    parameter int MAX_RANGE_LOG2 = RANGE_LOG2_MAX,
    parameter int MAX_DOP_LOG2   = DOP_LOG2_MAX
);

  localparam int WATCHDOG_CYCLES = 400000;

  // model of the frame: scene, profile check and detection list
  import "DPI-C" function void model_band(
    input int transmitter,
    input int shift
  );
  import "DPI-C" function int model_frame(
    input int seed,
    input int range_log2,
    input int n_tx,
    input int dop_log2,
    input int bands_log2,
    input int cfar0,
    input int cfar1
  );
  import "DPI-C" function int model_sample(
    input int r,
    input int d,
    input int v
  );
  import "DPI-C" function void model_detection(
    input  int index,
    output int r,
    output int d,
    output int shift,
    output int power,
    output int noise,
    output int range_lo,
    output int range_hi,
    output int dop_lo,
    output int dop_hi
  );
  import "DPI-C" function int model_differ_from_ca();

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  prs_rd_t in_beat;
  prs_prof_t [NUM_SLOTS-1:0] profiles;
  prs_abort_t abort;
  logic cfg_valid;
  prs_cfg_wr_t cfg;
  logic out_valid;
  logic out_ready;
  prs_det_t out_det;
  prs_err_evt_t err;
  prs_ecc_inj_t inj;
  logic inj_done;
  prs_ecc_evt_t ecc_evt;

  prs_cfar #(
      .MAX_RANGE_LOG2(MAX_RANGE_LOG2),
      .MAX_DOP_LOG2  (MAX_DOP_LOG2)
  ) u_cfar (
      .core_clk              (clk),
      .core_rst_n            (rst_n),
      .dfft_cfar_valid       (in_valid),
      .cfar_dfft_ready       (in_ready),
      .dfft_cfar_data        (in_beat),
      .seq_cfar_prof         (profiles),
      .seq_cfar_cfg_valid    (cfg_valid),
      .seq_cfar_cfg          (cfg),
      .seq_cfar_abort        (abort),
      .cfar_angle_valid      (out_valid),
      .angle_cfar_ready      (out_ready),
      .cfar_angle_data       (out_det),
      .cfar_regs_err         (err),
      .regs_cfar_ecc_inj     (inj),
      .cfar_regs_ecc_inj_done(inj_done),
      .cfar_regs_ecc_evt     (ecc_evt)
  );

  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
    end
  end

  int checks = 0;
  int failures = 0;
  longint cycle = 0;
  int seed = 1;

  task automatic expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40) $display("  FAIL %s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("cfar modes: watchdog at cycle %0d, %0d checks, %0d failures", cycle, checks,
               failures + 1);
      $fatal(1, "cfar modes: FAIL");
    end
  end

  // the output is ready three cycles in four, and every record is kept
  prs_det_t records[$];

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) records.push_back(out_det);
    out_ready <= rst_n && ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) expect_true(1'b0, $sformatf("error event, reason %0d", err.reason));
  end

  task automatic tick(input int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // ready is looked at once the inputs have settled, ahead of the edge that takes the beat
  task automatic send(input prs_rd_t beat);
    bit taken;
    in_beat  = beat;
    in_valid = 1'b1;
    do begin
      #1;
      taken = in_ready;
      @(posedge clk);
      #1;
    end while (!taken);
    in_valid = 1'b0;
  endtask

  function automatic prs_rd_t marker(input prs_kind_e kind, input prs_tag_t tag);
    prs_rd_t beat;
    beat        = '0;
    beat.kind   = kind;
    beat.tag    = tag;
    beat.status = FST_GOOD;
    beat.reason = RSN_NONE;
    beat.half   = tag.frame[0];
    return beat;
  endfunction

  // cfar words of the slot image: mode, combine, guards, training and order statistic ranks, then
  // alpha and int_shift, with max_dets at 1,024 and policy STALL
  function automatic int cfar0(input int mode, input int comb, input int rg_guard,
                               input int rg_train_log2, input int dp_guard, input int dp_train_log2,
                               input int k_range = 0, input int k_dop = 0);
    return mode | (comb << 2) | (rg_guard << 4) | (rg_train_log2 << 8) | (dp_guard << 12) |
        (dp_train_log2 << 16) | (k_range << 20) | (k_dop << 24);
  endfunction

  function automatic int cfar1(input int alpha, input int int_shift);
    return alpha | (int_shift << 16) | (1024 << 20);
  endfunction

  function automatic prs_prof_t profile_of(input int range_log2, input int n_tx, input int dop_log2,
                                           input int bands_log2, input int word5, input int word6);
    prs_prof_t profile;
    profile               = '0;
    profile.range_log2    = 4'(range_log2);
    profile.mimo          = bands_log2 > 0 ? MIMO_DDM : MIMO_TDM;
    profile.n_tx          = 4'(n_tx);
    profile.loops         = LOOP_W'(1 << dop_log2);
    profile.chirps        = CHIRP_W'((bands_log2 > 0 ? 1 : n_tx) << dop_log2);
    profile.dop_log2      = 4'(dop_log2);
    profile.bands_log2    = 3'(bands_log2);
    profile.vch           = 9'(16 * n_tx);
    profile.cfar_mode     = prs_cfar_mode_e'(word5[1:0]);
    profile.cfar_comb     = prs_comb_e'(word5[3:2]);
    profile.rg_guard      = word5[6:4];
    profile.rg_train_log2 = word5[9:8];
    profile.dp_guard      = word5[14:12];
    profile.dp_train_log2 = word5[18:16];
    profile.os_k_range    = word5[23:20];
    profile.os_k_dop      = word5[28:24];
    profile.policy        = prs_policy_e'(word5[31]);
    profile.alpha         = word6[15:0];
    profile.int_shift     = word6[19:16];
    profile.max_dets      = DET_W'(word6[30:20]);
    return profile;
  endfunction

  int frame_number = 0;

  // one frame of the largest map this build takes, every record against the model
  task automatic write_band(input int slot, input int transmitter, input int shift);
    cfg          = '0;
    cfg.table_id = TBL_BAND;
    cfg.slot     = SLOT_W'(slot);
    cfg.addr     = 9'(transmitter);
    cfg.data     = 32'(shift);
    cfg_valid    = 1'b1;
    tick();
    cfg_valid = 1'b0;
  endtask

  // DDM with bands_log2 above 0, the transmitters on distinct bands
  task automatic run_frame(input string name, input int n_tx, input int bands_log2, input int word5,
                           input int word6, input bit other_mode);
    prs_tag_t tag;
    int expected;
    int range_log2;
    int dop_log2;
    int channels;
    int first;
    int data_seen;
    int differ;
    int waited;
    bit closed;
    int failures_before;
    prs_det_t last;

    failures_before = failures;
    range_log2 = MAX_RANGE_LOG2 < 8 ? MAX_RANGE_LOG2 : 8;
    dop_log2 = MAX_DOP_LOG2 < 6 ? MAX_DOP_LOG2 : 6;
    channels = bands_log2 > 0 ? 16 : 16 * n_tx;
    for (int t = 0; t < n_tx; t++) begin
      int shift;
      shift = ((3 * t + 1) % (1 << bands_log2)) << (dop_log2 - bands_log2);
      model_band(t, shift);
      if (bands_log2 > 0) write_band(frame_number % NUM_SLOTS, t, shift);
    end
    expected = model_frame(seed * 1000 + frame_number, range_log2, n_tx, dop_log2, bands_log2,
                           word5, word6);
    expect_true(expected >= 0, {name, ": profile within the range checks"});
    if (expected < 0) return;
    differ = other_mode ? model_differ_from_ca() : 0;
    if (other_mode) begin
      $display(
          "%s: %0d x %0d map, %0d detections by the model, %0d cells differ from cell averaging",
          name, 1 << range_log2, 1 << dop_log2, expected, differ);
      expect_true(differ > 0, {name, ": the mode changes the detections"});
    end else begin
      $display("%s: %0d x %0d map, %0d detections by the model", name, 1 << range_log2,
               1 << dop_log2, expected);
    end
    expect_true(expected >= 10, $sformatf("%s: %0d detections, 10 or more", name, expected));

    tag.slot  = SLOT_W'(frame_number % NUM_SLOTS);
    tag.frame = FRAME_W'(frame_number);
    frame_number++;
    profiles[tag.slot] = profile_of(range_log2, n_tx, dop_log2, bands_log2, word5, word6);
    first = records.size();

    // a cell is C / 4 beats of four channels
    send(marker(KIND_SOF, tag));
    for (int r = 0; r < (1 << range_log2); r++) begin
      for (int d = 0; d < (1 << dop_log2); d++) begin
        for (int group = 0; group < channels / 4; group++) begin
          prs_rd_t beat;
          beat           = '0;
          beat.kind      = KIND_DATA;
          beat.tag       = tag;
          beat.status    = FST_GOOD;
          beat.half      = tag.frame[0];
          beat.range_bin = RANGE_W'(r);
          beat.dop_bin   = DOP_W'(d);
          beat.vch_group = (VCH_W - 2)'(group);
          beat.cell_last = group == channels / 4 - 1;
          for (int k = 0; k < 4; k++) begin
            int word;
            word = model_sample(r, d, 4 * group + k);
            beat.smp[k].i = word[15:0];
            beat.smp[k].q = word[31:16];
          end
          send(beat);
        end
      end
    end
    send(marker(KIND_EOF, tag));

    closed = 1'b0;
    waited = 0;
    while (!closed && waited < 100000) begin
      tick();
      waited++;
      for (int k = first; k < records.size(); k++) begin
        if (records[k].kind == KIND_EOF && records[k].tag == tag) closed = 1'b1;
      end
    end
    expect_true(closed, {name, ": end marker left the unit"});
    if (!closed) return;

    // start marker, detections in the model's order, end marker with the count
    expect_true(records[first].kind == KIND_SOF && records[first].tag == tag, {
                name, ": start marker first"});
    data_seen = 0;
    for (int k = first + 1; k < records.size(); k++) begin
      prs_det_t got;
      int r, d, shift, power, noise, range_lo, range_hi, dop_lo, dop_hi;
      got = records[k];
      if (got.kind != KIND_DATA) break;
      expect_true(got.tag == tag, $sformatf("%s: record %0d tag", name, data_seen));
      if (data_seen < expected) begin
        string where;
        model_detection(data_seen, r, d, shift, power, noise, range_lo, range_hi, dop_lo, dop_hi);
        where = $sformatf("%s: detection %0d", name, data_seen);
        expect_true(int'(got.range_bin) == r && int'(got.dop_bin) == d, $sformatf(
                    "%s at (%0d, %0d), model (%0d, %0d)", where, got.range_bin, got.dop_bin, r, d));
        expect_true(int'(got.band_shift) == shift, $sformatf(
                    "%s band shift %0d, model %0d", where, got.band_shift, shift));
        expect_true(
            got.power == power && got.noise == noise, $sformatf(
            "%s power %0d noise %0d, model %0d %0d", where, got.power, got.noise, power, noise));
        expect_true(got.range_lo == range_lo && got.range_hi == range_hi, {
                    where, " range neighbours"});
        expect_true(got.dop_lo == dop_lo && got.dop_hi == dop_hi, {where, " Doppler neighbours"});
      end
      data_seen++;
    end
    expect_true(data_seen == expected, $sformatf(
                "%s: %0d detections, model %0d", name, data_seen, expected));
    last = records[first+1+data_seen];
    expect_true(last.kind == KIND_EOF && last.tag == tag && last.status == FST_GOOD, {
                name, ": end marker closes the frame as good"});
    expect_true(
        int'(last.det_count) == expected && last.drop_count == '0 && !last.drop_fifo &&
                    !last.drop_max,
        $sformatf("%s: end marker count %0d drops %0d", name, last.det_count, last.drop_count));
    $display("%s: %0d detections seen, %0d failures", name, data_seen, failures - failures_before);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    for (int slot = 0; slot < NUM_SLOTS; slot++) profiles[slot] = '0;
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_beat   = '0;
    abort     = '0;
    cfg       = '0;
    cfg_valid = 1'b0;
    inj       = '0;
    tick(5);
    rst_n = 1'b1;
    tick(5);

    // cell averaging and its two variants
    run_frame("ca", 1, 0, cfar0(0, 0, 1, 1, 1, 2), cfar1(1200, 4), 1'b0);
    run_frame("go", 1, 0, cfar0(1, 1, 2, 2, 2, 2), cfar1(900, 4), 1'b1);
    run_frame("so", 1, 0, cfar0(2, 2, 1, 1, 0, 3), cfar1(1500, 4), 1'b1);

    // the order statistic with every Doppler tap of a side in use, the lowest and highest ranks,
    // the range arm alone with one side at the frame edges, and a narrow window
    run_frame("os_wide", 1, 0, cfar0(3, 0, 2, 3, 4, 3, 12, 12), cfar1(700, 4), 1'b1);
    run_frame("os_k1", 1, 0, cfar0(3, 1, 0, 3, 0, 3, 1, 1), cfar1(2000, 4), 1'b1);
    run_frame("os_k_top", 1, 0, cfar0(3, 2, 3, 3, 3, 3, 15, 16), cfar1(400, 4), 1'b1);
    run_frame("os_range_only", 1, 0, cfar0(3, 3, 1, 2, 1, 1, 7, 1), cfar1(900, 4), 1'b1);
    run_frame("os_narrow_tx2", 2, 0, cfar0(3, 0, 4, 1, 4, 1, 3, 3), cfar1(900, 5), 1'b1);

    // the order statistic on folded DDM lines of 16 and 8 cells
    run_frame("os_ddm_k2", 1, 1, cfar0(3, 0, 1, 2, 3, 2, 6, 5), cfar1(800, 4), 1'b1);
    run_frame("os_ddm_k4_tx3", 3, 2, cfar0(3, 2, 2, 1, 1, 1, 3, 4), cfar1(700, 4), 1'b1);

    tick(20);
    $display("cfar modes: %0d frames, %0d cycles, %0d checks, %0d failures", frame_number, cycle,
             checks, failures);
    if (failures != 0) $fatal(1, "cfar modes: FAIL");
    $display("cfar modes: PASS");
    $finish;
  end

endmodule
