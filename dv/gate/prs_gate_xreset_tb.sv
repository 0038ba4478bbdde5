`timescale 1ps / 1ps

module prs_gate_xreset_tb;

  localparam integer CorePeriod = 1739;
  localparam integer IngPeriod = 6250;
  localparam integer RunCycles = 200;

  reg core_clk = 1'b0;
  reg ing_clk = 1'b0;
  reg core_rst_n = 1'b1;
  reg ing_rst_n = 1'b1;
  reg checking = 1'b0;
  reg [8*24-1:0] phase = "power-up";
  integer unknown = 0;
  integer samples = 0;
  integer phases = 0;
  wire ing_present;

  always #(CorePeriod / 2) core_clk = ~core_clk;

  // ingress edges offset from the core edges
  initial begin
    #(IngPeriod / 3);
    forever #(IngPeriod / 2) ing_clk = ~ing_clk;
  end

  prs_gate_harness harness (
      .ing_clk(ing_clk),
      .ing_rst_n(ing_rst_n),
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .ing_present(ing_present)
  );

  // sample between edges of either clock
  always @(negedge core_clk) if (checking) harness.check(phase, unknown, samples);
  always @(negedge ing_clk) if (checking && ing_present) harness.check(phase, unknown, samples);

  task automatic start_phase(input reg [8*24-1:0] name);
    if (checking) harness.show(phase);
    phase  = name;
    phases = phases + 1;
    harness.new_phase;
  endtask

  // resets asserted between clock edges, as an asynchronous source would
  task automatic core_wait(input integer cycles);
    repeat (cycles) @(posedge core_clk);
    #(CorePeriod / 3);
  endtask

  initial begin
    // power-up: clocks run with every flop unknown, then both resets are asserted
    checking = 1'b0;
    core_wait(4);
    core_rst_n = 1'b0;
    ing_rst_n  = 1'b0;
    core_wait(2);
    start_phase("power-up, in reset");
    checking = 1'b1;
    core_wait(24);

    // release, ingress first
    start_phase("power-up release");
    ing_rst_n = 1'b1;
    core_wait(3);
    core_rst_n = 1'b1;
    core_wait(RunCycles);

    // core domain alone
    start_phase("core reset alone");
    core_rst_n = 1'b0;
    core_wait(16);
    start_phase("core reset release");
    core_rst_n = 1'b1;
    core_wait(RunCycles);

    // ingress domain alone
    if (ing_present) begin
      start_phase("ingress reset alone");
      ing_rst_n = 1'b0;
      core_wait(16);
      start_phase("ingress reset release");
      ing_rst_n = 1'b1;
      core_wait(RunCycles);
    end

    harness.show(phase);
    checking = 1'b0;
    $display("xreset: %0d phases, %0d output samples, %0d unknown", phases, samples, unknown);
    if (unknown == 0 && samples > 0) $display("xreset: passed");
    else $display("xreset: FAILED");
    $finish;
  end

endmodule
