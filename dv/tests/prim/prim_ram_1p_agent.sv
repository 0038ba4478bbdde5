module prim_ram_1p_agent #(
    parameter int DEPTH      = 64,
    parameter int DATA_W     = 32,
    parameter int OPERATIONS = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   checks,
    output int   failed
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef enum int {
    CLEAN,
    SINGLE,
    DOUBLE
  } word_state_e;

  logic req;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic [DATA_W-1:0] rdata;
  logic ecc_corr;
  logic ecc_uncorr;
  logic [ADDR_W-1:0] ecc_addr;
  logic inj_arm;
  logic inj_double;
  logic inj_done;

  prs_ram_1p #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .we        (we),
      .addr      (addr),
      .wdata     (wdata),
      .rdata     (rdata),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr),
      .ecc_addr  (ecc_addr),
      .inj_arm   (inj_arm),
      .inj_double(inj_double),
      .inj_done  (inj_done)
  );

  logic [DATA_W-1:0] reference[DEPTH];
  word_state_e state[DEPTH];

  // requests the DUT sampled at the last edge
  logic pending_read;
  logic [ADDR_W-1:0] pending_addr;
  logic [DATA_W-1:0] pending_data;
  word_state_e pending_state;
  logic pending_inject;
  bit injected_this_arm;
  int arm_hold;
  int injections;
  int corrected_reads;
  int uncorrectable_reads;

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i++) value[i] = 1'($urandom_range(1));
    return value;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(1) == 0) return ADDR_W'($urandom_range(DEPTH < 16 ? DEPTH - 1 : 15));
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  task automatic expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      failed++;
      if (failed <= 10) begin
        $display(
            "FAIL prs_ram_1p %0dx%0d: %s at %0t (read %0b addr %0h data %h expected %h corr %0b uncorr %0b)",
            DEPTH, DATA_W, what, $time, pending_read, pending_addr, rdata, pending_data, ecc_corr,
            ecc_uncorr);
      end
    end
  endtask

  // check the outputs that belong to the request sampled at the previous edge
  task automatic check_outputs();
    expect_true(inj_done == pending_inject, "inj_done");
    if (pending_read) begin
      case (pending_state)
        CLEAN: expect_true(rdata == pending_data && !ecc_corr && !ecc_uncorr, "clean read");
        SINGLE: begin
          expect_true(rdata == pending_data && ecc_corr && !ecc_uncorr, "corrected read");
          corrected_reads++;
        end
        default: begin
          expect_true(!ecc_corr && ecc_uncorr, "uncorrectable read");
          uncorrectable_reads++;
        end
      endcase
      if (pending_state != CLEAN) expect_true(ecc_addr == pending_addr, "ecc_addr");
    end else begin
      expect_true(!ecc_corr && !ecc_uncorr, "no report without a read");
    end
  endtask

  initial begin
    done = 1'b0;
    checks = 0;
    failed = 0;
    injections = 0;
    corrected_reads = 0;
    uncorrectable_reads = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    inj_arm = 1'b0;
    inj_double = 1'b0;
    pending_read = 1'b0;
    pending_inject = 1'b0;
    pending_addr = '0;
    pending_data = '0;
    pending_state = CLEAN;
    injected_this_arm = 1'b0;
    arm_hold = 0;
    @(posedge rst_n);

    for (int step = 0; step < DEPTH + OPERATIONS + 2; step++) begin
      bit read_now;
      bit write_now;
      int choice;
      bit arm_next;
      bit double_next;
      logic [ADDR_W-1:0] addr_next;
      logic [DATA_W-1:0] data_next;

      // drive and check away from the sampling edge
      @(negedge clk);
      check_outputs();

      // register-side behaviour: drop the arm up to four cycles after the write is reported
      arm_next = inj_arm;
      double_next = inj_double;
      if (inj_done) arm_hold = $urandom_range(4);
      if (inj_arm && injected_this_arm && arm_hold == 0) begin
        arm_next = 1'b0;
        injected_this_arm = 1'b0;
      end else if (inj_arm && injected_this_arm) begin
        arm_hold--;
      end else if (!inj_arm && step >= DEPTH && $urandom_range(99) < 3) begin
        arm_next = 1'b1;
        double_next = 1'($urandom_range(1));
      end

      // next request: fill every word first, then random traffic
      read_now  = 1'b0;
      write_now = 1'b0;
      addr_next = random_addr();
      data_next = random_data();
      if (step < DEPTH) begin
        write_now = 1'b1;
        addr_next = ADDR_W'(step);
      end else if (step < DEPTH + OPERATIONS) begin
        choice = $urandom_range(99);
        write_now = choice < 40;
        read_now = choice >= 40 && choice < 85;
      end
      req <= read_now || write_now;
      we <= write_now;
      addr <= addr_next;
      wdata <= data_next;
      inj_arm <= arm_next;
      inj_double <= double_next;

      // model the request as the DUT will sample it at the next edge
      pending_read   = read_now;
      pending_inject = 1'b0;
      if (read_now) begin
        pending_addr  = addr_next;
        pending_data  = reference[addr_next];
        pending_state = state[addr_next];
      end
      if (write_now) begin
        reference[addr_next] = data_next;
        state[addr_next] = CLEAN;
        // one flip per arm
        if (arm_next && !injected_this_arm) begin
          pending_inject = 1'b1;
          injected_this_arm = 1'b1;
          injections++;
          state[addr_next] = double_next ? DOUBLE : SINGLE;
        end
      end
    end

    expect_true(injections > 20 && corrected_reads > 5 && uncorrectable_reads > 5,
                "injected errors were read back");
    $display("prs_ram_1p %0dx%0d: %0d injections, %0d corrected and %0d uncorrectable reads",
             DEPTH, DATA_W, injections, corrected_reads, uncorrectable_reads);
    done = 1'b1;
  end

endmodule
