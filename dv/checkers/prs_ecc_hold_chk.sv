module prs_ecc_hold_chk #(
    parameter int RAMS = 4,
    parameter int HELD = 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic [RAMS-1:0] in_corr,
    input logic [RAMS-1:0] in_uncorr,
    input logic [RAMS-1:0] out_corr,
    input logic [RAMS-1:0] out_uncorr,
    input logic [HELD-1:0] held_valid,
    input logic [HELD-1:0] held_corr,
    input logic [HELD-1:0] held_uncorr
);

  // reports taken, reports passed on and reports waiting, per held source
  logic [HELD-1:0][31:0] taken_q;
  logic [HELD-1:0][31:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q  <= '0;
      passed_q <= '0;
    end else begin
      for (int index = 0; index < HELD; index++) begin
        taken_q[index]  <= taken_q[index] + 32'(in_corr[index] || in_uncorr[index]);
        passed_q[index] <= passed_q[index] + 32'(out_corr[index] || out_uncorr[index]);
      end
    end
  end

  for (genvar index = 0; index < HELD; index++) begin : g_held
    // every report taken is passed on or waits, so none is lost or repeated
    no_report_lost :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken_q[index] == passed_q[index] + 32'(held_valid[index]));

    held_one_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_valid[index] |-> held_corr[index] != held_uncorr[index]);
  end

  // other sources pass unchanged
  pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_corr[RAMS-1:HELD] == in_corr[RAMS-1:HELD] && out_uncorr[RAMS-1:HELD] == in_uncorr[RAMS-1:HELD]);

  // a report passed on while other sources report in that cycle is a forced one
  for (genvar index = 0; index < HELD; index++) begin : g_quiet
    held_passes_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out_corr[index] || out_uncorr[index]) && (in_corr[RAMS-1:HELD] != '0 || in_uncorr[RAMS-1:HELD] != '0)
        |-> held_valid[index] && (in_corr[index] || in_uncorr[index]));
  end

endmodule
