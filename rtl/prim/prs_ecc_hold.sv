module prs_ecc_hold #(
    parameter int RAMS   = 4,
    parameter int HELD   = 1,
    parameter int INFO_W = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [RAMS-1:0]             in_corr,
    input  logic [RAMS-1:0]             in_uncorr,
    input  logic [RAMS-1:0][INFO_W-1:0] in_info,
    output logic [RAMS-1:0]             out_corr,
    output logic [RAMS-1:0]             out_uncorr,
    output logic [RAMS-1:0][INFO_W-1:0] out_info
);

  logic [HELD-1:0] held_valid_q;
  logic [HELD-1:0] held_corr_q;
  logic [HELD-1:0] held_uncorr_q;
  logic [HELD-1:0][INFO_W-1:0] held_info_q;

  logic other_busy;
  logic [HELD-1:0] fire;
  logic [HELD-1:0] forced;
  logic quiet;
  logic [HELD-1:0] pick;
  logic [HELD-1:0] pass_held;
  logic [HELD-1:0] pass_new;
  logic [HELD-1:0] hold_new;

  assign other_busy = |(in_corr[RAMS-1:HELD] | in_uncorr[RAMS-1:HELD]);
  assign fire = in_corr[HELD-1:0] | in_uncorr[HELD-1:0];

  // A held report that fails again must leave now, named ahead of the rest of its cycle, so that no
  // report is overwritten.
  assign forced = held_valid_q & fire;
  assign quiet = !other_busy && forced == '0;

  // one held or new report in a cycle without other reports, lowest index first
  always_comb begin
    pick = '0;
    for (int index = HELD - 1; index >= 0; index--) begin
      if (held_valid_q[index] || fire[index]) begin
        pick = '0;
        pick[index] = 1'b1;
      end
    end
  end

  assign pass_held = forced | ({HELD{quiet}} & pick & held_valid_q);
  assign pass_new  = {HELD{quiet}} & pick & ~held_valid_q;
  assign hold_new  = fire & ~pass_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q  <= '0;
      held_corr_q   <= '0;
      held_uncorr_q <= '0;
    end else begin
      for (int index = 0; index < HELD; index++) begin
        if (hold_new[index]) begin
          held_valid_q[index]  <= 1'b1;
          held_corr_q[index]   <= in_corr[index];
          held_uncorr_q[index] <= in_uncorr[index];
        end else if (pass_held[index]) begin
          held_valid_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < HELD; index++) begin
      if (hold_new[index]) begin
        held_info_q[index] <= in_info[index];
      end
    end
  end

  always_comb begin
    out_corr   = in_corr;
    out_uncorr = in_uncorr;
    out_info   = in_info;
    for (int index = 0; index < HELD; index++) begin
      out_corr[index] = pass_held[index] ? held_corr_q[index] : in_corr[index] && pass_new[index];
      out_uncorr[index] = pass_held[index] ? held_uncorr_q[index]
                          : in_uncorr[index] && pass_new[index];
      out_info[index] = pass_held[index] ? held_info_q[index] : in_info[index];
    end
  end

endmodule
