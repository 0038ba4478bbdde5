module prim_fifo_tb;

  localparam int DATA_W = 32;
  localparam int DEPTH_LOG2 = 3;
  localparam time SLOW_HALF_PS = 3125;
  localparam time FAST_LOW_PS = 870;
  localparam time FAST_HIGH_PS = 869;
  localparam int RESET_EVENTS = 90;
  localparam int HANDSHAKE_CYCLES = 24;
  localparam int CLOSE_EDGES = 4;
  localparam int WATCHDOG_CYCLES = 400000;

  logic wclk;
  logic rclk;
  logic raw_wrst_n;
  logic raw_rrst_n;
  logic wrst_n;
  logic rrst_n;
  logic wr_valid;
  logic wr_ready;
  logic [DATA_W-1:0] wr_data;
  logic wr_side_ready;
  logic rd_valid;
  logic rd_ready;
  logic [DATA_W-1:0] rd_data;
  logic rd_side_ready;

  typedef struct {
    logic [DATA_W-1:0] data;
    bit first;
    int closes;
  } entry_t;

  entry_t expected[$];
  logic [DATA_W-1:0] next_value;
  logic [DATA_W-1:0] last_read;
  bit wr_session_first;
  bit rd_fresh;
  int rd_closes;
  int wr_edges_in_read_reset;
  int rd_edges_in_write_reset;
  time longest_handshake_ps;
  bit producing;
  bit wr_first_cycle;
  bit rd_first_cycle;
  int pushed;
  int popped;
  int flushed;
  int checks;
  int failed;
  int write_resets;
  int read_resets;
  int both_resets;
  int short_resets;
  int wclk_cycles;
  bit swapped;
  string name;
  time wclk_low_ps;
  time wclk_high_ps;
  time rclk_low_ps;
  time rclk_high_ps;
  int write_percent;
  int read_percent;
  int full_cycles;

  // write 160 MHz and read 575 MHz, or the reverse with +swap_clocks
  initial begin
    swapped = $test$plusargs("swap_clocks");
    name = swapped ? "prim_fifo_swapped" : "prim_fifo";
    wclk_low_ps = swapped ? FAST_LOW_PS : SLOW_HALF_PS;
    wclk_high_ps = swapped ? FAST_HIGH_PS : SLOW_HALF_PS;
    rclk_low_ps = swapped ? SLOW_HALF_PS : FAST_LOW_PS;
    rclk_high_ps = swapped ? SLOW_HALF_PS : FAST_HIGH_PS;
    wclk = 1'b0;
    rclk = 1'b0;
    fork
      forever begin
        #wclk_low_ps wclk = 1'b1;
        #wclk_high_ps wclk = 1'b0;
      end
      forever begin
        #rclk_low_ps rclk = 1'b1;
        #rclk_high_ps rclk = 1'b0;
      end
    join
  end

  prs_rst_sync u_wrst_sync (
      .clk      (wclk),
      .rst_in_n (raw_wrst_n),
      .rst_out_n(wrst_n)
  );

  prs_rst_sync u_rrst_sync (
      .clk      (rclk),
      .rst_in_n (raw_rrst_n),
      .rst_out_n(rrst_n)
  );

  prs_async_fifo #(
      .DATA_W    (DATA_W),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .wclk         (wclk),
      .wrst_n       (wrst_n),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_side_ready(wr_side_ready),
      .rclk         (rclk),
      .rrst_n       (rrst_n),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_side_ready(rd_side_ready)
  );

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      failed++;
      if (failed <= 20) $display("FAIL %s at %0t", what, $time);
    end
  endfunction

  // A word pushed after the read side last closed and first in its write session starts what the
  // read side may take after that close; words before it were cut by a reset.
  function automatic void record_write(logic [DATA_W-1:0] data);
    expected.push_back('{data: data, first: wr_session_first, closes: rd_closes});
    pushed++;
    next_value = next_value + 1;
  endfunction

  function automatic void record_read(logic [DATA_W-1:0] data);
    int found;
    popped++;
    last_read = data;
    found = -1;
    for (int index = 0; index < expected.size(); index++) begin
      if (expected[index].data == data) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      expect_true(1'b0, "read of a word not written or already read");
    end else if (rd_fresh) begin
      expect_true(expected[found].first && expected[found].closes == rd_closes,
                  "first read after a close starts a write session begun after it");
    end else begin
      expect_true(found == 0, "read data and order");
    end
    if (found >= 0) begin
      flushed += found;
      for (int index = 0; index <= found; index++) void'(expected.pop_front());
    end
  endfunction

  // producer: offers a beat in every cycle of its own reset and right after it
  always @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wr_valid <= producing;
      wr_data <= next_value;
      wr_first_cycle <= 1'b1;
      wr_session_first <= 1'b1;
    end else begin
      wclk_cycles <= wclk_cycles + 1;
      if (wr_first_cycle) expect_true(!wr_ready, "write accepted in the first cycle after reset");
      wr_first_cycle <= 1'b0;
      if (wr_edges_in_read_reset >= CLOSE_EDGES) begin
        expect_true(!wr_ready, "write ready late in a read reset");
      end
      if (wr_valid && !wr_ready && wr_side_ready) full_cycles <= full_cycles + 1;
      if (!wr_side_ready) begin
        wr_session_first <= 1'b1;
      end else if (wr_valid && wr_ready) begin
        wr_session_first <= 1'b0;
      end
      if (wr_valid && wr_ready) begin
        record_write(wr_data);
        wr_valid <= producing && $urandom_range(99) < write_percent;
      end else if (!wr_valid) begin
        wr_valid <= producing && $urandom_range(99) < write_percent;
      end
      wr_data <= next_value;
    end
  end

  // consumer: ready in every cycle of its own reset and right after it
  always @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rd_ready <= 1'b1;
      rd_first_cycle <= 1'b1;
      rd_fresh <= 1'b1;
    end else begin
      if (rd_first_cycle) expect_true(!rd_valid, "read valid in the first cycle after reset");
      rd_first_cycle <= 1'b0;
      if (rd_edges_in_write_reset >= CLOSE_EDGES) begin
        expect_true(!rd_valid, "read valid late in a write reset");
      end
      if (!rd_side_ready) begin
        rd_fresh <= 1'b1;
      end else if (rd_valid && rd_ready) begin
        record_read(rd_data);
        rd_fresh <= 1'b0;
      end
      rd_ready <= $urandom_range(99) < read_percent;
    end
  end

  always @(negedge rd_side_ready) rd_closes <= rd_closes + 1;

  // edges of each side during the other side's reset
  always @(posedge wclk or negedge rrst_n) begin
    if (!rrst_n) wr_edges_in_read_reset <= wr_edges_in_read_reset + 1;
    else wr_edges_in_read_reset <= 0;
  end

  always @(posedge rclk or negedge wrst_n) begin
    if (!wrst_n) rd_edges_in_write_reset <= rd_edges_in_write_reset + 1;
    else rd_edges_in_write_reset <= 0;
  end

  task automatic off_edge();
    while ($time % (wclk_low_ps + wclk_high_ps) == 0 ||
           $time % (wclk_low_ps + wclk_high_ps) == wclk_low_ps ||
           $time % (rclk_low_ps + rclk_high_ps) == 0 ||
           $time % (rclk_low_ps + rclk_high_ps) == rclk_low_ps) begin
      #1;
    end
  endtask

  // a reset closes its own side at once and the other side through a synchronizer
  task automatic assert_reset(bit write_side, bit read_side);
    off_edge();
    if (write_side) raw_wrst_n = 1'b0;
    if (read_side) raw_rrst_n = 1'b0;
    #1;
    expect_true(!(write_side && wrst_n) && !(read_side && rrst_n), "reset asserted at once");
    expect_true(!(write_side && wr_side_ready) && !(read_side && rd_side_ready),
                "own side closed on its reset");
  endtask

  // the synchronized reset is released at the second edge after the raw release
  task automatic release_write();
    off_edge();
    raw_wrst_n = 1'b1;
    @(posedge wclk);
    #1 expect_true(!wrst_n, "write reset held after one edge");
    @(posedge wclk);
    #1 expect_true(wrst_n, "write reset released after two edges");
  endtask

  task automatic release_read();
    off_edge();
    raw_rrst_n = 1'b1;
    @(posedge rclk);
    #1 expect_true(!rrst_n, "read reset held after one edge");
    @(posedge rclk);
    #1 expect_true(rrst_n, "read reset released after two edges");
  endtask

  task automatic check_handshake();
    time start;
    start = $time;
    while (!(wr_side_ready && rd_side_ready) &&
           $time - start < HANDSHAKE_CYCLES * (wclk_low_ps + wclk_high_ps + rclk_low_ps + rclk_high_ps)) begin
      @(posedge wclk or posedge rclk);
    end
    expect_true(wr_side_ready && rd_side_ready, "handshake completed within 24 cycles of each clock");
    if ($time - start > longest_handshake_ps) longest_handshake_ps = $time - start;
  endtask

  initial begin
    int  kind;
    time duration;
    // a falling edge at power-up, so that every asynchronous reset takes effect
    raw_wrst_n = 1'b1;
    raw_rrst_n = 1'b1;
    #1;
    raw_wrst_n = 1'b0;
    raw_rrst_n = 1'b0;
    producing = 1'b1;
    next_value = 32'h1000_0000;
    pushed = 0;
    popped = 0;
    flushed = 0;
    checks = 0;
    failed = 0;
    write_resets = 0;
    read_resets = 0;
    both_resets = 0;
    short_resets = 0;
    wclk_cycles = 0;
    full_cycles = 0;
    rd_closes = 0;
    wr_edges_in_read_reset = 0;
    rd_edges_in_write_reset = 0;
    longest_handshake_ps = 0;
    write_percent = 70;
    read_percent = 60;

    #20000;
    fork
      release_write();
      begin
        #($urandom_range(5000, 1));
        release_read();
      end
    join
    check_handshake();

    // traffic, then one reset in mid-traffic
    for (int event_index = 0; event_index < RESET_EVENTS; event_index++) begin
      // random rates per phase, from a starved to a full FIFO
      write_percent = $urandom_range(100, 20);
      read_percent  = $urandom_range(2) == 0 ? 5 : $urandom_range(100, 20);
      #($urandom_range(6000000, 1000000));
      kind = $urandom_range(2);
      if ($urandom_range(99) < 40) begin
        duration = time'($urandom_range(3000, 100));
      end else begin
        duration = time'($urandom_range(60000, 7000));
      end
      if (duration < 2 * SLOW_HALF_PS) short_resets++;
      case (kind)
        0: begin
          write_resets++;
          assert_reset(1'b1, 1'b0);
          #duration;
          release_write();
        end
        1: begin
          read_resets++;
          assert_reset(1'b0, 1'b1);
          #duration;
          release_read();
        end
        default: begin
          both_resets++;
          assert_reset(1'b1, 1'b1);
          fork
            begin
              #duration;
              release_write();
            end
            begin
              #($urandom_range(60000, 100));
              release_read();
            end
          join
        end
      endcase
      check_handshake();
    end

    // traffic after the last reset, then drain
    #2000000;
    producing = 1'b0;
    read_percent = 100;
    #2000000;
    expect_true(last_read == next_value - 1, "every word after the last reset read");
    flushed += expected.size();
    expect_true(pushed == popped + flushed, "beat count");
    expect_true(
        popped > 10000 && full_cycles > 1000 && write_resets > 10 && read_resets > 10 && both_resets > 10 &&
                short_resets > 10,
        "traffic and resets exercised");
    $display("%s: %0d written, %0d read, %0d lost to resets, %0d cycles full", name, pushed,
             popped, flushed, full_cycles);
    $display("%s: resets %0d write, %0d read, %0d both, %0d shorter than a slow cycle", name,
             write_resets, read_resets, both_resets, short_resets);
    $display("%s: longest handshake after a release %0d ps", name, longest_handshake_ps);
    $display("%s: %0d checks, %0d failed", name, checks, failed);
    if (failed != 0 || checks == 0) $fatal(1, "prim_fifo failed");
    $finish;
  end

  // watchdog
  always @(posedge wclk) begin
    if (wclk_cycles > WATCHDOG_CYCLES) begin
      $display("%s: watchdog after %0d write clock cycles", name, wclk_cycles);
      $display("%s: %0d checks, %0d failed", name, checks, failed + 1);
      $fatal(1, "prim_fifo watchdog");
    end
  end

endmodule
