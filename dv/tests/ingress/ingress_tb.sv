module ingress_tb
  import prs_pkg::*;
;

  localparam time ING_HALF_PS = 3125;
  localparam time CORE_LOW_PS = 870;
  localparam time CORE_HIGH_PS = 869;
  localparam int RANGE_LOG2 = 3;
  localparam int CHIRPS = 3;
  localparam int INSTANTS = 2 ** RANGE_LOG2;
  localparam int FRAME_BEATS = 2 * INSTANTS * CHIRPS;
  localparam int RESET_EVENTS = 400;
  localparam int SHORT_RESET_EVERY = 5;
  localparam int SHORT_RESET_MIN = RESET_EVENTS / SHORT_RESET_EVERY;
  localparam int SHORT_EDGE_MIN = 10;
  localparam int HANDSHAKE_CORE_CYCLES = 400;
  localparam int WATCHDOG_CORE_CYCLES = 4000000;

  localparam time CORE_PERIOD_PS = CORE_LOW_PS + CORE_HIGH_PS;
  localparam time SHORT_RESET_MAX_PS = 4 * CORE_PERIOD_PS;

  logic ing_clk;
  logic core_clk;
  logic raw_ing_rst_n_a;
  logic raw_ing_rst_n_b;
  logic raw_core_rst_n_a;
  logic raw_core_rst_n_b;
  logic core_rst_n;
  logic core_rst_n_b;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic s_axis_tready_b;
  logic [AXIS_DATA_W-1:0] s_axis_tdata;
  logic [AXIS_USER_W-1:0] s_axis_tuser;
  prs_prof_t [NUM_SLOTS-1:0] seq_ing_prof;
  logic ing_seq_start_req;
  logic ing_seq_start_req_b;
  logic seq_ing_start_done;
  prs_start_rsp_t seq_ing_start_rsp;
  logic ing_dfe_valid;
  logic ing_dfe_valid_b;
  prs_cap_t ing_dfe_data;
  prs_cap_t ing_dfe_data_b;
  prs_err_evt_t ing_regs_err;
  prs_err_evt_t ing_regs_err_b;

  int checks;
  int failed;
  int core_cycles;

  // clocks: 160 MHz ingress, 575 MHz core
  initial begin
    ing_clk  = 1'b0;
    core_clk = 1'b0;
    fork
      forever #ING_HALF_PS ing_clk = ~ing_clk;
      forever begin
        #CORE_LOW_PS core_clk = 1'b1;
        #CORE_HIGH_PS core_clk = 1'b0;
      end
    join
  end

  // Two copies take the same inputs. A reset that lands on an edge of the other clock reaches copy
  // b just before that edge and copy a just after it. Then each flop that samples what the reset
  // changed takes the value of one copy or the other at random, as each would resolve on its own,
  // and copy b is set equal to copy a. Copy a is the one checked.
  ingress_copy u_a (
      .ing_clk           (ing_clk),
      .core_clk          (core_clk),
      .raw_ing_rst_n     (raw_ing_rst_n_a),
      .raw_core_rst_n    (raw_core_rst_n_a),
      .core_rst_n        (core_rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .seq_ing_prof      (seq_ing_prof),
      .ing_seq_start_req (ing_seq_start_req),
      .seq_ing_start_done(seq_ing_start_done),
      .seq_ing_start_rsp (seq_ing_start_rsp),
      .ing_dfe_valid     (ing_dfe_valid),
      .ing_dfe_data      (ing_dfe_data),
      .ing_regs_err      (ing_regs_err)
  );

  ingress_copy u_b (
      .ing_clk           (ing_clk),
      .core_clk          (core_clk),
      .raw_ing_rst_n     (raw_ing_rst_n_b),
      .raw_core_rst_n    (raw_core_rst_n_b),
      .core_rst_n        (core_rst_n_b),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready_b),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .seq_ing_prof      (seq_ing_prof),
      .ing_seq_start_req (ing_seq_start_req_b),
      .seq_ing_start_done(seq_ing_start_done),
      .seq_ing_start_rsp (seq_ing_start_rsp),
      .ing_dfe_valid     (ing_dfe_valid_b),
      .ing_dfe_data      (ing_dfe_data_b),
      .ing_regs_err      (ing_regs_err_b)
  );

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      failed++;
      if (failed <= 20) $display("FAIL %s at %0t", what, $time);
    end
  endfunction

  // profile of slot 0, the only one the sequencer model grants
  always_comb begin
    seq_ing_prof = '0;
    seq_ing_prof[0].range_log2 = 4'(RANGE_LOG2);
    seq_ing_prof[0].dec = DEC_1;
    seq_ing_prof[0].chirps = CHIRP_W'(CHIRPS);
  end

  // sequencer: grants every frame start a few cycles after its request, alternating the halves
  int grant_delay;
  logic half_q;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      grant_delay <= 0;
      half_q <= 1'b0;
      seq_ing_start_done <= 1'b0;
      seq_ing_start_rsp <= '0;
    end else begin
      seq_ing_start_done <= 1'b0;
      if (ing_seq_start_req) begin
        grant_delay <= $urandom_range(6, 2);
      end else if (grant_delay == 1) begin
        seq_ing_start_done <= 1'b1;
        seq_ing_start_rsp <= '{accept: 1'b1, slot: '0, half: half_q, reason: RSN_NONE};
        half_q <= ~half_q;
      end
      if (!ing_seq_start_req && grant_delay != 0) grant_delay <= grant_delay - 1;
    end
  end

  // source: frames of FRAME_BEATS beats back to back, each beat carrying its serial number in the
  // first sample of both halves. An ingress reset drops the rest of the frame being sent.
  int unsigned next_serial;
  int unsigned frame_base;
  int beat_index;
  bit restart;

  function automatic logic [AXIS_USER_W-1:0] beat_user(int index);
    int group;
    int chirp_instant;
    logic [AXIS_USER_W-1:0] user;
    group = index % 2;
    chirp_instant = (index / 2) % INSTANTS;
    user = '0;
    user[TUSER_GROUP] = 1'(group);
    user[TUSER_CHIRP_START] = group == 0 && chirp_instant == 0;
    user[TUSER_CHIRP_END] = group == 1 && chirp_instant == INSTANTS - 1;
    user[TUSER_FRAME_START] = index == 0;
    return user;
  endfunction

  function automatic logic [AXIS_DATA_W-1:0] beat_data(int unsigned serial);
    logic [AXIS_DATA_W-1:0] data;
    data = '0;
    data[31:0] = serial;
    data[AXIS_DATA_W/2+:32] = serial;
    return data;
  endfunction

  always @(posedge ing_clk or negedge raw_ing_rst_n_a) begin
    if (!raw_ing_rst_n_a) begin
      s_axis_tvalid <= 1'b0;
      restart = 1'b1;
    end else begin
      if (s_axis_tvalid && s_axis_tready) beat_index = beat_index + 1;
      if (restart || beat_index == FRAME_BEATS) begin
        frame_base = next_serial;
        next_serial += FRAME_BEATS;
        beat_index = 0;
        restart = 1'b0;
      end
      s_axis_tvalid <= 1'b1;
      s_axis_tdata <= beat_data(frame_base + beat_index);
      s_axis_tuser <= beat_user(beat_index);
    end
  end

  // core side: every frame opened on the capture stream takes the beats of one source frame in
  // order, each once, and closes good when all of them came, or aborted with INGRESS_RESET when an
  // ingress reset cut it
  bit open_q;
  bit await_first;
  bit expect_high;
  int unsigned open_first;
  int unsigned current;
  int frames_good;
  int frames_reset;
  int frames_other;
  int ingress_cuts;
  int ingress_logs;
  int beats_again;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q = 1'b0;
    end else begin
      if (ing_regs_err.valid && ing_regs_err.reason == RSN_INGRESS_RESET) ingress_logs++;
      if (ing_dfe_valid) begin
        case (ing_dfe_data.kind)
          KIND_SOF: begin
            expect_true(!open_q, "frame start inside an open frame");
            open_q = 1'b1;
            await_first = 1'b1;
          end
          KIND_DATA: begin
            int unsigned serial;
            serial = 32'(ing_dfe_data.smp[0]);
            expect_true(open_q, "data outside a frame");
            if (await_first) begin
              expect_true(!ing_dfe_data.chan[0] && serial % FRAME_BEATS == 0,
                          "a frame opens on a frame-start beat");
              frame_opened(serial);
              open_first = serial;
              current = serial;
              expect_high = 1'b1;
              await_first = 1'b0;
            end else if (expect_high) begin
              expect_true(ing_dfe_data.chan[0] && serial == current, "high half of the same beat");
              expect_high = 1'b0;
            end else begin
              if (serial <= current) beats_again++;
              expect_true(!ing_dfe_data.chan[0] && serial == current + 1, $sformatf(
                          "beat %0d presented where %0d was due (a beat twice or lost)", serial,
                          current + 1));
              current = serial;
              expect_high = 1'b1;
            end
          end
          KIND_EOF: begin
            expect_true(open_q, "frame end outside a frame");
            open_q = 1'b0;
            if (ing_dfe_data.status == FST_GOOD) begin
              frames_good++;
              expect_true(frames_reset == ingress_cuts, "frame cut by an ingress reset closed good");
              expect_true(!await_first && !expect_high && current == open_first + FRAME_BEATS - 1,
                          "good frame carries every beat");
            end else if (ing_dfe_data.reason == RSN_INGRESS_RESET) begin
              frames_reset++;
              expect_true(frames_reset <= ingress_cuts, "INGRESS_RESET abort without an ingress reset");
            end else begin
              frames_other++;
              expect_true(1'b0, $sformatf(
                          "frame %0d closed with reason %s, not INGRESS_RESET",
                          ing_dfe_data.tag.frame, ing_dfe_data.reason.name()));
            end
          end
          default: expect_true(1'b0, "capture kind");
        endcase
      end
    end
  end

  // tready against the raw resets
  bit tready_open;
  int tready_checks;
  int tready_drops;
  int tready_in_reset;

  always @(negedge raw_ing_rst_n_a or negedge raw_core_rst_n_a) tready_open = 1'b0;

  always @(posedge s_axis_tready) tready_open = 1'b1;

  always @(negedge s_axis_tready) begin
    tready_checks++;
    if (tready_open) tready_drops++;
    expect_true(!tready_open, "s_axis_tready fell outside reset after it had risen");
    tready_open = 1'b0;
  end

  always @(posedge ing_clk) begin
    if (!raw_ing_rst_n_a || !raw_core_rst_n_a) begin
      tready_checks++;
      if (s_axis_tready) tready_in_reset++;
      expect_true(!s_axis_tready, $sformatf(
                  "s_axis_tready high at an ing_clk edge with raw_ing_rst_n %b raw_core_rst_n %b",
                  raw_ing_rst_n_a, raw_core_rst_n_a));
    end
  end

  // Frame starts accepted at the port, in order. A core reset drops those the core side has not
  // opened yet. Those in flight at an ingress reset may or may not open.
  typedef struct {
    int unsigned serial;
    time         accepted_at;
    bit          in_flight_at_reset;
  } frame_start_t;

  frame_start_t accepted_starts[$];
  int starts_accepted;
  int starts_opened;
  int starts_dropped_core;
  int starts_dropped_ingress;
  int starts_lost;

  always @(posedge ing_clk) begin
    if (s_axis_tvalid && s_axis_tready && s_axis_tuser[TUSER_FRAME_START]) begin
      accepted_starts.push_back('{serial: s_axis_tdata[31:0], accepted_at: $time,
                                  in_flight_at_reset: 1'b0});
      starts_accepted++;
    end
  end

  always @(negedge raw_core_rst_n_a) begin
    starts_dropped_core += accepted_starts.size();
    accepted_starts.delete();
  end

  always @(negedge raw_ing_rst_n_a) begin
    foreach (accepted_starts[index]) accepted_starts[index].in_flight_at_reset = 1'b1;
  end

  function automatic void frame_opened(int unsigned serial);
    while (accepted_starts.size() != 0 && accepted_starts[0].serial != serial) begin
      if (accepted_starts[0].in_flight_at_reset) begin
        starts_dropped_ingress++;
      end else begin
        starts_lost++;
        expect_true(1'b0, $sformatf("frame start %0d accepted at %0t lost, frame %0d opened next",
                                    accepted_starts[0].serial, accepted_starts[0].accepted_at, serial));
      end
      void'(accepted_starts.pop_front());
    end
    expect_true(accepted_starts.size() != 0, $sformatf(
                "frame %0d opened without its start accepted since the last core reset", serial));
    if (accepted_starts.size() != 0) begin
      void'(accepted_starts.pop_front());
      starts_opened++;
    end
  endfunction

  // watchdog
  always @(posedge core_clk) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > WATCHDOG_CORE_CYCLES) begin
      $display("ingress_resets: watchdog after %0d core cycles", core_cycles);
      $display("ingress_resets: %0d checks, %0d failed", checks, failed + 1);
      $fatal(1, "ingress_resets watchdog");
    end
  end

  task automatic wait_open();
    int cycles;
    cycles = 0;
    while (!s_axis_tready && cycles < HANDSHAKE_CORE_CYCLES) begin
      @(posedge core_clk);
      cycles++;
    end
    expect_true(s_axis_tready, "s_axis_tready up after the reset handshake");
  endtask

  task automatic wait_frames(int frames);
    int target;
    target = frames_good + frames;
    while (frames_good < target && core_cycles < WATCHDOG_CORE_CYCLES) @(posedge core_clk);
  endtask

  // Flops that can sample what a reset of the other domain changes, directly or through the FIFO
  // port. Each takes the value of copy a or copy b at random, and both copies are set to it. The
  // storage of copy b follows copy a after a core reset.
  `define RESOLVE(path, index) \
    if (512'(u_a.path) != 512'(u_b.path)) differing++; \
    chosen[index] = $urandom_range(1) == 1 ? 512'(u_b.path) : 512'(u_a.path);

  int differing;
  logic [511:0] chosen[16];

  task automatic resolve_read_side();
    `RESOLVE(u_dut.u_frame.live_q, 0)
    `RESOLVE(u_dut.u_frame.pop_q, 1)
    `RESOLVE(u_dut.u_frame.pre_valid_q, 2)
    `RESOLVE(u_dut.u_frame.pre_user_q, 3)
    `RESOLVE(u_dut.u_frame.pre_data_q, 4)
    `RESOLVE(u_dut.u_frame.reset_pend_q, 5)
    `RESOLVE(u_dut.u_fifo.rd_ptr_bin_q, 6)
    `RESOLVE(u_dut.u_fifo.rd_ptr_gray_q, 7)
    `RESOLVE(u_dut.u_fifo.u_rd_peer_sync.stage1_q, 8)
    `RESOLVE(u_dut.u_fifo.u_rd_ptr_sync.stage1_q, 9)
    force u_a.u_dut.u_frame.live_q = chosen[0];
    force u_b.u_dut.u_frame.live_q = chosen[0];
    force u_a.u_dut.u_frame.pop_q = chosen[1];
    force u_b.u_dut.u_frame.pop_q = chosen[1];
    force u_a.u_dut.u_frame.pre_valid_q = chosen[2];
    force u_b.u_dut.u_frame.pre_valid_q = chosen[2];
    force u_a.u_dut.u_frame.pre_user_q = chosen[3];
    force u_b.u_dut.u_frame.pre_user_q = chosen[3];
    force u_a.u_dut.u_frame.pre_data_q = chosen[4];
    force u_b.u_dut.u_frame.pre_data_q = chosen[4];
    force u_a.u_dut.u_frame.reset_pend_q = chosen[5];
    force u_b.u_dut.u_frame.reset_pend_q = chosen[5];
    force u_a.u_dut.u_fifo.rd_ptr_bin_q = chosen[6];
    force u_b.u_dut.u_fifo.rd_ptr_bin_q = chosen[6];
    force u_a.u_dut.u_fifo.rd_ptr_gray_q = chosen[7];
    force u_b.u_dut.u_fifo.rd_ptr_gray_q = chosen[7];
    force u_a.u_dut.u_fifo.u_rd_peer_sync.stage1_q = chosen[8];
    force u_b.u_dut.u_fifo.u_rd_peer_sync.stage1_q = chosen[8];
    force u_a.u_dut.u_fifo.u_rd_ptr_sync.stage1_q = chosen[9];
    force u_b.u_dut.u_fifo.u_rd_ptr_sync.stage1_q = chosen[9];
    #1;
    release u_a.u_dut.u_frame.live_q;
    release u_b.u_dut.u_frame.live_q;
    release u_a.u_dut.u_frame.pop_q;
    release u_b.u_dut.u_frame.pop_q;
    release u_a.u_dut.u_frame.pre_valid_q;
    release u_b.u_dut.u_frame.pre_valid_q;
    release u_a.u_dut.u_frame.pre_user_q;
    release u_b.u_dut.u_frame.pre_user_q;
    release u_a.u_dut.u_frame.pre_data_q;
    release u_b.u_dut.u_frame.pre_data_q;
    release u_a.u_dut.u_frame.reset_pend_q;
    release u_b.u_dut.u_frame.reset_pend_q;
    release u_a.u_dut.u_fifo.rd_ptr_bin_q;
    release u_b.u_dut.u_fifo.rd_ptr_bin_q;
    release u_a.u_dut.u_fifo.rd_ptr_gray_q;
    release u_b.u_dut.u_fifo.rd_ptr_gray_q;
    release u_a.u_dut.u_fifo.u_rd_peer_sync.stage1_q;
    release u_b.u_dut.u_fifo.u_rd_peer_sync.stage1_q;
    release u_a.u_dut.u_fifo.u_rd_ptr_sync.stage1_q;
    release u_b.u_dut.u_fifo.u_rd_ptr_sync.stage1_q;
  endtask

  task automatic resolve_write_side();
    `RESOLVE(u_dut.ing_discard_q, 0)
    `RESOLVE(u_dut.u_fifo.wr_ptr_bin_q, 1)
    `RESOLVE(u_dut.u_fifo.wr_ptr_gray_q, 2)
    `RESOLVE(u_dut.u_fifo.u_wr_peer_sync.stage1_q, 3)
    `RESOLVE(u_dut.u_fifo.u_wr_ptr_sync.stage1_q, 4)
    chosen[5] = 512'(u_a.u_dut.u_fifo.memory[0]);
    chosen[6] = 512'(u_a.u_dut.u_fifo.memory[1]);
    chosen[7] = 512'(u_a.u_dut.u_fifo.memory[2]);
    chosen[8] = 512'(u_a.u_dut.u_fifo.memory[3]);
    chosen[9] = 512'(u_a.u_dut.u_fifo.memory[4]);
    chosen[10] = 512'(u_a.u_dut.u_fifo.memory[5]);
    chosen[11] = 512'(u_a.u_dut.u_fifo.memory[6]);
    chosen[12] = 512'(u_a.u_dut.u_fifo.memory[7]);
    force u_a.u_dut.ing_discard_q = chosen[0];
    force u_b.u_dut.ing_discard_q = chosen[0];
    force u_a.u_dut.u_fifo.wr_ptr_bin_q = chosen[1];
    force u_b.u_dut.u_fifo.wr_ptr_bin_q = chosen[1];
    force u_a.u_dut.u_fifo.wr_ptr_gray_q = chosen[2];
    force u_b.u_dut.u_fifo.wr_ptr_gray_q = chosen[2];
    force u_a.u_dut.u_fifo.u_wr_peer_sync.stage1_q = chosen[3];
    force u_b.u_dut.u_fifo.u_wr_peer_sync.stage1_q = chosen[3];
    force u_a.u_dut.u_fifo.u_wr_ptr_sync.stage1_q = chosen[4];
    force u_b.u_dut.u_fifo.u_wr_ptr_sync.stage1_q = chosen[4];
    force u_b.u_dut.u_fifo.memory[0] = chosen[5];
    force u_b.u_dut.u_fifo.memory[1] = chosen[6];
    force u_b.u_dut.u_fifo.memory[2] = chosen[7];
    force u_b.u_dut.u_fifo.memory[3] = chosen[8];
    force u_b.u_dut.u_fifo.memory[4] = chosen[9];
    force u_b.u_dut.u_fifo.memory[5] = chosen[10];
    force u_b.u_dut.u_fifo.memory[6] = chosen[11];
    force u_b.u_dut.u_fifo.memory[7] = chosen[12];
    #1;
    release u_a.u_dut.ing_discard_q;
    release u_b.u_dut.ing_discard_q;
    release u_a.u_dut.u_fifo.wr_ptr_bin_q;
    release u_b.u_dut.u_fifo.wr_ptr_bin_q;
    release u_a.u_dut.u_fifo.wr_ptr_gray_q;
    release u_b.u_dut.u_fifo.wr_ptr_gray_q;
    release u_a.u_dut.u_fifo.u_wr_peer_sync.stage1_q;
    release u_b.u_dut.u_fifo.u_wr_peer_sync.stage1_q;
    release u_a.u_dut.u_fifo.u_wr_ptr_sync.stage1_q;
    release u_b.u_dut.u_fifo.u_wr_ptr_sync.stage1_q;
    release u_b.u_dut.u_fifo.memory[0];
    release u_b.u_dut.u_fifo.memory[1];
    release u_b.u_dut.u_fifo.memory[2];
    release u_b.u_dut.u_fifo.memory[3];
    release u_b.u_dut.u_fifo.memory[4];
    release u_b.u_dut.u_fifo.memory[5];
    release u_b.u_dut.u_fifo.memory[6];
    release u_b.u_dut.u_fifo.memory[7];
  endtask

  // ingress reset on a core_clk edge of a frame that the core side has open
  int ingress_resets;
  int core_resets;

  task automatic ingress_reset();
    int after;
    int logs;
    time edge_at;
    after = $urandom_range(FRAME_BEATS - 8, 4);
    while (!(open_q && !await_first && open_first == frame_base && beat_index >= after)) begin
      @(posedge ing_clk);
    end
    do begin
      @(posedge core_clk);
      edge_at = $time + CORE_PERIOD_PS;
    end while (edge_at % ING_HALF_PS < 4 || edge_at % ING_HALF_PS > ING_HALF_PS - 4);
    logs = ingress_logs;
    #(CORE_PERIOD_PS - 1) raw_ing_rst_n_b = 1'b0;
    #2 raw_ing_rst_n_a = 1'b0;
    ingress_resets++;
    ingress_cuts++;
    #1 resolve_read_side();
    #($urandom_range(40000, 100));
    raw_ing_rst_n_a = 1'b1;
    raw_ing_rst_n_b = 1'b1;
    wait_open();
    wait_frames(2);
    expect_true(frames_reset == ingress_cuts, "frame cut by the ingress reset aborted with INGRESS_RESET");
    expect_true(ingress_logs == logs + 1, "ingress reset logged once as INGRESS_RESET");
  endtask

  // core reset on an ing_clk edge at a random instant; the core side starts again from its reset
  // values
  task automatic core_reset();
    time edge_at;
    #($urandom_range(200000, 1000));
    do begin
      @(posedge ing_clk);
      edge_at = $time + 2 * ING_HALF_PS;
    end while ((edge_at - CORE_LOW_PS) % CORE_PERIOD_PS < 4 ||
               (edge_at - CORE_LOW_PS) % CORE_PERIOD_PS > CORE_PERIOD_PS - 4);
    #(2 * ING_HALF_PS - 1) raw_core_rst_n_b = 1'b0;
    #2 raw_core_rst_n_a = 1'b0;
    core_resets++;
    #1 resolve_write_side();
    #($urandom_range(20000, 100));
    raw_core_rst_n_a = 1'b1;
    raw_core_rst_n_b = 1'b1;
    wait_open();
    wait_frames(2);
  endtask

  // Short core reset at a random phase of both clocks, from 1 ps to four core_clk periods, the
  // same raw reset on both copies. Both of its edges are kept 4 ps or more from every clock edge,
  // so no flop needs resolving.
  int short_resets;
  int short_across_edge;

  function automatic bit near_clock_edge(time at);
    time ing_phase;
    time core_phase;
    ing_phase = at % ING_HALF_PS;
    core_phase = at % CORE_PERIOD_PS;
    return ing_phase < 4 || ing_phase > ING_HALF_PS - 4 || core_phase < 4 ||
        core_phase > CORE_PERIOD_PS - 4 || (core_phase > CORE_LOW_PS - 4 &&
        core_phase < CORE_LOW_PS + 4);
  endfunction

  task automatic short_core_reset();
    time start_at;
    time hold;
    time next_ing_edge;
    #($urandom_range(200000, 1000));
    do begin
      start_at = $time + $urandom_range(2 * ING_HALF_PS, 1);
      hold = $urandom_range(SHORT_RESET_MAX_PS, 1);
    end while (near_clock_edge(start_at) || near_clock_edge(start_at + hold));
    next_ing_edge = start_at + (2 * ING_HALF_PS - (start_at + ING_HALF_PS) % (2 * ING_HALF_PS));
    #(start_at - $time);
    raw_core_rst_n_a = 1'b0;
    raw_core_rst_n_b = 1'b0;
    short_resets++;
    if (next_ing_edge < start_at + hold) short_across_edge++;
    #(hold);
    raw_core_rst_n_a = 1'b1;
    raw_core_rst_n_b = 1'b1;
    wait_open();
    wait_frames(2);
  endtask

  initial begin
    raw_ing_rst_n_a = 1'b1;
    raw_ing_rst_n_b = 1'b1;
    raw_core_rst_n_a = 1'b1;
    raw_core_rst_n_b = 1'b1;
    next_serial = 0;
    differing = 0;
    checks = 0;
    failed = 0;
    core_cycles = 0;
    frames_good = 0;
    frames_reset = 0;
    frames_other = 0;
    ingress_resets = 0;
    core_resets = 0;
    ingress_cuts = 0;
    ingress_logs = 0;
    beats_again = 0;
    beat_index = 0;
    frame_base = 0;
    tready_open = 1'b0;
    tready_checks = 0;
    tready_drops = 0;
    tready_in_reset = 0;
    starts_lost = 0;
    starts_accepted = 0;
    starts_opened = 0;
    starts_dropped_core = 0;
    starts_dropped_ingress = 0;
    short_resets = 0;
    short_across_edge = 0;
    #1;
    raw_ing_rst_n_a = 1'b0;
    raw_ing_rst_n_b = 1'b0;
    raw_core_rst_n_a = 1'b0;
    raw_core_rst_n_b = 1'b0;
    #20000;
    raw_ing_rst_n_a = 1'b1;
    raw_ing_rst_n_b = 1'b1;
    raw_core_rst_n_a = 1'b1;
    raw_core_rst_n_b = 1'b1;
    wait_open();
    wait_frames(2);
    for (int event_index = 0; event_index < RESET_EVENTS; event_index++) begin
      if (event_index % SHORT_RESET_EVERY == SHORT_RESET_EVERY - 1) short_core_reset();
      else if ($urandom_range(3) == 0) core_reset();
      else ingress_reset();
    end
    wait_frames(3);
    expect_true(frames_reset == ingress_cuts, "one INGRESS_RESET abort per ingress reset");
    expect_true(frames_other == 0, "no abort with another reason");
    expect_true(beats_again == 0, "no beat presented again");
    expect_true(ingress_resets > 200 && core_resets > 50 && frames_good > 600, "resets and frames exercised");
    expect_true(short_resets >= SHORT_RESET_MIN && short_across_edge >= SHORT_EDGE_MIN &&
                short_resets - short_across_edge >= SHORT_EDGE_MIN, "short core resets exercised");
    expect_true(starts_opened > 600, "accepted frame starts followed to the core side");
    $display("ingress_resets: %0d ingress resets in mid-frame, %0d core resets", ingress_resets,
             core_resets);
    $display("ingress_resets: %0d short core resets, %0d of them across an ing_clk edge",
             short_resets, short_across_edge);
    $display("ingress_resets: %0d tready checks, %0d high in reset, %0d falls outside reset",
             tready_checks, tready_in_reset, tready_drops);
    $display("ingress_resets: %0d frame starts accepted, %0d opened in order, %0d lost", starts_accepted,
             starts_opened, starts_lost);
    $display("ingress_resets: %0d frame starts dropped by a core reset, %0d %s", starts_dropped_core,
             starts_dropped_ingress, "in flight at an ingress reset and never opened");
    $display("ingress_resets: %0d frames good, %0d aborted INGRESS_RESET, %0d closed otherwise",
             frames_good, frames_reset, frames_other);
    $display("ingress_resets: %0d beats presented again", beats_again);
    $display("ingress_resets: %0d flops resolved differently by the two copies", differing);
    $display("ingress_resets: %0d core cycles", core_cycles);
    $display("ingress_resets: %0d checks, %0d failed", checks, failed);
    if (failed != 0 || checks == 0) $fatal(1, "ingress_resets failed");
    $finish;
  end

endmodule
