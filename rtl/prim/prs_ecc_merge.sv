module prs_ecc_merge #(
    parameter int RAMS    = 2,
    parameter int INFO_W  = 8,
    parameter int COUNT_W = 7
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [   RAMS-1:0]              ram_corr,
    input  logic [   RAMS-1:0]              ram_uncorr,
    input  logic [   RAMS-1:0][INFO_W-1:0] ram_info,
    output logic                            evt_corr,
    output logic                            evt_uncorr,
    output logic [ INFO_W-1:0]              evt_info,
    output logic [COUNT_W-1:0]              evt_corr_count,
    output logic [COUNT_W-1:0]              evt_uncorr_count
);

  localparam int INDEX_W = (RAMS > 1) ? $clog2(RAMS) : 1;

  if (RAMS >= (1 << COUNT_W)) begin : g_count_check
    $error("RAMS must stay below 2**COUNT_W so that the counts cannot wrap");
  end

  logic [COUNT_W-1:0] corr_count;
  logic [COUNT_W-1:0] uncorr_count;
  logic corr_any;
  logic uncorr_any;
  logic [INDEX_W-1:0] corr_first;
  logic [INDEX_W-1:0] uncorr_first;
  logic [INDEX_W-1:0] first;

  logic corr_q;
  logic uncorr_q;
  logic [INFO_W-1:0] info_q;
  logic [COUNT_W-1:0] corr_count_q;
  logic [COUNT_W-1:0] uncorr_count_q;

  // counts of the cycle
  always_comb begin
    corr_count   = '0;
    uncorr_count = '0;
    for (int ram = 0; ram < RAMS; ram++) begin
      corr_count   = corr_count + {{(COUNT_W - 1) {1'b0}}, ram_corr[ram] && !ram_uncorr[ram]};
      uncorr_count = uncorr_count + {{(COUNT_W - 1) {1'b0}}, ram_uncorr[ram]};
    end
  end

  // first failing ram, uncorrectable before corrected
  always_comb begin
    corr_any     = 1'b0;
    uncorr_any   = 1'b0;
    corr_first   = '0;
    uncorr_first = '0;
    for (int ram = RAMS - 1; ram >= 0; ram--) begin
      if (ram_uncorr[ram]) begin
        uncorr_any   = 1'b1;
        uncorr_first = INDEX_W'(ram);
      end
      if (ram_corr[ram] && !ram_uncorr[ram]) begin
        corr_any   = 1'b1;
        corr_first = INDEX_W'(ram);
      end
    end
    first = uncorr_any ? uncorr_first : corr_first;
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
    end else if (corr_any || uncorr_any) begin
      info_q <= ram_info[first];
    end
  end

  assign evt_corr         = corr_q;
  assign evt_uncorr       = uncorr_q;
  assign evt_info         = info_q;
  assign evt_corr_count   = corr_count_q;
  assign evt_uncorr_count = uncorr_count_q;

endmodule
