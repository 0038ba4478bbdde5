module prs_safe_regs_log
  import prs_pkg::*;
(
    input  logic                        core_clk,
    input  logic                        core_rst_n,
    input  prs_err_evt_t [ERR_SRCS-1:0] all_regs_err,
    input  prs_ecc_evt_t [ECC_SRCS-1:0] all_regs_ecc_evt,
    input  logic                        busy_slot_valid,
    input  logic         [ FRAME_W-1:0] busy_slot_frame,
    input  logic                        clear_minor,
    input  logic                        clear_major,
    input  logic                        clear_ecc_corr,
    input  logic                        clear_ecc_uncorr,
    output logic         [        31:0] minor_count,
    output logic         [        31:0] major_count,
    output logic         [        31:0] last_minor,
    output logic         [        31:0] last_major,
    output logic         [        31:0] first_minor,
    output logic         [        31:0] first_major,
    output logic         [        31:0] ecc_corr_count,
    output logic         [        31:0] ecc_uncorr_count,
    output logic         [        31:0] ecc_last,
    output logic         [        31:0] axi_errors,
    output logic                        err_minor,
    output logic                        err_major,
    output logic                        logged
);

  localparam int unsigned EVENTS = ERR_SRCS + 1 + 2 * ECC_SRCS;
  localparam int unsigned NUM_W = $clog2(EVENTS * (1 << ECC_COUNT_W) + 1);

  prs_err_evt_t [EVENTS-1:0]            events;
  logic         [EVENTS-1:0][NUM_W-1:0] weight;
  logic         [ NUM_W-1:0]            minor_n;
  logic         [ NUM_W-1:0]            major_n;
  logic                                 minor_any;
  logic                                 major_any;
  logic         [      31:0]            minor_pick;
  logic         [      31:0]            major_pick;
  logic         [ NUM_W-1:0]            corr_n;
  logic         [ NUM_W-1:0]            uncorr_n;
  logic                                 ecc_any;
  logic         [      31:0]            ecc_pick;
  logic         [ NUM_W-1:0]            axi_n;

  logic         [ NUM_W-1:0]            minor_n_q;
  logic         [ NUM_W-1:0]            major_n_q;
  logic                                 minor_any_q;
  logic                                 major_any_q;
  logic         [      31:0]            minor_pick_q;
  logic         [      31:0]            major_pick_q;
  logic         [ NUM_W-1:0]            corr_n_q;
  logic         [ NUM_W-1:0]            uncorr_n_q;
  logic                                 ecc_any_q;
  logic         [      31:0]            ecc_pick_q;
  logic         [ NUM_W-1:0]            axi_n_q;

  logic         [      31:0]            minor_count_q;
  logic         [      31:0]            major_count_q;
  logic         [      31:0]            last_minor_q;
  logic         [      31:0]            last_major_q;
  logic         [      31:0]            first_minor_q;
  logic         [      31:0]            first_major_q;
  logic                                 first_minor_held_q;
  logic                                 first_major_held_q;
  logic         [      31:0]            corr_count_q;
  logic         [      31:0]            uncorr_count_q;
  logic         [      31:0]            ecc_last_q;
  logic         [      31:0]            axi_errors_q;
  logic                                 err_minor_q;
  logic                                 err_major_q;
  logic                                 logged_q;

  function automatic logic [31:0] add_sat(input logic [31:0] count, input logic [NUM_W-1:0] step);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(step);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // a flag without a count is one event, and a corrected flag beside an uncorrectable one without
  // a count is the same read
  function automatic logic [NUM_W-1:0] uncorr_events(input logic uncorr,
                                                     input logic [ECC_COUNT_W-1:0] uncorr_count);
    return (uncorr_count != '0) ? NUM_W'(uncorr_count) : {{(NUM_W - 1) {1'b0}}, uncorr};
  endfunction

  function automatic logic [NUM_W-1:0] corr_events(input logic corr, input logic uncorr,
                                                   input logic [ECC_COUNT_W-1:0] corr_count);
    return (corr_count != '0) ? NUM_W'(corr_count) : {{(NUM_W - 1) {1'b0}}, corr && !uncorr};
  endfunction

  // every source of a cycle, corrected ecc as minor and uncorrectable ecc as major
  always_comb begin
    events = '0;
    weight = '0;
    for (int source = 0; source < ERR_SRCS; source++) begin
      events[source] = all_regs_err[source];
      weight[source] = NUM_W'(all_regs_err[source].valid);
    end
    events[ERR_SRCS] = '{
        valid: busy_slot_valid,
        sev: SEV_MINOR,
        reason: RSN_APB_BUSY_SLOT,
        frame: busy_slot_frame
    };
    weight[ERR_SRCS] = NUM_W'(busy_slot_valid);
    for (int source = 0; source < ECC_SRCS; source++) begin
      // the address goes to ECC_LAST, not into the log
      /* verilator lint_off UNUSEDSIGNAL */
      prs_ecc_evt_t evt;
      /* verilator lint_on UNUSEDSIGNAL */
      evt = all_regs_ecc_evt[source];
      events[ERR_SRCS+1+source] = '{
          valid: evt.uncorr,
          sev: SEV_MAJOR,
          reason:
          (
          evt.ram inside {RAM_RWIN, RAM_DWIN, RAM_CAL, RAM_IQ, RAM_BAND}
          ) ?
          RSN_ECC_TABLE
          :
          RSN_ECC_DATA,
          frame: evt.tag_valid ? evt.tag.frame : FRAME_W'(0)
      };
      weight[ERR_SRCS+1+source] = uncorr_events(evt.uncorr, evt.uncorr_count);
      events[ERR_SRCS+1+ECC_SRCS+source] = '{
          valid: corr_events(evt.corr, evt.uncorr, evt.corr_count) != '0,
          sev: SEV_MINOR,
          reason: RSN_ECC_CORR,
          frame: evt.tag_valid ? evt.tag.frame : FRAME_W'(0)
      };
      weight[ERR_SRCS+1+ECC_SRCS+source] = corr_events(evt.corr, evt.uncorr, evt.corr_count);
    end
  end

  // stage 1: counts and the first event of each severity, lowest source first
  always_comb begin
    minor_n    = '0;
    major_n    = '0;
    minor_any  = 1'b0;
    major_any  = 1'b0;
    minor_pick = '0;
    major_pick = '0;
    for (int index = EVENTS - 1; index >= 0; index--) begin
      if (events[index].valid && events[index].sev == SEV_MINOR) begin
        minor_n    = minor_n + weight[index];
        minor_any  = 1'b1;
        minor_pick = {events[index].frame, 11'd0, events[index].reason};
      end
      if (events[index].valid && events[index].sev == SEV_MAJOR) begin
        major_n    = major_n + weight[index];
        major_any  = 1'b1;
        major_pick = {events[index].frame, 11'd0, events[index].reason};
      end
    end
  end

  always_comb begin
    corr_n   = '0;
    uncorr_n = '0;
    ecc_any  = 1'b0;
    ecc_pick = '0;
    for (int source = ECC_SRCS - 1; source >= 0; source--) begin
      // ram, instance and address only
      /* verilator lint_off UNUSEDSIGNAL */
      prs_ecc_evt_t evt;
      /* verilator lint_on UNUSEDSIGNAL */
      evt = all_regs_ecc_evt[source];
      if (events[ERR_SRCS+1+ECC_SRCS+source].valid) begin
        corr_n   = corr_n + weight[ERR_SRCS+1+ECC_SRCS+source];
        ecc_any  = 1'b1;
        ecc_pick = {evt.addr, 1'b0, evt.inst, 1'b0, 3'd0, evt.ram};
      end
    end
    for (int source = ECC_SRCS - 1; source >= 0; source--) begin
      /* verilator lint_off UNUSEDSIGNAL */
      prs_ecc_evt_t evt;
      /* verilator lint_on UNUSEDSIGNAL */
      evt = all_regs_ecc_evt[source];
      if (evt.uncorr) begin
        uncorr_n = uncorr_n + weight[ERR_SRCS+1+source];
        ecc_any  = 1'b1;
        ecc_pick = {evt.addr, 1'b0, evt.inst, 1'b1, 3'd0, evt.ram};
      end
    end
  end

  always_comb begin
    axi_n = '0;
    if (all_regs_err[ERR_SRC_AXI].valid && all_regs_err[ERR_SRC_AXI].reason == RSN_AXI_RESP) begin
      axi_n = NUM_W'(1);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      minor_n_q    <= '0;
      major_n_q    <= '0;
      minor_any_q  <= 1'b0;
      major_any_q  <= 1'b0;
      minor_pick_q <= '0;
      major_pick_q <= '0;
      corr_n_q     <= '0;
      uncorr_n_q   <= '0;
      ecc_any_q    <= 1'b0;
      ecc_pick_q   <= '0;
      axi_n_q      <= '0;
    end else begin
      minor_n_q    <= minor_n;
      major_n_q    <= major_n;
      minor_any_q  <= minor_any;
      major_any_q  <= major_any;
      minor_pick_q <= minor_pick;
      major_pick_q <= major_pick;
      corr_n_q     <= corr_n;
      uncorr_n_q   <= uncorr_n;
      ecc_any_q    <= ecc_any;
      ecc_pick_q   <= ecc_pick;
      axi_n_q      <= axi_n;
    end
  end

  // stage 2: counters, last events and the error pair; a new error wins over a clear
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      minor_count_q <= '0;
      err_minor_q   <= 1'b0;
    end else if (clear_minor) begin
      minor_count_q <= 32'(minor_n_q);
      err_minor_q   <= minor_any_q;
    end else if (minor_any_q) begin
      minor_count_q <= add_sat(minor_count_q, minor_n_q);
      err_minor_q   <= 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      major_count_q <= '0;
      err_major_q   <= 1'b0;
    end else if (clear_major) begin
      major_count_q <= 32'(major_n_q);
      err_major_q   <= major_any_q;
    end else if (major_any_q) begin
      major_count_q <= add_sat(major_count_q, major_n_q);
      err_major_q   <= 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_minor_q <= '0;
    end else if (minor_any_q) begin
      last_minor_q <= minor_pick_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_major_q <= '0;
    end else if (major_any_q) begin
      last_major_q <= major_pick_q;
    end
  end

  // the first event since the last clear is held, and one that meets the clear is kept
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      first_minor_q      <= '0;
      first_minor_held_q <= 1'b0;
    end else if (clear_minor) begin
      first_minor_q      <= minor_any_q ? minor_pick_q : '0;
      first_minor_held_q <= minor_any_q;
    end else if (minor_any_q && !first_minor_held_q) begin
      first_minor_q      <= minor_pick_q;
      first_minor_held_q <= 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      first_major_q      <= '0;
      first_major_held_q <= 1'b0;
    end else if (clear_major) begin
      first_major_q      <= major_any_q ? major_pick_q : '0;
      first_major_held_q <= major_any_q;
    end else if (major_any_q && !first_major_held_q) begin
      first_major_q      <= major_pick_q;
      first_major_held_q <= 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      corr_count_q <= '0;
    end else if (clear_ecc_corr) begin
      corr_count_q <= 32'(corr_n_q);
    end else if (corr_n_q != '0) begin
      corr_count_q <= add_sat(corr_count_q, corr_n_q);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      uncorr_count_q <= '0;
    end else if (clear_ecc_uncorr) begin
      uncorr_count_q <= 32'(uncorr_n_q);
    end else if (uncorr_n_q != '0) begin
      uncorr_count_q <= add_sat(uncorr_count_q, uncorr_n_q);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ecc_last_q <= '0;
    end else if (ecc_any_q) begin
      ecc_last_q <= ecc_pick_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      axi_errors_q <= '0;
    end else if (axi_n_q != '0) begin
      axi_errors_q <= add_sat(axi_errors_q, axi_n_q);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      logged_q <= 1'b0;
    end else begin
      logged_q <= minor_any_q | major_any_q;
    end
  end

  assign minor_count      = minor_count_q;
  assign major_count      = major_count_q;
  assign last_minor       = last_minor_q;
  assign last_major       = last_major_q;
  assign first_minor      = first_minor_q;
  assign first_major      = first_major_q;
  assign ecc_corr_count   = corr_count_q;
  assign ecc_uncorr_count = uncorr_count_q;
  assign ecc_last         = ecc_last_q;
  assign axi_errors       = axi_errors_q;
  assign err_minor        = err_minor_q;
  assign err_major        = err_major_q;
  assign logged           = logged_q;

endmodule
