module cfar_fifo_fail_tb
  import prs_pkg::*;
  import prs_cfar_pkg::*;
;

  localparam int WATCHDOG_CYCLES = 1500000;
  localparam int FIFO_DEPTH = 64;
  localparam int RANGE_LOG2 = 7;
  localparam int DOP_LOG2 = 5;
  localparam int TARGETS = 3;
  localparam int TARGET_RANGE[TARGETS] = '{20, 64, 100};
  localparam int TARGET_DOP[TARGETS] = '{5, 10, 25};

  // bits of a detection FIFO word, kind at the top, then slot, frame and half
  localparam int ENTRY_W = 2 + $bits(prs_tag_t) + 1 + $bits(prs_cfar_hit_t);
  localparam int KIND_HIGH = ENTRY_W - 1;
  localparam int KIND_LOW = ENTRY_W - 2;
  localparam int SLOT_LOW = ENTRY_W - 2 - SLOT_W;
  localparam int FRAME_LOW = SLOT_LOW - FRAME_W;
  localparam int HALF_BIT = FRAME_LOW - 1;

  // a marker fills the low payload bits, status and reason at its top
  localparam int MARKER_W = 2 + 5 + DET_W + 16 + 2 + EXP_W + $bits(prs_cap_stats_t);
  localparam int STATUS_LOW = MARKER_W - 2;
  localparam int REASON_LOW = MARKER_W - 7;
  localparam int MACRO_W = 64;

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

  prs_cfar u_cfar (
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
      $display("cfar fifo_fail: watchdog at cycle %0d, %0d checks, %0d failures", cycle, checks,
               failures + 1);
      $fatal(1, "cfar fifo_fail: FAIL");
    end
  end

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

  // The monitor takes the records as the input of prs_angle does: kind 0 is a detection, kind 1
  // opens a frame and every other kind closes it. A detection outside a frame is discarded there,
  // and an end outside a frame is still passed on as the end of a frame.
  typedef struct {
    prs_tag_t    tag;
    bit          half;
    prs_fstat_e  status;
    prs_reason_e reason;
    int          detections;
    bit          ended;
    prs_tag_t    end_tag;
    bit          end_half;
    prs_fstat_e  end_status;
    prs_reason_e end_reason;
    int          end_count;
  } seen_t;

  seen_t seen[$];
  bit monitor_open = 1'b0;
  int records = 0;
  int stray_detections = 0;
  int stray_ends = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      records <= records + 1;
      if (out_det.kind == KIND_DATA) begin
        if (monitor_open) seen[$].detections++;
        else stray_detections++;
      end else if (out_det.kind == KIND_SOF) begin
        seen_t frame;
        frame.tag = out_det.tag;
        frame.half = out_det.half;
        frame.status = out_det.status;
        frame.reason = out_det.reason;
        frame.detections = 0;
        frame.ended = 1'b0;
        frame.end_tag = '0;
        frame.end_half = 1'b0;
        frame.end_status = FST_GOOD;
        frame.end_reason = RSN_NONE;
        frame.end_count = 0;
        seen.push_back(frame);
        monitor_open = 1'b1;
      end else if (monitor_open) begin
        seen[$].ended = 1'b1;
        seen[$].end_tag = out_det.tag;
        seen[$].end_half = out_det.half;
        seen[$].end_status = out_det.status;
        seen[$].end_reason = out_det.reason;
        seen[$].end_count = int'(out_det.det_count);
        monitor_open = 1'b0;
      end else begin
        stray_ends++;
      end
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

  function automatic prs_tag_t make_tag(input int frame);
    prs_tag_t tag;
    tag.slot  = SLOT_W'(frame % NUM_SLOTS);
    tag.frame = FRAME_W'(frame);
    return tag;
  endfunction

  function automatic prs_rd_t marker(input prs_kind_e kind, input int frame,
                                     input prs_fstat_e status, input prs_reason_e reason);
    prs_rd_t beat;
    beat        = '0;
    beat.kind   = kind;
    beat.tag    = make_tag(frame);
    beat.half   = frame[0];
    beat.status = status;
    beat.reason = reason;
    return beat;
  endfunction

  // How a frame reaches prs_cfar and the status and reason that its markers must carry. A frame
  // may arrive aborted or dropped, be cut by max_dets, or be aborted by a broadcast in mid-frame.
  typedef enum {
    FRAME_GOOD,
    FRAME_TRUNCATED,
    FRAME_BROADCAST,
    FRAME_ABORTED,
    FRAME_DROPPED
  } setup_e;

  localparam prs_reason_e BROADCAST_REASON = RSN_AXI_RESP;
  localparam prs_reason_e ARRIVAL_REASON = RSN_CHIRP_TIMEOUT;

  function automatic prs_fstat_e arrival_status(input setup_e setup);
    return setup == FRAME_ABORTED ? FST_ABORTED : setup == FRAME_DROPPED ? FST_DROPPED : FST_GOOD;
  endfunction

  function automatic prs_reason_e arrival_reason(input setup_e setup);
    return setup == FRAME_ABORTED ? ARRIVAL_REASON : setup == FRAME_DROPPED ? RSN_NO_HALF : RSN_NONE;
  endfunction

  function automatic prs_fstat_e end_status(input setup_e setup);
    return setup == FRAME_TRUNCATED ? FST_TRUNCATED : setup == FRAME_BROADCAST ? FST_ABORTED :
        arrival_status(setup);
  endfunction

  function automatic prs_reason_e end_reason(input setup_e setup);
    return setup == FRAME_BROADCAST ? BROADCAST_REASON : arrival_reason(setup);
  endfunction

  // detections that enter the FIFO, one fewer than the targets when max_dets cuts the frame
  function automatic int kept(input setup_e setup);
    return setup == FRAME_GOOD ? TARGETS : setup == FRAME_TRUNCATED ? TARGETS - 1 : 0;
  endfunction

  int pushed_entries = 0;

  // one frame: start, a map with TARGETS single cells above zero unless the frame arrives aborted
  // or dropped, end
  task automatic send_frame(input int frame, input setup_e setup, output int first_entry);
    prs_fstat_e status;
    int slot;
    logic [DET_W-1:0] max_dets;

    first_entry = pushed_entries;
    status = arrival_status(setup);
    slot = frame % NUM_SLOTS;
    max_dets = profiles[slot].max_dets;
    if (setup == FRAME_TRUNCATED) profiles[slot].max_dets = DET_W'(TARGETS - 1);
    send(marker(KIND_SOF, frame, status, arrival_reason(setup)));
    tick(8);
    if (setup == FRAME_BROADCAST) begin
      abort.valid  = 1'b1;
      abort.frame  = FRAME_W'(frame);
      abort.reason = BROADCAST_REASON;
      tick();
      abort = '0;
    end
    if (status == FST_GOOD) begin
      for (int position = 0; position < (1 << (RANGE_LOG2 + DOP_LOG2)); position++) begin
        prs_rd_t beat;
        beat           = '0;
        beat.kind      = KIND_DATA;
        beat.tag       = make_tag(frame);
        beat.half      = frame[0];
        beat.status    = FST_GOOD;
        beat.range_bin = RANGE_W'(position >> DOP_LOG2);
        beat.dop_bin   = DOP_W'(position % (1 << DOP_LOG2));
        beat.cell_last = 1'b1;
        for (int target = 0; target < TARGETS; target++) begin
          if (position == (TARGET_RANGE[target] << DOP_LOG2) + TARGET_DOP[target]) begin
            beat.smp[0].i = 16'sd1000;
          end
        end
        send(beat);
      end
    end
    send(marker(KIND_EOF, frame, status, arrival_reason(setup)));
    tick(40);
    profiles[slot].max_dets = max_dets;
    pushed_entries += kept(setup) + 2;
  endtask

  // Two bits of a stored word are inverted in the RAM model, which the SECDED code reports as
  // uncorrectable. ECC_INJECT inverts code bits 0 and 1 only, which lie in the payload.
  task automatic flip(input int address, input int position);
    unique case (position / MACRO_W)
      0: begin
        u_cfar.u_fifo.u_ram.g_macro.g_row[0].g_column[0].g_64x64.u_macro.memory[address][position % MACRO_W] =
            ~u_cfar.u_fifo.u_ram.g_macro.g_row[0].g_column[0].g_64x64.u_macro.memory[address][position % MACRO_W];
      end
      1: begin
        u_cfar.u_fifo.u_ram.g_macro.g_row[0].g_column[1].g_64x64.u_macro.memory[address][position % MACRO_W] =
            ~u_cfar.u_fifo.u_ram.g_macro.g_row[0].g_column[1].g_64x64.u_macro.memory[address][position % MACRO_W];
      end
      2: begin
        u_cfar.u_fifo.u_ram.g_macro.g_row[0].g_column[2].g_64x64.u_macro.memory[address][position % MACRO_W] =
            ~u_cfar.u_fifo.u_ram.g_macro.g_row[0].g_column[2].g_64x64.u_macro.memory[address][position % MACRO_W];
      end
      default: begin
        u_cfar.u_fifo.u_ram.g_macro.g_row[0].g_column[3].g_64x64.u_macro.memory[address][position % MACRO_W] =
            ~u_cfar.u_fifo.u_ram.g_macro.g_row[0].g_column[3].g_64x64.u_macro.memory[address][position % MACRO_W];
      end
    endcase
  endtask

  function automatic string describe(input seen_t frame);
    return $sformatf(
        "slot %0d frame %0d half %0d %s %s, %0d detections, %s slot %0d frame %0d half %0d %s %s count %0d",
        frame.tag.slot,
        frame.tag.frame,
        frame.half,
        frame.status.name(),
        frame.reason.name(),
        frame.detections,
        frame.ended ? "ended by" : "not ended,",
        frame.end_tag.slot,
        frame.end_tag.frame,
        frame.end_half,
        frame.end_status.name(),
        frame.end_reason.name(),
        frame.end_count
    );
  endfunction

  // A dropped frame fills the two-entry output stage, so that the victim's words and those of the
  // frame behind it wait in the RAM while the output is held. The victim's word at offset entry
  // (0 start, then its detections, END_MARKER its end) then fails, and the output opens. Every
  // marker must leave with the status and reason it was pushed with, failed or not.
  localparam int END_MARKER = -2;

  int next_frame = 10;

  task automatic run_case(input string name, input setup_e setup, input int entry, input int bit_a,
                          input int bit_b);
    int filler;
    int victim;
    int after;
    int filler_entry;
    int victim_entry;
    int after_entry;
    int seen_before;
    int stray_detections_before;
    int stray_ends_before;
    int expected_records;
    int waited;
    int quiet;
    int last_records;
    int records_before;
    int frames[3];
    int detections[3];
    setup_e setups[3];
    report_t report;
    bit detection_failed;

    if (entry == END_MARKER) entry = kept(setup) + 1;
    if (entry >= 0) begin
      $display("%s: word %0d of %s frame %0d, bits %0d and %0d", name, entry, setup.name(),
               next_frame + 1, bit_a, bit_b);
    end else begin
      $display("%s: %s frame %0d with no failed word", name, setup.name(), next_frame + 1);
    end
    filler = next_frame;
    victim = next_frame + 1;
    after = next_frame + 2;
    next_frame += 3;
    detection_failed = entry >= 1 && entry <= kept(setup);

    seen_before = seen.size();
    stray_detections_before = stray_detections;
    stray_ends_before = stray_ends;
    records_before = records;
    expected_records = 2 + (kept(setup) + 2) + (TARGETS + 2) - (detection_failed ? 1 : 0);

    out_ready = 1'b0;
    send_frame(filler, FRAME_DROPPED, filler_entry);
    send_frame(victim, setup, victim_entry);
    send_frame(after, FRAME_GOOD, after_entry);
    if (entry >= 0) begin
      flip((victim_entry + entry) % FIFO_DEPTH, bit_a);
      flip((victim_entry + entry) % FIFO_DEPTH, bit_b);
    end

    // the output stays open until no record has left for 3000 cycles, longer than the evaluation
    // of a frame takes after its end marker
    out_ready = 1'b1;
    waited = 0;
    quiet = 0;
    while (quiet < 3000 && waited < 40000) begin
      last_records = records;
      tick();
      quiet = records == last_records ? quiet + 1 : 0;
      waited++;
    end
    out_ready = 1'b0;
    tick(4);
    expect_true(records - records_before == expected_records && !monitor_open, $sformatf(
                "%s: %0d records left the unit, %0d expected, last frame closed %0d", name,
                records - records_before, expected_records, !monitor_open));

    // frames as prs_angle takes them
    frames = '{filler, victim, after};
    setups = '{FRAME_DROPPED, setup, FRAME_GOOD};
    detections = '{0, kept(setup) - (detection_failed ? 1 : 0), TARGETS};
    expect_true(seen.size() == seen_before + 3 && stray_detections == stray_detections_before &&
                    stray_ends == stray_ends_before, $sformatf(
                "%s: %0d frames seen, 3 expected, %0d detections and %0d ends outside a frame",
                name,
                seen.size() - seen_before,
                stray_detections - stray_detections_before,
                stray_ends - stray_ends_before
                ));
    for (int index = seen_before; index < seen.size(); index++) begin
      $display("    seen: %s", describe(seen[index]));
    end
    for (int index = 0; index < 3; index++) begin
      bit exact;
      prs_tag_t tag;
      tag   = make_tag(frames[index]);
      exact = 1'b0;
      if (seen_before + index < seen.size()) begin
        seen_t frame;
        frame = seen[seen_before+index];
        exact = frame.tag == tag && frame.half == frames[index][0] && frame.ended &&
            frame.end_tag == tag && frame.end_half == frames[index][0] &&
            frame.detections == detections[index];
      end
      expect_true(exact, $sformatf("%s: frame %0d seen once, exact, with %0d detections", name,
                                   frames[index], detections[index]));

      // markers as pushed, and the count of an end marker that was read correctly
      exact = 1'b0;
      if (seen_before + index < seen.size()) begin
        seen_t frame;
        frame = seen[seen_before+index];
        exact = frame.status == arrival_status(setups[index]) &&
            frame.reason == arrival_reason(setups[index]) &&
            frame.end_status == end_status(setups[index]) &&
            frame.end_reason == end_reason(setups[index]) &&
            (index == 1 && entry == kept(setup) + 1 || frame.end_count == kept(setups[index]));
      end
      expect_true(exact, $sformatf(
                  "%s: frame %0d starts %s %s, ends %s %s with count %0d", name, frames[index],
                  arrival_status(setups[index]).name(), arrival_reason(setups[index]).name(),
                  end_status(setups[index]).name(), end_reason(setups[index]).name(),
                  kept(setups[index])));
    end

    // the report names the victim
    if (entry < 0) begin
      // no word failed
    end else if (reports.size() == 0) begin
      expect_true(1'b0, $sformatf("%s: ecc report presented", name));
    end else begin
      report = reports.pop_front();
      expect_true(report.uncorr && !report.corr && report.ram == int'(RAM_CFAR_DET) &&
                      report.addr == (victim_entry + entry) % FIFO_DEPTH && report.tag_valid &&
                      report.tag == make_tag(victim), $sformatf(
                  "%s: uncorrectable report %0d of ram %0d address %0d slot %0d frame %0d",
                  name,
                  report.uncorr,
                  report.ram,
                  report.addr,
                  report.tag.slot,
                  report.tag.frame
                  ));
    end
    expect_true(reports.size() == 0, $sformatf("%s: no further report (%0d)", name,
                                               reports.size()));
  endtask

  initial begin
    prs_prof_t profile;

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

    // start marker
    run_case("start read as detection", FRAME_GOOD, 0, KIND_LOW, FRAME_LOW);
    run_case("start read as kind 3", FRAME_GOOD, 0, KIND_HIGH, HALF_BIT);
    run_case("start with another tag", FRAME_GOOD, 0, SLOT_LOW, FRAME_LOW + 3);

    // detections
    run_case("detection read as start", FRAME_GOOD, 2, KIND_LOW, FRAME_LOW + 1);
    run_case("detection read as end", FRAME_GOOD, 1, KIND_HIGH, SLOT_LOW + 1);
    run_case("detection read as kind 3", FRAME_GOOD, TARGETS, KIND_LOW, KIND_HIGH);
    run_case("truncated detection read as end", FRAME_TRUNCATED, 1, KIND_HIGH, FRAME_LOW);

    // end marker
    run_case("end read as detection", FRAME_GOOD, END_MARKER, KIND_HIGH, FRAME_LOW + 2);
    run_case("end read as start", FRAME_GOOD, END_MARKER, KIND_HIGH, KIND_LOW);
    run_case("end with another tag", FRAME_GOOD, END_MARKER, FRAME_LOW, HALF_BIT);

    // Status and reason of an end marker read with two bits in error. Each status pushed is read
    // as each of the other three, over the three patterns and five setups.
    for (int setup = FRAME_GOOD; setup <= FRAME_DROPPED; setup++) begin
      run_case("end status read inverted", setup_e'(setup), END_MARKER, STATUS_LOW,
               STATUS_LOW + 1);
      run_case("end status low bit and reason", setup_e'(setup), END_MARKER,
               STATUS_LOW, REASON_LOW + setup % 5);
      run_case("end status high bit and reason", setup_e'(setup), END_MARKER,
               STATUS_LOW + 1, REASON_LOW + (setup + 2) % 5);
    end
    run_case("end reason", FRAME_BROADCAST, END_MARKER, REASON_LOW, REASON_LOW + 3);
    run_case("end status and count", FRAME_TRUNCATED, END_MARKER, STATUS_LOW, REASON_LOW - 1);

    // the same for start markers, which arrive good, aborted or dropped
    for (int setup = FRAME_GOOD; setup <= FRAME_DROPPED; setup++) begin
      if (setup_e'(setup) inside {FRAME_GOOD, FRAME_ABORTED, FRAME_DROPPED}) begin
        run_case("start status read inverted", setup_e'(setup), 0, STATUS_LOW,
                 STATUS_LOW + 1);
        run_case("start status low bit and reason", setup_e'(setup), 0, STATUS_LOW,
                 REASON_LOW + 4);
      end
    end

    // a clean frame of every setup after them all
    for (int setup = FRAME_GOOD; setup <= FRAME_DROPPED; setup++) begin
      run_case("clean frame", setup_e'(setup), -1, 0, 0);
    end

    $display("cfar fifo_fail: %0d entries, %0d cycles, %0d checks, %0d failures", pushed_entries,
             cycle, checks, failures);
    if (failures != 0) $fatal(1, "cfar fifo_fail: FAIL");
    $display("cfar fifo_fail: PASS");
    $finish;
  end

endmodule
