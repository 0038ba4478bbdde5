module prs_ecc_merge #(
    parameter int RAMS    = 2,
    parameter int INFO_W  = 8,
    parameter int COUNT_W = 7
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [   RAMS-1:0]             ram_corr,
    input  logic [   RAMS-1:0]             ram_uncorr,
    input  logic [   RAMS-1:0][INFO_W-1:0] ram_info,
    output logic                           evt_corr,
    output logic                           evt_uncorr,
    output logic [ INFO_W-1:0]             evt_info,
    output logic [COUNT_W-1:0]             evt_corr_count,
    output logic [COUNT_W-1:0]             evt_uncorr_count
);

  // rams are merged in groups of eight first, so neither stage holds a wide count or a wide mux
  localparam int GROUP = 8;
  localparam int GROUPS = (RAMS + GROUP - 1) / GROUP;
  localparam int GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam int LOCAL_W = $clog2(GROUP);
  localparam int GROUP_INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  if (RAMS >= (1 << COUNT_W)) begin : g_count_check
    $error("RAMS must stay below 2**COUNT_W so that the counts cannot wrap");
  end

  // stage 1: per group, counts and the first failing ram, uncorrectable before corrected
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_corr_q;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_uncorr_q;
  logic [GROUPS-1:0] group_has_uncorr_q;
  logic [GROUPS-1:0] group_has_corr_q;
  logic [GROUPS-1:0][INFO_W-1:0] group_uncorr_info_q;
  logic [GROUPS-1:0][INFO_W-1:0] group_corr_info_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int FIRST = group * GROUP;
    localparam int SIZE = (RAMS - FIRST < GROUP) ? RAMS - FIRST : GROUP;

    logic [GROUP_COUNT_W-1:0] corr_count;
    logic [GROUP_COUNT_W-1:0] uncorr_count;
    logic corr_any;
    logic uncorr_any;
    logic [LOCAL_W-1:0] corr_first;
    logic [LOCAL_W-1:0] uncorr_first;

    always_comb begin
      corr_count   = '0;
      uncorr_count = '0;
      corr_any     = 1'b0;
      uncorr_any   = 1'b0;
      corr_first   = '0;
      uncorr_first = '0;
      for (int ram = SIZE - 1; ram >= 0; ram--) begin
        if (ram_uncorr[FIRST+ram]) begin
          uncorr_count = uncorr_count + 1'b1;
          uncorr_any   = 1'b1;
          uncorr_first = LOCAL_W'(ram);
        end else if (ram_corr[FIRST+ram]) begin
          corr_count = corr_count + 1'b1;
          corr_any   = 1'b1;
          corr_first = LOCAL_W'(ram);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_corr_q[group]       <= '0;
        group_uncorr_q[group]     <= '0;
        group_has_corr_q[group]   <= 1'b0;
        group_has_uncorr_q[group] <= 1'b0;
      end else begin
        group_corr_q[group]       <= corr_count;
        group_uncorr_q[group]     <= uncorr_count;
        group_has_corr_q[group]   <= corr_any;
        group_has_uncorr_q[group] <= uncorr_any;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_uncorr_info_q[group] <= '0;
        group_corr_info_q[group]   <= '0;
      end else if (corr_any || uncorr_any) begin
        group_uncorr_info_q[group] <= ram_info[FIRST+int'(uncorr_first)];
        group_corr_info_q[group]   <= ram_info[FIRST+int'(corr_first)];
      end
    end
  end

  // stage 2: across the groups
  logic [COUNT_W-1:0] corr_count;
  logic [COUNT_W-1:0] uncorr_count;
  logic corr_any;
  logic uncorr_any;
  logic [GROUP_INDEX_W-1:0] corr_group;
  logic [GROUP_INDEX_W-1:0] uncorr_group;

  logic corr_q;
  logic uncorr_q;
  logic [INFO_W-1:0] info_q;
  logic [COUNT_W-1:0] corr_count_q;
  logic [COUNT_W-1:0] uncorr_count_q;

  always_comb begin
    corr_count   = '0;
    uncorr_count = '0;
    corr_any     = 1'b0;
    uncorr_any   = 1'b0;
    corr_group   = '0;
    uncorr_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      corr_count   = corr_count + COUNT_W'(group_corr_q[group]);
      uncorr_count = uncorr_count + COUNT_W'(group_uncorr_q[group]);
      if (group_has_uncorr_q[group]) begin
        uncorr_any   = 1'b1;
        uncorr_group = GROUP_INDEX_W'(group);
      end
      if (group_has_corr_q[group]) begin
        corr_any   = 1'b1;
        corr_group = GROUP_INDEX_W'(group);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_q         <= 1'b0;
      uncorr_q       <= 1'b0;
      corr_count_q   <= '0;
      uncorr_count_q <= '0;
    end else begin
      corr_q         <= corr_any;
      uncorr_q       <= uncorr_any;
      corr_count_q   <= corr_count;
      uncorr_count_q <= uncorr_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else if (uncorr_any) begin
      info_q <= group_uncorr_info_q[uncorr_group];
    end else if (corr_any) begin
      info_q <= group_corr_info_q[corr_group];
    end
  end

  assign evt_corr         = corr_q;
  assign evt_uncorr       = uncorr_q;
  assign evt_info         = info_q;
  assign evt_corr_count   = corr_count_q;
  assign evt_uncorr_count = uncorr_count_q;

endmodule
