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
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (EVENTS + GROUP - 1) / GROUP;
  localparam int unsigned ECC_GROUPS = (ECC_SRCS + GROUP - 1) / GROUP;
  localparam int unsigned TREE = 1 << $clog2(GROUPS);
  localparam int unsigned ECC_TREE = 1 << $clog2(ECC_GROUPS);
  localparam int unsigned WEIGHT_W = ECC_COUNT_W;
  localparam int unsigned PART_W = $clog2(GROUP * ((1 << WEIGHT_W) - 1) + 1);

  prs_err_evt_t [          EVENTS-1:0]               events;
  logic         [          EVENTS-1:0][   NUM_W-1:0] weight;
  logic         [    GROUP*GROUPS-1:0][WEIGHT_W-1:0] minor_weight;
  logic         [    GROUP*GROUPS-1:0][WEIGHT_W-1:0] major_weight;
  logic         [GROUP*ECC_GROUPS-1:0][WEIGHT_W-1:0] corr_weight;
  logic         [GROUP*ECC_GROUPS-1:0][WEIGHT_W-1:0] uncorr_weight;
  logic         [          GROUPS-1:0][  PART_W-1:0] minor_part;
  logic         [          GROUPS-1:0][  PART_W-1:0] major_part;
  logic         [          GROUPS-1:0]               minor_hit;
  logic         [          GROUPS-1:0]               major_hit;
  logic         [          GROUPS-1:0][        31:0] minor_first;
  logic         [          GROUPS-1:0][        31:0] major_first;
  logic         [      ECC_GROUPS-1:0][  PART_W-1:0] corr_part;
  logic         [      ECC_GROUPS-1:0][  PART_W-1:0] uncorr_part;
  logic         [      ECC_GROUPS-1:0]               corr_hit;
  logic         [      ECC_GROUPS-1:0]               uncorr_hit;
  logic         [      ECC_GROUPS-1:0][        31:0] corr_first;
  logic         [      ECC_GROUPS-1:0][        31:0] uncorr_first;
  logic                                              axi_hit;

  logic         [          GROUPS-1:0][  PART_W-1:0] minor_part_q;
  logic         [          GROUPS-1:0][  PART_W-1:0] major_part_q;
  logic         [          GROUPS-1:0]               minor_hit_q;
  logic         [          GROUPS-1:0]               major_hit_q;
  logic         [          GROUPS-1:0][        31:0] minor_first_q;
  logic         [          GROUPS-1:0][        31:0] major_first_q;
  logic         [      ECC_GROUPS-1:0][  PART_W-1:0] corr_part_q;
  logic         [      ECC_GROUPS-1:0][  PART_W-1:0] uncorr_part_q;
  logic         [      ECC_GROUPS-1:0]               corr_hit_q;
  logic         [      ECC_GROUPS-1:0]               uncorr_hit_q;
  logic         [      ECC_GROUPS-1:0][        31:0] corr_first_q;
  logic         [      ECC_GROUPS-1:0][        31:0] uncorr_first_q;
  logic                                              axi_hit_q;

  logic         [            TREE-1:0][   NUM_W-1:0] minor_tree;
  logic         [            TREE-1:0][   NUM_W-1:0] major_tree;
  logic         [        ECC_TREE-1:0][   NUM_W-1:0] corr_tree;
  logic         [        ECC_TREE-1:0][   NUM_W-1:0] uncorr_tree;
  logic         [           NUM_W-1:0]               minor_n;
  logic         [           NUM_W-1:0]               major_n;
  logic                                              minor_any;
  logic                                              major_any;
  logic         [                31:0]               minor_pick;
  logic         [                31:0]               major_pick;
  logic         [           NUM_W-1:0]               corr_n;
  logic         [           NUM_W-1:0]               uncorr_n;
  logic                                              ecc_any;
  logic         [                31:0]               ecc_pick;
  logic         [           NUM_W-1:0]               axi_n;

  logic         [           NUM_W-1:0]               minor_n_q;
  logic         [           NUM_W-1:0]               major_n_q;
  logic                                              minor_any_q;
  logic                                              major_any_q;
  logic         [                31:0]               minor_pick_q;
  logic         [                31:0]               major_pick_q;
  logic         [           NUM_W-1:0]               corr_n_q;
  logic         [           NUM_W-1:0]               uncorr_n_q;
  logic                                              ecc_any_q;
  logic         [                31:0]               ecc_pick_q;
  logic         [           NUM_W-1:0]               axi_n_q;

  logic         [                31:0]               minor_count_q;
  logic         [                31:0]               major_count_q;
  logic         [                31:0]               last_minor_q;
  logic         [                31:0]               last_major_q;
  logic         [                31:0]               first_minor_q;
  logic         [                31:0]               first_major_q;
  logic                                              first_minor_held_q;
  logic                                              first_major_held_q;
  logic         [                31:0]               corr_count_q;
  logic         [                31:0]               uncorr_count_q;
  logic         [                31:0]               ecc_last_q;
  logic         [                31:0]               axi_errors_q;
  logic                                              err_minor_q;
  logic                                              err_major_q;
  logic                                              logged_q;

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
          evt.ram inside {RAM_RWIN, RAM_DWIN, RAM_CAL, RAM_IQ}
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

  // stage 1: masked weights, summed and picked in groups of four
  always_comb begin
    minor_weight  = '0;
    major_weight  = '0;
    corr_weight   = '0;
    uncorr_weight = '0;
    for (int index = 0; index < EVENTS; index++) begin
      if (events[index].valid && events[index].sev == SEV_MINOR) begin
        minor_weight[index] = WEIGHT_W'(weight[index]);
      end
      if (events[index].valid && events[index].sev == SEV_MAJOR) begin
        major_weight[index] = WEIGHT_W'(weight[index]);
      end
    end
    for (int source = 0; source < ECC_SRCS; source++) begin
      corr_weight[source] = WEIGHT_W'(weight[ERR_SRCS+1+ECC_SRCS+source]);
      if (all_regs_ecc_evt[source].uncorr) begin
        uncorr_weight[source] = WEIGHT_W'(weight[ERR_SRCS+1+source]);
      end
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      minor_part[group] = (PART_W'(minor_weight[GROUP*group]) + PART_W'(minor_weight[GROUP*group+1]))
          + (PART_W'(minor_weight[GROUP*group+2]) + PART_W'(minor_weight[GROUP*group+3]));
      major_part[group] = (PART_W'(major_weight[GROUP*group]) + PART_W'(major_weight[GROUP*group+1]))
          + (PART_W'(major_weight[GROUP*group+2]) + PART_W'(major_weight[GROUP*group+3]));
      minor_hit[group] = 1'b0;
      major_hit[group] = 1'b0;
      minor_first[group] = '0;
      major_first[group] = '0;
      for (int member = GROUP - 1; member >= 0; member--) begin
        if (GROUP * group + member < EVENTS) begin
          if (events[GROUP*group+member].valid && events[GROUP*group+member].sev == SEV_MINOR) begin
            minor_hit[group] = 1'b1;
            minor_first[group] = {
              events[GROUP*group+member].frame, 11'd0, events[GROUP*group+member].reason
            };
          end
          if (events[GROUP*group+member].valid && events[GROUP*group+member].sev == SEV_MAJOR) begin
            major_hit[group] = 1'b1;
            major_first[group] = {
              events[GROUP*group+member].frame, 11'd0, events[GROUP*group+member].reason
            };
          end
        end
      end
    end
  end

  always_comb begin
    for (int group = 0; group < ECC_GROUPS; group++) begin
      corr_part[group] = (PART_W'(corr_weight[GROUP*group]) + PART_W'(corr_weight[GROUP*group+1]))
          + (PART_W'(corr_weight[GROUP*group+2]) + PART_W'(corr_weight[GROUP*group+3]));
      uncorr_part[group] = (PART_W'(uncorr_weight[GROUP*group])
          + PART_W'(uncorr_weight[GROUP*group+1])) + (PART_W'(uncorr_weight[GROUP*group+2])
          + PART_W'(uncorr_weight[GROUP*group+3]));
      corr_hit[group] = 1'b0;
      uncorr_hit[group] = 1'b0;
      corr_first[group] = '0;
      uncorr_first[group] = '0;
      for (int member = GROUP - 1; member >= 0; member--) begin
        if (GROUP * group + member < ECC_SRCS) begin
          // ram, instance and address only
          /* verilator lint_off UNUSEDSIGNAL */
          prs_ecc_evt_t evt;
          /* verilator lint_on UNUSEDSIGNAL */
          evt = all_regs_ecc_evt[GROUP*group+member];
          if (events[ERR_SRCS+1+ECC_SRCS+GROUP*group+member].valid) begin
            corr_hit[group]   = 1'b1;
            corr_first[group] = {evt.addr, 1'b0, evt.inst, 1'b0, 3'd0, evt.ram};
          end
          if (evt.uncorr) begin
            uncorr_hit[group]   = 1'b1;
            uncorr_first[group] = {evt.addr, 1'b0, evt.inst, 1'b1, 3'd0, evt.ram};
          end
        end
      end
    end
  end

  always_comb begin
    axi_hit = all_regs_err[ERR_SRC_AXI].valid && all_regs_err[ERR_SRC_AXI].reason == RSN_AXI_RESP;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      minor_part_q   <= '0;
      major_part_q   <= '0;
      minor_hit_q    <= '0;
      major_hit_q    <= '0;
      minor_first_q  <= '0;
      major_first_q  <= '0;
      corr_part_q    <= '0;
      uncorr_part_q  <= '0;
      corr_hit_q     <= '0;
      uncorr_hit_q   <= '0;
      corr_first_q   <= '0;
      uncorr_first_q <= '0;
      axi_hit_q      <= 1'b0;
    end else begin
      minor_part_q   <= minor_part;
      major_part_q   <= major_part;
      minor_hit_q    <= minor_hit;
      major_hit_q    <= major_hit;
      minor_first_q  <= minor_first;
      major_first_q  <= major_first;
      corr_part_q    <= corr_part;
      uncorr_part_q  <= uncorr_part;
      corr_hit_q     <= corr_hit;
      uncorr_hit_q   <= uncorr_hit;
      corr_first_q   <= corr_first;
      uncorr_first_q <= uncorr_first;
      axi_hit_q      <= axi_hit;
    end
  end

  // stage 2: group sums as balanced trees, and the first group with an event, lowest first
  always_comb begin
    minor_tree = '0;
    major_tree = '0;
    for (int group = 0; group < GROUPS; group++) begin
      minor_tree[group] = NUM_W'(minor_part_q[group]);
      major_tree[group] = NUM_W'(major_part_q[group]);
    end
    for (int span = 1; span < TREE; span *= 2) begin
      for (int node = 0; node + span < TREE; node += 2 * span) begin
        minor_tree[node] = minor_tree[node] + minor_tree[node+span];
        major_tree[node] = major_tree[node] + major_tree[node+span];
      end
    end
    minor_n    = minor_tree[0];
    major_n    = major_tree[0];
    minor_any  = |minor_hit_q;
    major_any  = |major_hit_q;
    minor_pick = '0;
    major_pick = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (minor_hit_q[group]) minor_pick = minor_first_q[group];
      if (major_hit_q[group]) major_pick = major_first_q[group];
    end
  end

  always_comb begin
    corr_tree   = '0;
    uncorr_tree = '0;
    for (int group = 0; group < ECC_GROUPS; group++) begin
      corr_tree[group]   = NUM_W'(corr_part_q[group]);
      uncorr_tree[group] = NUM_W'(uncorr_part_q[group]);
    end
    for (int span = 1; span < ECC_TREE; span *= 2) begin
      for (int node = 0; node + span < ECC_TREE; node += 2 * span) begin
        corr_tree[node]   = corr_tree[node] + corr_tree[node+span];
        uncorr_tree[node] = uncorr_tree[node] + uncorr_tree[node+span];
      end
    end
    corr_n   = corr_tree[0];
    uncorr_n = uncorr_tree[0];
    ecc_any  = |corr_hit_q || |uncorr_hit_q;
    ecc_pick = '0;
    for (int group = ECC_GROUPS - 1; group >= 0; group--) begin
      if (corr_hit_q[group]) ecc_pick = corr_first_q[group];
    end
    for (int group = ECC_GROUPS - 1; group >= 0; group--) begin
      if (uncorr_hit_q[group]) ecc_pick = uncorr_first_q[group];
    end
  end

  always_comb begin
    axi_n = NUM_W'(axi_hit_q);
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

  // stage 3: counters, last events and the error pair; a new error wins over a clear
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
