module prs_dfe_lane
  import prs_pkg::*;
  import prs_dfe_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ring_we,
    input  logic      [LOOK_IDX_W-1:0] ring_waddr,
    input  logic                       ring_hit_en,
    input  prs_cplx_t                  ring_wdata,
    input  logic      [  SAMPLE_W-1:0] ring_thresh,
    input  logic                       ring_re,
    input  logic      [LOOK_IDX_W-1:0] ring_raddr,
    input  logic      [   LOOKAHEAD:1] step_ahead,
    input  dfe_step_t [     ST_LAST:1] step,
    input  logic                       cfg_we,
    input  logic      [           3:0] cfg_waddr,
    input  logic      [          31:0] cfg_wdata,
    input  logic                       inj_arm,
    input  logic                       inj_double,
    output logic                       inj_done,
    output logic                       ecc_corr,
    output logic                       ecc_uncorr,
    output logic      [           3:0] ecc_addr,
    output logic                       lane_sat,
    output logic                       lane_blanked,
    output prs_cplx_t                  lane_out
);

  localparam int STATE_W = 32;
  localparam int DIFF_W = 33;
  localparam int PRODUCT_W = 32;
  localparam logic [3:0] DISTANCE_NONE = 4'd15;

  // look-ahead ring
  prs_cplx_t   [LOOK_DEPTH-1:0] ring_data_q;
  logic        [LOOK_DEPTH-1:0] ring_hit_q;
  logic                         wdata_hit;

  // blanking
  prs_cplx_t                    blank_x_q;
  logic                         blank_self_q;
  logic        [   LOOKAHEAD:1] blank_ahead_q;
  logic        [           2:0] since_q        [NUM_LANES];
  logic        [           2:0] since_now;
  logic        [           3:0] distance_past;
  logic        [           3:0] distance_ahead;
  logic        [           3:0] distance;
  prs_cplx_t                    scale_x_q;
  logic        [           2:0] scale_k_q;
  logic                         scale_on_q;
  logic                         sat_q;
  prs_cplx_t                    scaled;
  prs_cplx_t                    notch_x_q;

  // dc notch
  logic signed [   STATE_W-1:0] mean_i_q       [NUM_LANES];
  logic signed [   STATE_W-1:0] mean_q_q       [NUM_LANES];
  logic        [ NUM_LANES-1:0] fresh_q;
  logic signed [   STATE_W-1:0] read_i;
  logic signed [   STATE_W-1:0] read_q;
  prs_cplx_t                    dc_x_q;
  logic signed [    SAMPLE_W:0] dc_round_i_q;
  logic signed [    SAMPLE_W:0] dc_round_q_q;
  logic signed [    DIFF_W-1:0] dc_diff_i_q;
  logic signed [    DIFF_W-1:0] dc_diff_q_q;
  logic signed [   STATE_W-1:0] dc_mean_i_q;
  logic signed [   STATE_W-1:0] dc_mean_q_q;
  prs_cplx_t                    dc_out;
  prs_cplx_t                    iq_x_q;
  logic signed [    DIFF_W-1:0] iq_step_i_q;
  logic signed [    DIFF_W-1:0] iq_step_q_q;
  logic signed [   STATE_W-1:0] iq_mean_i_q;
  logic signed [   STATE_W-1:0] iq_mean_q_q;

  // i/q correction
  logic        [          31:0] table_rdata;
  logic signed [  SAMPLE_W-1:0] iq_a_q;
  logic signed [  SAMPLE_W-1:0] iq_b_q;
  logic signed [  SAMPLE_W-1:0] prod_i_q;
  logic signed [ PRODUCT_W-1:0] prod_aq_q;
  logic signed [ PRODUCT_W-1:0] prod_bi_q;
  logic signed [  SAMPLE_W-1:0] sum_i_q;
  logic signed [   PRODUCT_W:0] sum_q_q;
  logic signed [   PRODUCT_W:0] sum_round;
  prs_cplx_t                    corr_x_q;

  // decimation
  logic                         hh_keep;
  prs_cplx_t                    hh_y;
  prs_cplx_t                    hh_raw;
  prs_cplx_t                    hp_x;
  logic                         hp_keep;
  logic                         hp_clear;
  prs_cplx_t                    hp_y;
  prs_cplx_t                    hp_raw;

  function automatic logic signed [SAMPLE_W-1:0] sat16(logic signed [PRODUCT_W:0] value);
    if (value > (PRODUCT_W + 1)'(32767)) return 16'sh7fff;
    if (value < -(PRODUCT_W + 1)'(32768)) return 16'sh8000;
    return value[SAMPLE_W-1:0];
  endfunction

  function automatic logic full_scale(logic signed [SAMPLE_W-1:0] value);
    return value == 16'sh7fff || value == 16'sh8000;
  endfunction

  function automatic logic over(logic signed [SAMPLE_W-1:0] value, logic [SAMPLE_W-1:0] limit);
    logic signed [SAMPLE_W+1:0] wide;
    logic signed [SAMPLE_W+1:0] bound;
    wide  = (SAMPLE_W + 2)'(value);
    bound = (SAMPLE_W + 2)'({2'b00, limit});
    return (limit != '0) && (wide >= bound || wide <= -bound);
  endfunction

  // look-ahead ring
  assign wdata_hit = ring_hit_en & (over(
      ring_wdata.i, ring_thresh
  ) | over(
      ring_wdata.q, ring_thresh
  ));

  always_ff @(posedge clk) begin
    if (ring_we) begin
      ring_data_q[ring_waddr] <= ring_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_hit_q <= '0;
    end else if (ring_we) begin
      ring_hit_q[ring_waddr] <= wdata_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_re) begin
      blank_x_q <= ring_data_q[ring_raddr];
      blank_self_q <= ring_hit_q[ring_raddr];
      for (int k = 1; k <= LOOKAHEAD; k++) begin
        blank_ahead_q[k] <= ring_hit_q[ring_raddr+LOOK_IDX_W'(NUM_LANES*k)];
      end
    end
  end

  // distance to the nearest hit of the same chirp and channel
  assign since_now = step[ST_BLANK].first ? 3'd7 : since_q[step[ST_BLANK].chan];
  assign distance_past = (since_now == 3'd7) ? 4'd8 : 4'(since_now) + 4'd1;

  always_comb begin
    distance_ahead = DISTANCE_NONE;
    for (int k = LOOKAHEAD; k >= 1; k--) begin
      if (blank_ahead_q[k] && step_ahead[k]) begin
        distance_ahead = 4'(k);
      end
    end
  end

  always_comb begin
    distance = (distance_ahead < distance_past) ? distance_ahead : distance_past;
    if (blank_self_q) begin
      distance = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int chan = 0; chan < NUM_LANES; chan++) begin
        since_q[chan] <= 3'd7;
      end
    end else if (step[ST_BLANK].valid) begin
      if (blank_self_q) begin
        since_q[step[ST_BLANK].chan] <= '0;
      end else if (since_now != 3'd7) begin
        since_q[step[ST_BLANK].chan] <= since_now + 3'd1;
      end else begin
        since_q[step[ST_BLANK].chan] <= 3'd7;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step[ST_BLANK].valid) begin
      scale_x_q  <= blank_x_q;
      scale_k_q  <= distance[2:0];
      scale_on_q <= distance <= step[ST_BLANK].blank_len;
      sat_q      <= full_scale(blank_x_q.i) | full_scale(blank_x_q.q);
    end
  end

  assign lane_sat = sat_q;
  assign lane_blanked = scale_on_q;

  // taper, 4,096 k / 32,768 is k / 8
  always_comb begin
    logic signed [SAMPLE_W+3:0] product_i;
    logic signed [SAMPLE_W+3:0] product_q;
    product_i = scale_x_q.i * $signed({1'b0, scale_k_q}) + (SAMPLE_W + 4)'(4);
    product_q = scale_x_q.q * $signed({1'b0, scale_k_q}) + (SAMPLE_W + 4)'(4);
    scaled = scale_x_q;
    if (scale_on_q) begin
      scaled.i = SAMPLE_W'(product_i >>> 3);
      scaled.q = SAMPLE_W'(product_q >>> 3);
    end
  end

  always_ff @(posedge clk) begin
    if (step[ST_SCALE].valid) begin
      notch_x_q <= scaled;
    end
  end

  // dc notch, state read here and written two stages later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '1;
    end else if (step[ST_DC_READ].sof) begin
      fresh_q <= '1;
    end else if (step[ST_DC_READ].valid) begin
      fresh_q[step[ST_DC_READ].chan] <= 1'b0;
    end
  end

  assign read_i = fresh_q[step[ST_DC_READ].chan] ? '0 : mean_i_q[step[ST_DC_READ].chan];
  assign read_q = fresh_q[step[ST_DC_READ].chan] ? '0 : mean_q_q[step[ST_DC_READ].chan];

  always_ff @(posedge clk) begin
    if (step[ST_DC_READ].valid) begin
      dc_x_q       <= notch_x_q;
      dc_round_i_q <= (SAMPLE_W + 1)'((DIFF_W'(read_i) + DIFF_W'(1 << 15)) >>> 16);
      dc_round_q_q <= (SAMPLE_W + 1)'((DIFF_W'(read_q) + DIFF_W'(1 << 15)) >>> 16);
      dc_diff_i_q  <= (DIFF_W'(notch_x_q.i) <<< 16) - DIFF_W'(read_i);
      dc_diff_q_q  <= (DIFF_W'(notch_x_q.q) <<< 16) - DIFF_W'(read_q);
      dc_mean_i_q  <= read_i;
      dc_mean_q_q  <= read_q;
    end
  end

  always_comb begin
    dc_out = dc_x_q;
    if (step[ST_DC_OUT].dc_shift != '0) begin
      dc_out.i = sat16((PRODUCT_W + 1)'(dc_x_q.i) - (PRODUCT_W + 1)'(dc_round_i_q));
      dc_out.q = sat16((PRODUCT_W + 1)'(dc_x_q.q) - (PRODUCT_W + 1)'(dc_round_q_q));
    end
  end

  always_ff @(posedge clk) begin
    if (step[ST_DC_OUT].valid) begin
      iq_x_q      <= dc_out;
      iq_step_i_q <= dc_diff_i_q >>> step[ST_DC_OUT].dc_shift;
      iq_step_q_q <= dc_diff_q_q >>> step[ST_DC_OUT].dc_shift;
      iq_mean_i_q <= dc_mean_i_q;
      iq_mean_q_q <= dc_mean_q_q;
      iq_a_q      <= table_rdata[15:0];
      iq_b_q      <= table_rdata[31:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int chan = 0; chan < NUM_LANES; chan++) begin
        mean_i_q[chan] <= '0;
        mean_q_q[chan] <= '0;
      end
    end else if (step[ST_DC_WRITE].valid && step[ST_DC_WRITE].dc_shift != '0) begin
      mean_i_q[step[ST_DC_WRITE].chan] <= STATE_W'(DIFF_W'(iq_mean_i_q) + iq_step_i_q);
      mean_q_q[step[ST_DC_WRITE].chan] <= STATE_W'(DIFF_W'(iq_mean_q_q) + iq_step_q_q);
    end
  end

  // i/q correction, word k of the slot holds a and b of receiver k
  prs_ram_1r1w #(
      .DEPTH (NUM_SLOTS * NUM_LANES),
      .DATA_W(32)
  ) u_iq_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (cfg_we),
      .waddr     (cfg_waddr),
      .wdata     (cfg_wdata),
      .re        (step[ST_DC_READ].valid),
      .raddr     ({step[ST_DC_READ].slot, step[ST_DC_READ].chan}),
      .rdata     (table_rdata),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr),
      .ecc_addr  (ecc_addr),
      .inj_arm   (inj_arm),
      .inj_double(inj_double),
      .inj_done  (inj_done)
  );

  always_ff @(posedge clk) begin
    if (step[ST_DC_WRITE].valid) begin
      prod_i_q  <= iq_x_q.i;
      prod_aq_q <= iq_a_q * iq_x_q.q;
      prod_bi_q <= iq_b_q * iq_x_q.i;
    end
  end

  always_ff @(posedge clk) begin
    if (step[ST_IQ_SUM].valid) begin
      sum_i_q <= prod_i_q;
      sum_q_q <= (PRODUCT_W + 1)'(prod_aq_q) + (PRODUCT_W + 1)'(prod_bi_q);
    end
  end

  assign sum_round = (sum_q_q + (PRODUCT_W + 1)'(1 << 13)) >>> 14;

  always_ff @(posedge clk) begin
    if (step[ST_IQ_ROUND].valid) begin
      corr_x_q.i <= sum_i_q;
      corr_x_q.q <= sat16(sum_round);
    end
  end

  // decimation, both filters always in the path so every mode has one latency
  assign hh_keep = step[ST_HH_IN].dec == DEC_4 && step[ST_HH_IN].instant[0];

  prs_dfe_fir #(
      .HALFBAND(1'b1)
  ) u_halfband (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(step[ST_HH_IN].valid),
      .in_keep (hh_keep),
      .in_clear(step[ST_HH_IN].first && step[ST_HH_IN].chan == 2'd0),
      .in_x    (corr_x_q),
      .out_y   (hh_y),
      .out_raw (hh_raw)
  );

  assign hp_x = (step[ST_HP_IN].dec == DEC_4) ? hh_y : hh_raw;
  assign hp_clear = (step[ST_HP_IN].chan == 2'd0)
                  & ((step[ST_HP_IN].dec == DEC_4) ? (step[ST_HP_IN].early && step[ST_HP_IN].instant == 2'd1)
                                                   : step[ST_HP_IN].first);

  always_comb begin
    unique case (step[ST_HP_IN].dec)
      DEC_2:   hp_keep = step[ST_HP_IN].instant[0];
      DEC_4:   hp_keep = step[ST_HP_IN].instant == 2'd3;
      default: hp_keep = 1'b0;
    endcase
  end

  prs_dfe_fir #(
      .HALFBAND(1'b0)
  ) u_polyphase (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(step[ST_HP_IN].valid),
      .in_keep (hp_keep),
      .in_clear(hp_clear),
      .in_x    (hp_x),
      .out_y   (hp_y),
      .out_raw (hp_raw)
  );

  assign lane_out = (step[ST_LAST].dec == DEC_1) ? hp_raw : hp_y;

endmodule
