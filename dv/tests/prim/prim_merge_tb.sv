module prim_merge_tb;

  localparam int RAMS = 40;
  localparam int INFO_W = 12;
  localparam int COUNT_W = 7;
  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic [RAMS-1:0] ram_corr;
  logic [RAMS-1:0] ram_uncorr;
  logic [RAMS-1:0][INFO_W-1:0] ram_info;
  logic evt_corr;
  logic evt_uncorr;
  logic [INFO_W-1:0] evt_info;
  logic [COUNT_W-1:0] evt_corr_count;
  logic [COUNT_W-1:0] evt_uncorr_count;

  prs_ecc_merge #(
      .RAMS   (RAMS),
      .INFO_W (INFO_W),
      .COUNT_W(COUNT_W)
  ) u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .ram_corr        (ram_corr),
      .ram_uncorr      (ram_uncorr),
      .ram_info        (ram_info),
      .evt_corr        (evt_corr),
      .evt_uncorr      (evt_uncorr),
      .evt_info        (evt_info),
      .evt_corr_count  (evt_corr_count),
      .evt_uncorr_count(evt_uncorr_count)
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
  int corr_total = 0;
  int uncorr_total = 0;
  int counted_corr = 0;
  int counted_uncorr = 0;
  int busy_cycles = 0;

  task automatic expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures < 20) $display("FAIL: %s", what);
    end
  endtask

  // expected report of one cycle: the counts, and the lowest uncorrectable ram or else the lowest
  // corrected one, where a ram with both flags is uncorrectable
  typedef struct {
    int corr;
    int uncorr;
    int first;
  } expect_t;

  function automatic expect_t reference(input logic [RAMS-1:0] corr, input logic [RAMS-1:0] uncorr);
    expect_t e;
    int uncorr_rams[$];
    int corr_rams[$];
    for (int ram = 0; ram < RAMS; ram++) begin
      if (uncorr[ram]) uncorr_rams.push_back(ram);
      else if (corr[ram]) corr_rams.push_back(ram);
    end
    e.corr = corr_rams.size();
    e.uncorr = uncorr_rams.size();
    e.first = uncorr_rams.size() != 0 ? uncorr_rams[0] : (corr_rams.size() != 0 ? corr_rams[0] : -1);
    return e;
  endfunction

  // the report of a cycle appears two cycles later
  localparam int LATENCY = 2;

  initial begin
    expect_t want;
    expect_t pending[$];
    logic [INFO_W-1:0] pending_info[$];
    rst_n = 1'b0;
    ram_corr = '0;
    ram_uncorr = '0;
    ram_info = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES + LATENCY; cycle++) begin
      // density from none to every ram at once, so that many reports meet in one cycle
      int density;
      density = (cycle / 500) % 5;
      for (int ram = 0; ram < RAMS; ram++) begin
        ram_corr[ram] = cycle < CYCLES && (density == 4 ? 1'b1 : ($urandom_range(0, 15) < density));
        ram_uncorr[ram] = cycle < CYCLES &&
            (density == 4 ? ($urandom_range(0, 1) == 1) : ($urandom_range(0, 31) < density));
        ram_info[ram] = INFO_W'($urandom);
      end
      want = reference(ram_corr, ram_uncorr);
      pending.push_back(want);
      pending_info.push_back(want.first >= 0 ? ram_info[want.first] : '0);
      corr_total += want.corr;
      uncorr_total += want.uncorr;
      if (want.corr + want.uncorr > 1) busy_cycles++;
      @(posedge clk);
      #1;
      if (pending.size() >= LATENCY) begin
        expect_t seen;
        logic [INFO_W-1:0] seen_info;
        seen = pending.pop_front();
        seen_info = pending_info.pop_front();
        expect_true(evt_corr_count == COUNT_W'(seen.corr),
                    $sformatf("cycle %0d: corrected count %0d, expected %0d", cycle, evt_corr_count, seen.corr));
        expect_true(evt_uncorr_count == COUNT_W'(seen.uncorr),
                    $sformatf("cycle %0d: uncorrectable count %0d, expected %0d", cycle, evt_uncorr_count,
                              seen.uncorr));
        expect_true(evt_corr == (seen.corr != 0) && evt_uncorr == (seen.uncorr != 0),
                    $sformatf("cycle %0d: event flags", cycle));
        if (seen.first >= 0) begin
          expect_true(evt_info == seen_info, $sformatf("cycle %0d: report names ram %0d", cycle, seen.first));
        end
        counted_corr += int'(evt_corr_count);
        counted_uncorr += int'(evt_uncorr_count);
      end
    end
    repeat (LATENCY - 1) begin
      @(posedge clk);
      #1;
      counted_corr += int'(evt_corr_count);
      counted_uncorr += int'(evt_uncorr_count);
    end

    expect_true(counted_corr == corr_total && counted_uncorr == uncorr_total, "totals over the run");
    expect_true(busy_cycles > 1000, "many cycles with several reports");
    $display("prim merge: %0d corrected and %0d uncorrectable reads, %0d cycles with several, %0d checks, %0d failures",
             corr_total, uncorr_total, busy_cycles, checks, failures);
    if (failures != 0) $fatal(1, "prim merge: FAIL");
    $display("prim merge: PASS");
    $finish;
  end

endmodule
