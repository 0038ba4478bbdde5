module prs_dfe_fir
  import prs_pkg::*;
  import prs_dfe_coef_pkg::*;
#(
    parameter bit HALFBAND = 1'b0
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  logic      in_clear,
    input  prs_cplx_t in_x,
    output prs_cplx_t out_y,
    output prs_cplx_t out_raw
);

  localparam int TAPS = HALFBAND ? HH_TAPS : HP_TAPS;
  localparam int LINE = NUM_LANES * (TAPS - 1) + 1;
  localparam int ACC_W = 32;

  // only the low bits of the tap number index the tables
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int coef(int k);
    return HALFBAND ? HH_COEF[k] : HP_COEF[k];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int rank(int k);
    int count = 0;
    for (int index = 0; index < k; index++) begin
      if (coef(index) != 0) count++;
    end
    return count;
  endfunction

  localparam int TERMS = rank(TAPS);
  localparam int LEVELS = $clog2(TERMS);

  function automatic int level_size(int level);
    return (TERMS + (1 << level) - 1) >> level;
  endfunction

  typedef logic signed [ACC_W-1:0] acc_t;

  // packed, so the adder tree maps to flops and is never taken for a memory
  logic        [LEVELS+2:0]            valid_q;
  prs_cplx_t   [  LINE-1:0]            line_q;
  acc_t        [  LEVELS:0][TERMS-1:0] sum_i_q;
  acc_t        [  LEVELS:0][TERMS-1:0] sum_q_q;
  prs_cplx_t   [LEVELS+1:0]            raw_q;
  logic signed [ ACC_W-1:0]            round_i;
  logic signed [ ACC_W-1:0]            round_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LEVELS+1:0], in_valid};
    end
  end

  // interleaved delay line, tap k of a channel sits NUM_LANES x k places back
  always_ff @(posedge clk) begin
    if (in_valid) begin
      line_q[0] <= in_x;
      for (int index = 1; index < LINE; index++) begin
        line_q[index] <= in_clear ? '0 : line_q[index-1];
      end
    end
  end

  // products
  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    if (coef(k) != 0) begin : g_product
      localparam logic signed [15:0] C = 16'(coef(k));

      always_ff @(posedge clk) begin
        if (valid_q[0]) begin
          sum_i_q[0][rank(k)] <= C * line_q[NUM_LANES*k].i;
          sum_q_q[0][rank(k)] <= C * line_q[NUM_LANES*k].q;
        end
      end
    end
  end

  // adder tree, one add per stage
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar slot = 0; slot < level_size(level + 1); slot++) begin : g_slot
      if (2 * slot + 1 < level_size(level)) begin : g_pair
        always_ff @(posedge clk) begin
          if (valid_q[level+1]) begin
            sum_i_q[level+1][slot] <= sum_i_q[level][2*slot] + sum_i_q[level][2*slot+1];
            sum_q_q[level+1][slot] <= sum_q_q[level][2*slot] + sum_q_q[level][2*slot+1];
          end
        end
      end else begin : g_pass
        always_ff @(posedge clk) begin
          if (valid_q[level+1]) begin
            sum_i_q[level+1][slot] <= sum_i_q[level][2*slot];
            sum_q_q[level+1][slot] <= sum_q_q[level][2*slot];
          end
        end
      end
    end
  end

  // rounding and saturation
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(32767)) return 16'sh7fff;
    if (value < -ACC_W'(32768)) return 16'sh8000;
    return value[SAMPLE_W-1:0];
  endfunction

  assign round_i = ($signed(sum_i_q[LEVELS][0]) + ACC_W'(1 << 14)) >>> 15;
  assign round_q = ($signed(sum_q_q[LEVELS][0]) + ACC_W'(1 << 14)) >>> 15;

  always_ff @(posedge clk) begin
    if (valid_q[LEVELS+1]) begin
      out_y.i <= saturate(round_i);
      out_y.q <= saturate(round_q);
    end
  end

  // unfiltered copy with the same latency
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      raw_q[0] <= line_q[0];
    end
    for (int stage = 1; stage <= LEVELS + 1; stage++) begin
      if (valid_q[stage]) begin
        raw_q[stage] <= raw_q[stage-1];
      end
    end
  end

  assign out_raw = raw_q[LEVELS+1];

endmodule
