module prs_dfe_fir
  import prs_pkg::*;
  import prs_dfe_coef_pkg::*;
#(
    parameter bit HALFBAND = 1'b0
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  logic      in_keep,
    input  logic      in_clear,
    input  prs_cplx_t in_x,
    output prs_cplx_t out_y,
    output prs_cplx_t out_raw
);

  localparam int TAPS = HALFBAND ? HH_TAPS : HP_TAPS;
  localparam int HALF = (TAPS + 1) / 2;
  localparam int LINE = NUM_LANES * (TAPS - 1) + 1;
  localparam int FILL_W = $clog2(LINE + 1);
  localparam int PRE_W = SAMPLE_W + 1;
  localparam int ACC_W = 32;
  localparam int DIGIT_W = 17;

  // only the low bits of the tap number index the tables
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int coef(int k);
    return HALFBAND ? HH_COEF[k] : HP_COEF[k];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // one term per nonzero symmetric pair, and the centre tap of an odd length
  function automatic int count_terms();
    int count = 0;
    for (int k = 0; k < HALF; k++) begin
      if (coef(k) != 0) count++;
    end
    return count;
  endfunction

  function automatic int term_tap(int term);
    int count = 0;
    for (int k = 0; k < HALF; k++) begin
      if (coef(k) != 0) begin
        if (count == term) return k;
        count++;
      end
    end
    return 0;
  endfunction

  // Products are written as shifts by canonical signed digits, one mask per sign, because
  // Yosys builds a constant multiply from the binary ones of the constant, with more adders.
  function automatic logic [DIGIT_W-1:0] digits(int value, bit minus);
    logic [DIGIT_W-1:0] mask;
    int rest;
    mask = '0;
    rest = value;
    for (int b = 0; b < DIGIT_W; b++) begin
      if (rest[0]) begin
        mask[b] = rest[1] == minus;
        rest = rest[1] ? rest + 1 : rest - 1;
      end
      rest = rest >>> 1;
    end
    return mask;
  endfunction

  localparam int TERMS = count_terms();
  localparam int LEVELS = $clog2(TERMS);
  localparam int STAGES = LEVELS + 3;

  function automatic int level_size(int level);
    return (TERMS + (1 << level) - 1) >> level;
  endfunction

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PRE_W-1:0] pre_t;

  // packed, so the adder tree maps to flops and is never taken for a memory
  logic      [STAGES-1:0]            valid_q;
  logic      [STAGES-1:0]            keep_q;
  prs_cplx_t [  LINE-1:0]            line_q;
  logic      [FILL_W-1:0]            fill_q;
  pre_t      [ TERMS-1:0]            pre_i_q;
  pre_t      [ TERMS-1:0]            pre_q_q;
  acc_t      [  LEVELS:0][TERMS-1:0] sum_i_q;
  acc_t      [  LEVELS:0][TERMS-1:0] sum_q_q;
  prs_cplx_t [STAGES-1:0]            raw_q;
  acc_t                              round_i;
  acc_t                              round_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      keep_q  <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      keep_q  <= {keep_q[STAGES-2:0], in_valid & in_keep};
    end
  end

  // interleaved delay line, tap k of a channel sits NUM_LANES x k places back
  always_ff @(posedge clk) begin
    if (in_valid) begin
      line_q[0] <= in_x;
      for (int index = 1; index < LINE; index++) begin
        line_q[index] <= line_q[index-1];
      end
    end
  end

  // The line is not cleared at a chirp start. Places filled before it are masked at the
  // pre-add instead, which costs one compare per tap rather than a gate per line bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (in_valid) begin
      if (in_clear) begin
        fill_q <= FILL_W'(1);
      end else if (fill_q != FILL_W'(LINE)) begin
        fill_q <= fill_q + FILL_W'(1);
      end
    end
  end

  // symmetric pre-add, only for outputs that are kept
  for (genvar term = 0; term < TERMS; term++) begin : g_pre
    localparam int K = term_tap(term);
    localparam int NEAR = NUM_LANES * K;
    localparam int FAR = NUM_LANES * (TAPS - 1 - K);

    prs_cplx_t near_x;

    assign near_x = (FILL_W'(NEAR) < fill_q) ? line_q[NEAR] : '0;

    if (NEAR == FAR) begin : g_centre
      always_ff @(posedge clk) begin
        if (keep_q[0]) begin
          pre_i_q[term] <= PRE_W'(near_x.i);
          pre_q_q[term] <= PRE_W'(near_x.q);
        end
      end
    end else begin : g_pair
      prs_cplx_t far_x;

      assign far_x = (FILL_W'(FAR) < fill_q) ? line_q[FAR] : '0;

      always_ff @(posedge clk) begin
        if (keep_q[0]) begin
          pre_i_q[term] <= PRE_W'(near_x.i) + PRE_W'(far_x.i);
          pre_q_q[term] <= PRE_W'(near_x.q) + PRE_W'(far_x.q);
        end
      end
    end
  end

  // products
  for (genvar term = 0; term < TERMS; term++) begin : g_product
    localparam logic [DIGIT_W-1:0] PLUS = digits(coef(term_tap(term)), 1'b0);
    localparam logic [DIGIT_W-1:0] MINUS = digits(coef(term_tap(term)), 1'b1);

    acc_t product_i;
    acc_t product_q;

    always_comb begin
      product_i = '0;
      product_q = '0;
      for (int b = 0; b < DIGIT_W; b++) begin
        if (PLUS[b]) begin
          product_i = product_i + (acc_t'(pre_i_q[term]) <<< b);
          product_q = product_q + (acc_t'(pre_q_q[term]) <<< b);
        end
        if (MINUS[b]) begin
          product_i = product_i - (acc_t'(pre_i_q[term]) <<< b);
          product_q = product_q - (acc_t'(pre_q_q[term]) <<< b);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (keep_q[1]) begin
        sum_i_q[0][term] <= product_i;
        sum_q_q[0][term] <= product_q;
      end
    end
  end

  // adder tree, one add per stage
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar slot = 0; slot < level_size(level + 1); slot++) begin : g_slot
      if (2 * slot + 1 < level_size(level)) begin : g_add
        always_ff @(posedge clk) begin
          if (keep_q[level+2]) begin
            sum_i_q[level+1][slot] <= sum_i_q[level][2*slot] + sum_i_q[level][2*slot+1];
            sum_q_q[level+1][slot] <= sum_q_q[level][2*slot] + sum_q_q[level][2*slot+1];
          end
        end
      end else begin : g_pass
        always_ff @(posedge clk) begin
          if (keep_q[level+2]) begin
            sum_i_q[level+1][slot] <= sum_i_q[level][2*slot];
            sum_q_q[level+1][slot] <= sum_q_q[level][2*slot];
          end
        end
      end
    end
  end

  // rounding and saturation
  function automatic logic signed [SAMPLE_W-1:0] saturate(acc_t value);
    if (value > ACC_W'(32767)) return 16'sh7fff;
    if (value < -ACC_W'(32768)) return 16'sh8000;
    return value[SAMPLE_W-1:0];
  endfunction

  assign round_i = (sum_i_q[LEVELS][0] + ACC_W'(1 << 14)) >>> 15;
  assign round_q = (sum_q_q[LEVELS][0] + ACC_W'(1 << 14)) >>> 15;

  always_ff @(posedge clk) begin
    if (keep_q[STAGES-1]) begin
      out_y.i <= saturate(round_i);
      out_y.q <= saturate(round_q);
    end
  end

  // unfiltered copy with the same latency
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      raw_q[0] <= line_q[0];
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage]) begin
        raw_q[stage] <= raw_q[stage-1];
      end
    end
  end

  assign out_raw = raw_q[STAGES-1];

endmodule
