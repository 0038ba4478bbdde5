module prs_post_div (
    input  logic        core_clk,
    input  logic        core_rst_n,
    input  logic        post_div_valid,
    input  logic [31:0] post_div_lower,
    input  logic [31:0] post_div_centre,
    input  logic [31:0] post_div_upper,
    output logic        div_post_valid,
    output logic [15:0] div_post_offset
);

  // offset = sign(n) min(128, floor(|n| 128 / t)) with n = upper - lower and t = 2 centre - lower - upper
  localparam int STEPS = 7;
  localparam int REM_W = 35;
  localparam int LO_W = 18;
  localparam int HI_W = REM_W - LO_W;
  localparam int STAGES = 4 + 2 * STEPS + 1;

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], post_div_valid};
    end
  end

  // difference and sum of the side powers
  logic signed [32:0] diff_s1;
  logic        [32:0] sum_s1;
  logic        [31:0] centre_s1;

  always_ff @(posedge core_clk) begin
    if (post_div_valid) begin
      diff_s1   <= $signed({1'b0, post_div_upper}) - $signed({1'b0, post_div_lower});
      sum_s1    <= {1'b0, post_div_lower} + {1'b0, post_div_upper};
      centre_s1 <= post_div_centre;
    end
  end

  // magnitude of n, low word of t
  logic [31:0] num_s2;
  logic        neg_s2;
  logic [32:0] tlo_s2;
  logic        centre_msb_s2;
  logic        sum_msb_s2;

  always_ff @(posedge core_clk) begin
    if (valid_q[0]) begin
      num_s2        <= diff_s1[32] ? (~diff_s1[31:0] + 1'b1) : diff_s1[31:0];
      neg_s2        <= diff_s1[32];
      tlo_s2        <= {1'b0, centre_s1[30:0], 1'b0} - {1'b0, sum_s1[31:0]};
      centre_msb_s2 <= centre_s1[31];
      sum_msb_s2    <= sum_s1[32];
    end
  end

  // high bits of t
  logic        [31:0] num_s3;
  logic               neg_s3;
  logic signed [ 2:0] thi_s3;
  logic        [31:0] tlo_s3;

  always_ff @(posedge core_clk) begin
    if (valid_q[1]) begin
      num_s3 <= num_s2;
      neg_s3 <= neg_s2;
      thi_s3 <= $signed(
          {2'b0, centre_msb_s2}
      ) - $signed(
          {2'b0, sum_msb_s2}
      ) - $signed(
          {2'b0, tlo_s2[32]}
      );
      tlo_s3 <= tlo_s2[31:0];
    end
  end

  // zero when t <= 0, clamp when |n| >= t
  logic [     31:0] num_s4;
  logic             neg_s4;
  logic             zero_s4;
  logic             clamp_s4;
  logic [REM_W-1:0] den_s4;

  always_ff @(posedge core_clk) begin
    if (valid_q[2]) begin
      num_s4   <= num_s3;
      neg_s4   <= neg_s3;
      zero_s4  <= thi_s3[2] || ((thi_s3 == 3'sd0) && (tlo_s3 == '0)) || (num_s3 == '0);
      clamp_s4 <= (thi_s3 == 3'sd0) && (num_s3 >= tlo_s3);
      den_s4   <= REM_W'({thi_s3[1:0], tlo_s3});
    end
  end

  // restoring steps, each split into a low and a high subtract
  logic [REM_W-1:0] rem_q  [STEPS+1];
  logic [REM_W-1:0] den_q  [STEPS+1];
  logic [STEPS-1:0] quot_q [STEPS+1];
  logic             neg_q  [STEPS+1];
  logic             zero_q [STEPS+1];
  logic             clamp_q[STEPS+1];

  assign rem_q[0]   = REM_W'(num_s4);
  assign den_q[0]   = den_s4;
  assign quot_q[0]  = '0;
  assign neg_q[0]   = neg_s4;
  assign zero_q[0]  = zero_s4;
  assign clamp_q[0] = clamp_s4;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    logic [REM_W-1:0] twice_a;
    logic [ LO_W-1:0] low_a;
    logic             borrow_a;
    logic [REM_W-1:0] den_a;
    // the top quotient bit shifts out as zero because at most seven bits are formed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [STEPS-1:0] quot_a;
    /* verilator lint_on UNUSEDSIGNAL */
    logic             neg_a;
    logic             zero_a;
    logic             clamp_a;
    logic [   LO_W:0] low_diff;
    logic [   HI_W:0] high_diff;

    assign low_diff = {1'b0, rem_q[step][LO_W-2:0], 1'b0} - {1'b0, den_q[step][LO_W-1:0]};
    assign high_diff = {1'b0, twice_a[REM_W-1:LO_W]} - {1'b0, den_a[REM_W-1:LO_W]} - (HI_W + 1)'(borrow_a);

    always_ff @(posedge core_clk) begin
      if (valid_q[3+2*step]) begin
        twice_a  <= {rem_q[step][REM_W-2:0], 1'b0};
        low_a    <= low_diff[LO_W-1:0];
        borrow_a <= low_diff[LO_W];
        den_a    <= den_q[step];
        quot_a   <= quot_q[step];
        neg_a    <= neg_q[step];
        zero_a   <= zero_q[step];
        clamp_a  <= clamp_q[step];
      end
    end

    always_ff @(posedge core_clk) begin
      if (valid_q[4+2*step]) begin
        rem_q[step+1]   <= high_diff[HI_W] ? twice_a : {high_diff[HI_W-1:0], low_a};
        quot_q[step+1]  <= {quot_a[STEPS-2:0], !high_diff[HI_W]};
        den_q[step+1]   <= den_a;
        neg_q[step+1]   <= neg_a;
        zero_q[step+1]  <= zero_a;
        clamp_q[step+1] <= clamp_a;
      end
    end
  end

  // sign and clamp
  logic [15:0] magnitude;

  assign magnitude = clamp_q[STEPS] ? 16'd128 : 16'(quot_q[STEPS]);

  always_ff @(posedge core_clk) begin
    if (valid_q[STAGES-2]) begin
      div_post_offset <= zero_q[STEPS] ? 16'd0 : (neg_q[STEPS] ? -magnitude : magnitude);
    end
  end

  assign div_post_valid = valid_q[STAGES-1];

  // the remainder after the last step is not needed
  logic unused_rem;
  assign unused_rem = ^rem_q[STEPS];

endmodule
