module prim_ram_tb;


  localparam int AGENTS = 7;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic [AGENTS-1:0] done;
  int checks[AGENTS];
  int failed[AGENTS];
  int cycles;
  int total_checks;
  int total_failed;
  int mapping_checks;

  // 575 MHz
  initial begin
    clk = 1'b0;
    forever begin
      #870 clk = 1'b1;
      #869 clk = 1'b0;
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #100 rst_n = 1'b1;
  end

  // flop mapping, one macro, macros tiled in depth and width
  prim_ram_1p_agent #(
      .DEPTH (64),
      .DATA_W(32)
  ) u_1p_flop (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .checks(checks[0]),
      .failed(failed[0])
  );

  prim_ram_1p_agent #(
      .DEPTH (2048),
      .DATA_W(32)
  ) u_1p_2048x32 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .checks(checks[1]),
      .failed(failed[1])
  );

  prim_ram_1p_agent #(
      .DEPTH (8192),
      .DATA_W(54)
  ) u_1p_8192x54 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .checks(checks[2]),
      .failed(failed[2])
  );

  prim_ram_1p_agent #(
      .DEPTH (100),
      .DATA_W(61)
  ) u_1p_100x61 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .checks(checks[3]),
      .failed(failed[3])
  );

  prim_ram_1r1w_agent #(
      .DEPTH (64),
      .DATA_W(32)
  ) u_1r1w_flop (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .checks(checks[4]),
      .failed(failed[4])
  );

  prim_ram_1r1w_agent #(
      .DEPTH (1024),
      .DATA_W(54)
  ) u_1r1w_1024x54 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[5]),
      .checks(checks[5]),
      .failed(failed[5])
  );

  prim_ram_1r1w_agent #(
      .DEPTH (200),
      .DATA_W(100)
  ) u_1r1w_200x100 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[6]),
      .checks(checks[6]),
      .failed(failed[6])
  );

  // macro mapping, a different choice does not elaborate
  initial begin
    mapping_checks = 0;
    mapping_checks += int'($bits(
        u_1p_2048x32.u_dut.g_macro.g_row[0].g_column[0].g_2048x39.u_macro.rd_out
    ) == 39);
    mapping_checks += int'($bits(
        u_1p_8192x54.u_dut.g_macro.g_row[3].g_column[1].g_2048x39.u_macro.rd_out
    ) == 39);
    mapping_checks += int'($bits(
        u_1p_100x61.u_dut.g_macro.g_row[1].g_column[2].g_64x25.u_macro.rd_out
    ) == 25);
    mapping_checks += int'($bits(
        u_1r1w_1024x54.u_dut.g_macro.g_row[7].g_column[0].g_128x64.u_macro.rdata_out
    ) == 64);
    mapping_checks += int'($bits(
        u_1r1w_200x100.u_dut.g_macro.g_row[1].g_column[1].g_128x64.u_macro.rdata_out
    ) == 64);
    mapping_checks += int'($bits(u_1p_flop.u_dut.g_flop.u_core.rdata) == 39);
    mapping_checks += int'($bits(u_1r1w_flop.u_dut.g_flop.u_core.rdata) == 39);
  end

  // watchdog
  initial begin
    cycles = 0;
    while (!(&done) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    begin
      total_checks = 0;
      total_failed = 0;
      for (int agent = 0; agent < AGENTS; agent++) begin
        total_checks += checks[agent];
        total_failed += failed[agent];
      end
      total_checks += 7;
      total_failed += 7 - mapping_checks;
      if (!(&done)) begin
        $display("FAIL watchdog after %0d cycles, done %b", cycles, done);
        total_failed++;
      end
      $display("prim_ram: %0d checks, %0d failed", total_checks, total_failed);
      if (total_failed != 0 || total_checks == 0) $fatal(1, "prim_ram failed");
      $finish;
    end
  end

endmodule
