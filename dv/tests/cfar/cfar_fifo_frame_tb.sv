module cfar_fifo_frame_tb
  import prs_pkg::*;
#(
    parameter int MAX_DOP_LOG2 = DOP_LOG2_MAX
);

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FIFO_DEPTH = 64;
  localparam int RANGE_LOG2 = 7;
  localparam int DOP_LOG2 = 5;
  localparam int TARGET_RANGE = 64;
  localparam int TARGET_DOP = 10;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  prs_rd_t in_beat;
  prs_prof_t [NUM_SLOTS-1:0] profiles;
  prs_abort_t abort;
  prs_cfg_wr_t cfg;
  logic out_valid;
  logic out_ready;
  prs_det_t out_det;
  prs_err_evt_t err;
  prs_ecc_inj_t inj;
  logic inj_done;
  prs_ecc_evt_t ecc_evt;

  prs_cfar #(
      .MAX_DOP_LOG2(MAX_DOP_LOG2)
  ) u_cfar (
      .core_clk              (clk),
      .core_rst_n            (rst_n),
      .dfft_cfar_valid       (in_valid),
      .cfar_dfft_ready       (in_ready),
      .dfft_cfar_data        (in_beat),
      .seq_cfar_prof         (profiles),
      .seq_cfar_cfg_valid    (1'b0),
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

  task automatic expect_true(input bit ok, input string what);
    checks++;
    if (!ok) failures++;
    $display("  %s %s", ok ? "ok  " : "FAIL", what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("cfar fifo_frame: watchdog at cycle %0d, %0d checks, %0d failures", cycle, checks,
               failures + 1);
      $fatal(1, "cfar fifo_frame: FAIL");
    end
  end

  // entries in push order, as the stimulus makes them
  typedef struct {
    prs_kind_e kind;
    prs_tag_t  tag;
    bit        corrupt;
  } entry_t;

  entry_t expected[$];
  int pushed_entries = 0;

  function automatic prs_tag_t make_tag(input int slot, input int frame);
    prs_tag_t tag;
    tag.slot  = SLOT_W'(slot);
    tag.frame = FRAME_W'(frame);
    return tag;
  endfunction

  function automatic int note_entry(input prs_kind_e kind, input prs_tag_t tag);
    entry_t entry;
    entry.kind = kind;
    entry.tag = tag;
    entry.corrupt = 1'b0;
    expected.push_back(entry);
    pushed_entries++;
    return pushed_entries - 1;
  endfunction

  // reports seen on the ecc event port
  typedef struct {
    bit       corr;
    bit       uncorr;
    int       ram;
    int       addr;
    bit       tag_valid;
    prs_tag_t tag;
  } report_t;

  report_t reports[$];

  always @(posedge clk) begin
    if (rst_n && (ecc_evt.corr || ecc_evt.uncorr)) begin
      report_t report;
      report.corr = ecc_evt.corr;
      report.uncorr = ecc_evt.uncorr;
      report.ram = int'(ecc_evt.ram);
      report.addr = int'(ecc_evt.addr);
      report.tag_valid = ecc_evt.tag_valid;
      report.tag = ecc_evt.tag;
      reports.push_back(report);
    end
  end

  // records leaving the unit
  prs_det_t records[$];

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      records.push_back(out_det);
    end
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

  function automatic prs_rd_t marker(input prs_kind_e kind, input prs_tag_t tag,
                                     input prs_fstat_e status);
    prs_rd_t beat;
    beat        = '0;
    beat.kind   = kind;
    beat.tag    = tag;
    beat.status = status;
    beat.reason = status == FST_GOOD ? RSN_NONE : RSN_NO_HALF;
    return beat;
  endfunction

  // a frame start that waits for the previous end marker to be pushed, so that an armed injection
  // is taken by the entry meant
  task automatic send_start(input prs_tag_t tag, input prs_fstat_e status, output int index);
    send(marker(KIND_SOF, tag, status));
    index = note_entry(KIND_SOF, tag);
    tick(8);
  endtask

  task automatic send_end(input prs_tag_t tag, input prs_fstat_e status, output int index);
    send(marker(KIND_EOF, tag, status));
    index = note_entry(KIND_EOF, tag);
    tick(40);
  endtask

  // one map of the test profile, with a single position of power above zero
  task automatic send_cells(input prs_tag_t tag, input int first_cell, input int cells,
                            input bit target);
    for (int position = first_cell; position < first_cell + cells; position++) begin
      prs_rd_t beat;
      beat           = '0;
      beat.kind      = KIND_DATA;
      beat.tag       = tag;
      beat.status    = FST_GOOD;
      beat.range_bin = RANGE_W'(position >> DOP_LOG2);
      beat.dop_bin   = DOP_W'(position % (1 << DOP_LOG2));
      beat.cell_last = 1'b1;
      if (target && position == (TARGET_RANGE << DOP_LOG2) + TARGET_DOP) begin
        beat.smp[0].i = 16'sd1000;
      end
      send(beat);
    end
  endtask

  int injections = 0;
  int injections_before = 0;

  always @(posedge clk) begin
    if (inj_done) injections <= injections + 1;
  end

  task automatic arm_injection(input bit double_bit);
    injections_before = injections;
    inj               = '0;
    inj.arm           = 1'b1;
    inj.double_bit    = double_bit;
    inj.ram           = RAM_CFAR_DET;
    inj.inst          = '0;
  endtask

  task automatic wait_injection(input string what);
    int waited;
    waited = 0;
    while (injections == injections_before && waited < 20000) begin
      tick();
      waited++;
    end
    expect_true(injections == injections_before + 1, {what, ": injection stored"});
    tick();
    inj = '0;
    tick(2);
  endtask

  task automatic drain(input int cycles);
    out_ready = 1'b1;
    tick(cycles);
    out_ready = 1'b0;
    tick(4);
  endtask

  // wait for a record to leave the unit, with the output open
  task automatic wait_record(input prs_kind_e kind, input prs_tag_t tag, input string what);
    int waited;
    bit found;
    out_ready = 1'b1;
    waited = 0;
    found = 1'b0;
    while (!found && waited < 20000) begin
      tick();
      waited++;
      foreach (records[entry]) begin
        if (records[entry].kind == kind && records[entry].tag == tag) found = 1'b1;
      end
    end
    out_ready = 1'b0;
    tick(4);
    expect_true(found, {what, " left the unit"});
  endtask

  task automatic expect_report(input string what, input bit uncorr, input int index,
                               input prs_tag_t tag);
    report_t report;
    if (reports.size() == 0) begin
      expect_true(1'b0, {what, ": report presented"});
      return;
    end
    report = reports.pop_front();
    expect_true(report.uncorr == uncorr && report.corr == !uncorr, $sformatf(
                "%s: %s report", what, uncorr ? "uncorrectable" : "corrected"));
    expect_true(report.ram == int'(RAM_CFAR_DET), $sformatf("%s: names ram %0d", what, report.ram));
    expect_true(report.addr == index % FIFO_DEPTH, $sformatf(
                "%s: names address %0d, expected %0d", what, report.addr, index % FIFO_DEPTH));
    expect_true(report.tag_valid == 1'b1 && report.tag == tag, $sformatf(
                "%s: names slot %0d frame %0d (valid %0d), expected slot %0d frame %0d",
                what,
                report.tag.slot,
                report.tag.frame,
                report.tag_valid,
                tag.slot,
                tag.frame
                ));
  endtask

  initial begin
    prs_prof_t profile;
    prs_tag_t tag_a;
    prs_tag_t tag_b;
    prs_tag_t tag_c;
    prs_tag_t queued[8];
    int index;
    int corrupt_a;
    int corrupt_c;
    int corrupt_queue_double;
    int corrupt_queue_single;
    int mismatches;
    int corrupt_late;
    bit long_done;
    int compared;
    entry_t kept[$];

    profile               = '0;
    profile.range_log2    = 4'(RANGE_LOG2);
    profile.mimo          = MIMO_TDM;
    profile.n_tx          = 4'd1;
    profile.dop_log2      = 4'(DOP_LOG2);
    profile.vch           = 9'd4;
    profile.cfar_mode     = CFAR_CA;
    profile.cfar_comb     = COMB_MAX;
    profile.rg_guard      = 3'd1;
    profile.rg_train_log2 = 2'd1;
    profile.dp_guard      = 3'd1;
    profile.dp_train_log2 = 3'd1;
    profile.alpha         = 16'd1024;
    profile.policy        = POLICY_STALL;
    profile.max_dets      = DET_W'(100);
    for (int slot = 0; slot < NUM_SLOTS; slot++) profiles[slot] = profile;

    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_beat   = '0;
    abort     = '0;
    cfg       = '0;
    out_ready = 1'b0;
    inj       = '0;
    tick(5);
    rst_n = 1'b1;
    tick(5);

    // detection of frame A read while frame B is processed
    $display("frame change: uncorrectable detection of frame 10 read during frame 11");
    tag_a = make_tag(1, 10);
    tag_b = make_tag(2, 11);

    // frame 9 fills the two-entry output stage, so that the words of frame 10 are read from the
    // ram only once the output opens
    send_start(make_tag(0, 9), FST_DROPPED, index);
    send_end(make_tag(0, 9), FST_DROPPED, index);
    send_start(tag_a, FST_GOOD, index);
    arm_injection(1'b1);
    send_cells(tag_a, 0, 1 << (RANGE_LOG2 + DOP_LOG2), 1'b1);
    corrupt_a = note_entry(KIND_DATA, tag_a);
    expected[corrupt_a].corrupt = 1'b1;
    wait_injection("frame 10 detection");
    send_end(tag_a, FST_GOOD, index);
    send_start(tag_b, FST_GOOD, index);
    send_cells(tag_b, 0, 200, 1'b0);
    drain(40);
    expect_report("frame change", 1'b1, corrupt_a, tag_a);
    send_cells(tag_b, 200, (1 << (RANGE_LOG2 + DOP_LOG2)) - 200, 1'b0);
    send_end(tag_b, FST_GOOD, index);
    wait_record(KIND_EOF, tag_b, "frame 11 end marker");

    // end marker of frame C read while the unit is idle
    $display("idle read: uncorrectable end marker of frame 12 read with no frame open");
    tag_c = make_tag(3, 12);
    send_start(tag_c, FST_DROPPED, index);
    arm_injection(1'b1);
    send_end(tag_c, FST_DROPPED, corrupt_c);
    expected[corrupt_c].corrupt = 1'b1;
    wait_injection("frame 12 end marker");
    tick(20);
    drain(40);
    expect_report("idle read", 1'b1, corrupt_c, tag_c);

    // six frames queued, a start marker and an end marker corrupted, read during frame 26
    $display("queued frames: frames 20 to 25 read during frame 26");
    for (int frame = 20; frame <= 26; frame++) queued[frame-20] = make_tag(frame % 4, frame);
    corrupt_queue_double = -1;
    corrupt_queue_single = -1;
    for (int frame = 20; frame <= 25; frame++) begin
      if (frame == 22) begin
        arm_injection(1'b1);
        corrupt_queue_double = pushed_entries;
      end
      send_start(queued[frame-20], FST_DROPPED, index);
      if (frame == 22) begin
        expected[index].corrupt = 1'b1;
        wait_injection("frame 22 start marker");
      end
      if (frame == 24) begin
        arm_injection(1'b0);
      end
      send_end(queued[frame-20], FST_DROPPED, index);
      if (frame == 24) begin
        corrupt_queue_single = index;
        wait_injection("frame 24 end marker");
      end
    end
    send_start(queued[6], FST_DROPPED, index);
    drain(60);
    expect_report("queued frames, double bit", 1'b1, corrupt_queue_double, queued[2]);
    expect_report("queued frames, single bit", 1'b0, corrupt_queue_single, queued[4]);
    send_end(queued[6], FST_DROPPED, index);
    drain(40);

    // more frames than the frame queue holds, with the records held back
    $display("frame queue: twelve frames behind a stalled output");
    fork
      begin
        for (int frame = 30; frame < 42; frame++) begin
          send_start(make_tag(frame % 4, frame), FST_DROPPED, index);
          send_end(make_tag(frame % 4, frame), FST_DROPPED, index);
        end
      end
      begin
        int frames_in;
        tick(1500);
        frames_in = 0;
        foreach (expected[entry]) begin
          if (expected[entry].kind == KIND_EOF && expected[entry].tag.frame >= 16'd30) frames_in++;
        end
        // a start marker waits only once the fifo holds entries of seven frames, and the input
        // slice holds one more; the frame queue fills long before the 64 entries do
        expect_true(frames_in >= 8 && frames_in < 12, $sformatf(
                    "frame queue: %0d of 12 frames taken while the output is stalled", frames_in));
        drain(200);
      end
    join
    drain(60);

    // pointers and frame queue past their wrap, with the output ready at random
    $display("long run: fifty frames with random output stalls, frame 145 corrupted");
    long_done = 1'b0;
    fork
      begin
        for (int frame = 100; frame < 150; frame++) begin
          if (frame == 145) arm_injection(1'b1);
          send_start(make_tag(frame % 4, frame), FST_DROPPED, index);
          if (frame == 145) begin
            corrupt_late = index;
            expected[index].corrupt = 1'b1;
            wait_injection("frame 145 start marker");
          end
          send_end(make_tag(frame % 4, frame), FST_DROPPED, index);
        end
        long_done = 1'b1;
      end
      begin
        while (!long_done) begin
          out_ready = $urandom_range(0, 3) != 0;
          tick();
        end
        out_ready = 1'b0;
      end
    join
    drain(100);
    expect_true(corrupt_late >= 2 * FIFO_DEPTH, $sformatf(
                "long run: entry %0d past the pointer wrap", corrupt_late));
    expect_report("long run", 1'b1, corrupt_late, make_tag(145 % 4, 145));

    // every record in push order, failed markers included and failed detections dropped
    foreach (expected[entry]) begin
      if (!(expected[entry].corrupt && expected[entry].kind == KIND_DATA)) begin
        kept.push_back(expected[entry]);
      end
    end
    expect_true(records.size() == kept.size(), $sformatf(
                "records: %0d leave the unit, %0d pushed and kept", records.size(), kept.size()));
    mismatches = 0;
    compared   = 0;
    for (int entry = 0; entry < kept.size() && entry < records.size(); entry++) begin
      compared++;
      if (records[entry].kind != kept[entry].kind || records[entry].tag != kept[entry].tag) begin
        mismatches++;
        $display("  record %0d: kind %0d slot %0d frame %0d, expected %0d %0d %0d", entry,
                 records[entry].kind, records[entry].tag.slot, records[entry].tag.frame,
                 kept[entry].kind, kept[entry].tag.slot, kept[entry].tag.frame);
      end
    end
    expect_true(mismatches == 0 && compared >= 30, $sformatf(
                "records: %0d compared by kind and tag, %0d differ", compared, mismatches));
    expect_true(reports.size() == 0, $sformatf("no further ecc report (%0d)", reports.size()));

    $display("cfar fifo_frame: %0d entries, %0d cycles, %0d checks, %0d failures", expected.size(),
             cycle, checks, failures);
    if (failures != 0) $fatal(1, "cfar fifo_frame: FAIL");
    $display("cfar fifo_frame: PASS");
    $finish;
  end

endmodule
