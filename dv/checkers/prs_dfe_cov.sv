module prs_dfe_cov
  import prs_pkg::*;
(
    input logic                 core_clk,
    input logic                 core_rst_n,
    input logic                 step_valid,
    input logic                 step_first,
    input logic                 step_last,
    input logic [NUM_LANES-1:0] lane_sat
);

  // the last vector of a chirp was saturated
  logic tail_sat_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tail_sat_q <= 1'b0;
    end else if (step_valid && (step_first || step_last)) begin
      tail_sat_q <= step_last && lane_sat != '0;
    end
  end

  cov_saturation_across_chirps: cover property (@(posedge core_clk)
      step_valid && step_first && lane_sat != '0 && tail_sat_q);

endmodule
