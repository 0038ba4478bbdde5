module prs_dfft_reader
  import prs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic                      job_start,
    input  logic                      job_stop,
    input  prs_tag_t                  job_tag,
    input  logic     [AXI_ADDR_W-1:0] job_base,
    input  logic     [           3:0] range_log2,
    input  logic     [           3:0] n_tx,
    input  logic     [   CHIRP_W-1:0] chirps,
    input  logic     [           3:0] dop_log2,
    input  logic     [     EXP_W-1:0] max_exp,
    output logic                      idle,

    // window table load
    input logic        cfg_valid,
    input prs_cfg_wr_t cfg,

    // read port
    output logic        rd_valid,
    input  logic        rd_ready,
    output prs_rd_req_t rd,
    input  logic        rdat_valid,
    input  prs_rd_dat_t rdat,

    // corner-turn sides
    output logic [ 1:0]                 side_full,
    input  logic [ 1:0]                 side_release,
    output logic [ 1:0]                 ct_we,
    output logic [11:0]                 ct_addr,
    output logic [ 7:0][SAMPLE_W*2-1:0] ct_wdata,

    // ecc of the window table
    output logic       win_ecc_corr,
    output logic       win_ecc_uncorr,
    output logic [9:0] win_ecc_addr,
    input  logic       win_inj_arm,
    input  logic       win_inj_double,
    output logic       win_inj_done
);

  localparam int BEAT_SAMPLES = 8;
  localparam int GROUP_BEATS_W = 12;
  localparam logic [15:0] EXP_OFFSET = 16'h8000;

  // reciprocal of the transmitter count for the loop index of a chirp
  localparam logic [16:0] RECIP[MAX_TX+1] = '{
      17'd0,
      17'd65536,
      17'd32769,
      17'd21846,
      17'd16385,
      17'd13108,
      17'd10923,
      17'd9363,
      17'd8193,
      17'd7282,
      17'd6554,
      17'd5958,
      17'd5462
  };

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_EXP,
    ST_GROUPS,
    ST_DONE
  } state_e;

  state_e state_q;

  // job constants
  logic [GROUP_BEATS_W:0] group_beats;
  logic [8:0] chirp_half;
  logic [5:0] exp_beats;
  logic [AXI_ADDR_W-1:0] exp_addr;
  logic [AXI_ADDR_W-1:0] exp_addr_q;
  logic [RANGE_W-3:0] group_last;

  assign group_beats = (GROUP_BEATS_W + 1)'(chirps) << 3;
  assign chirp_half = 9'((10'(n_tx) << (dop_log2 - 1)));
  assign exp_beats = 6'((chirps + 13'd31) >> 5);
  assign exp_addr = job_base + (AXI_ADDR_W'(chirps) << (5'(range_log2) + 5'd6));
  assign group_last = (RANGE_W - 2)'((11'd1 << (range_log2 - 4'd2)) - 11'd1);

  // request sequencing; the next burst is planned from registers and offered from a register, so
  // no address adder drives the request port
  logic [RANGE_W-3:0] group_q;
  logic [GROUP_BEATS_W:0] beat_q;
  logic [GROUP_BEATS_W:0] group_left_q;
  logic [AXI_ADDR_W-13:0] page_q;
  logic [AXI_ADDR_W-13:0] page_next_q;
  logic [6:0] page_beat_q;
  logic [7:0] page_left_q;
  logic [4:0] burst_beats;
  logic group_end;
  logic page_end;
  logic [5:0] exp_seen_q;
  logic [1:0] side_busy_q;
  logic exp_sent_q;
  logic group_side;
  logic plan_valid;
  logic plan_load;
  logic request_fire;
  logic req_valid_q;
  prs_rd_req_t req_q;
  logic [7:0] outstanding_q;

  assign group_side = group_q[0];

  always_comb begin
    burst_beats = 5'd16;
    if (group_left_q < 16) begin
      burst_beats = 5'(group_left_q);
    end
    if (page_left_q < 8'(burst_beats)) begin
      burst_beats = 5'(page_left_q);
    end
  end

  assign group_end = group_left_q == (GROUP_BEATS_W + 1)'(burst_beats);
  assign page_end = page_left_q == 8'(burst_beats);

  assign request_fire = req_valid_q && rd_ready;
  assign plan_valid = !job_stop &&
      ((state_q == ST_EXP && !exp_sent_q) || (state_q == ST_GROUPS && !side_busy_q[group_side]));
  assign plan_load = plan_valid && (!req_valid_q || rd_ready);

  // request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (plan_load) begin
      req_valid_q <= 1'b1;
      req_q.tag   <= job_tag;
      if (state_q == ST_EXP) begin
        req_q.addr   <= exp_addr_q;
        req_q.len    <= AXI_LEN_W'(exp_beats - 6'd1);
        req_q.offset <= EXP_OFFSET;
      end else begin
        req_q.addr   <= {page_q, page_beat_q, 5'd0};
        req_q.len    <= AXI_LEN_W'(burst_beats - 5'd1);
        req_q.offset <= BUF_OFFSET_W'({group_side, beat_q[GROUP_BEATS_W-1:0]});
      end
    end else if (request_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  assign rd_valid = req_valid_q;
  assign rd       = req_q;

  // a stop lets an offered request go out first, so a valid never drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      exp_sent_q   <= 1'b0;
      exp_addr_q   <= '0;
      group_q      <= '0;
      beat_q       <= '0;
      group_left_q <= '0;
      page_q       <= '0;
      page_next_q  <= '0;
      page_beat_q  <= '0;
      page_left_q  <= '0;
    end else if (job_start) begin
      state_q      <= ST_EXP;
      exp_sent_q   <= 1'b0;
      exp_addr_q   <= exp_addr;
      group_q      <= '0;
      beat_q       <= '0;
      group_left_q <= group_beats;
      page_q       <= job_base[AXI_ADDR_W-1:12];
      page_next_q  <= job_base[AXI_ADDR_W-1:12] + 1'b1;
      page_beat_q  <= job_base[11:5];
      page_left_q  <= 8'd128 - 8'(job_base[11:5]);
    end else if (job_stop) begin
      if (!(req_valid_q && !rd_ready)) begin
        state_q <= ST_DONE;
      end
    end else begin
      unique case (state_q)
        ST_EXP: begin
          if (plan_load) begin
            exp_sent_q <= 1'b1;
          end
          if (exp_sent_q && exp_seen_q == exp_beats) begin
            state_q <= ST_GROUPS;
          end
        end
        ST_GROUPS: begin
          if (plan_load) begin
            if (group_end) begin
              beat_q       <= '0;
              group_left_q <= group_beats;
              group_q      <= group_q + 1'b1;
              if (group_q == group_last) begin
                state_q <= ST_DONE;
              end
            end else begin
              beat_q       <= beat_q + (GROUP_BEATS_W + 1)'(burst_beats);
              group_left_q <= group_left_q - (GROUP_BEATS_W + 1)'(burst_beats);
            end
            if (page_end) begin
              page_q      <= page_next_q;
              page_next_q <= page_next_q + 1'b1;
              page_beat_q <= '0;
              page_left_q <= 8'd128;
            end else begin
              page_beat_q <= page_beat_q + 7'(burst_beats);
              page_left_q <= page_left_q - 8'(burst_beats);
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // bursts in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (request_fire || (rdat_valid && rdat.last)) begin
      outstanding_q <= outstanding_q + 8'(request_fire) - 8'(rdat_valid && rdat.last);
    end
  end

  // exponent table
  logic [DOP_MAX-1:0][EXP_W-1:0] exponent_q;
  logic exp_beat;

  assign exp_beat = rdat_valid && rdat.offset[15];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_seen_q <= '0;
    end else if (job_start) begin
      exp_seen_q <= '0;
    end else if (exp_beat) begin
      exp_seen_q <= exp_seen_q + 1'b1;
    end
  end

  // the table holds data only, so it has no reset
  always_ff @(posedge clk) begin
    if (exp_beat) begin
      for (int j = 0; j < 32; j++) begin
        exponent_q[{rdat.offset[3:0], 5'(j)}] <= rdat.data[8*j+:EXP_W];
      end
    end
  end

  // side ownership, busy from the first request until the feed releases it
  logic [1:0] side_count_done;
  logic [1:0][GROUP_BEATS_W:0] side_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_busy_q <= '0;
    end else if (job_start) begin
      side_busy_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (side_release[s]) begin
          side_busy_q[s] <= 1'b0;
        end else if (state_q == ST_GROUPS && plan_load && group_side == s[0] && group_end) begin
          side_busy_q[s] <= 1'b1;
        end
      end
    end
  end

  // sample pipeline: decode, exponent and loop, window read, align, multiply, round
  logic p0_valid_q;
  logic [AXI_DATA_W-1:0] p0_data_q;
  logic [8:0] p0_chirp_q;
  logic [2:0] p0_beat_q;
  logic p0_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= rdat_valid && !rdat.offset[15];
    end
  end

  always_ff @(posedge clk) begin
    if (rdat_valid && !rdat.offset[15]) begin
      p0_data_q  <= rdat.data;
      p0_chirp_q <= rdat.offset[11:3];
      p0_beat_q  <= rdat.offset[2:0];
      p0_side_q  <= rdat.offset[12];
    end
  end

  logic p1_valid_q;
  logic [AXI_DATA_W-1:0] p1_data_q;
  logic [8:0] p1_chirp_q;
  logic [2:0] p1_beat_q;
  logic p1_side_q;
  logic p1_upper_q;
  logic [EXP_W-1:0] p1_exp_q;
  logic [25:0] p1_loop_product_q;
  logic p1_single_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid_q) begin
      p1_data_q         <= p0_data_q;
      p1_chirp_q        <= p0_chirp_q;
      p1_beat_q         <= p0_beat_q;
      p1_side_q         <= p0_side_q;
      p1_upper_q        <= p0_chirp_q >= chirp_half;
      p1_exp_q          <= exponent_q[p0_chirp_q];
      p1_loop_product_q <= 26'(p0_chirp_q) * 26'(RECIP[n_tx]);
      p1_single_q       <= n_tx == 4'd1;
    end
  end

  logic [8:0] p1_loop;
  logic [9:0] window_raddr;

  assign p1_loop = p1_single_q ? p1_chirp_q : 9'(p1_loop_product_q >> 16);
  assign window_raddr = {job_tag.slot, p1_loop[8:1]};

  logic p2_valid_q;
  logic [AXI_DATA_W-1:0] p2_data_q;
  logic [8:0] p2_chirp_q;
  logic [2:0] p2_beat_q;
  logic p2_side_q;
  logic p2_upper_q;
  logic [3:0] p2_shift_q;
  logic p2_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid_q) begin
      p2_data_q  <= p1_data_q;
      p2_chirp_q <= p1_chirp_q;
      p2_beat_q  <= p1_beat_q;
      p2_side_q  <= p1_side_q;
      p2_upper_q <= p1_upper_q;
      p2_shift_q <= (max_exp > p1_exp_q) ? max_exp - p1_exp_q : '0;
      p2_odd_q   <= p1_loop[0];
    end
  end

  logic [31:0] window_word;

  prs_ram_1r1w #(
      .DEPTH (NUM_SLOTS * IMG_DWIN_WORDS),
      .DATA_W(32)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (cfg_valid && cfg.table_id == TBL_DWIN),
      .waddr     ({cfg.slot, cfg.addr[7:0]}),
      .wdata     (cfg.data),
      .re        (p1_valid_q),
      .raddr     (window_raddr),
      .rdata     (window_word),
      .ecc_corr  (win_ecc_corr),
      .ecc_uncorr(win_ecc_uncorr),
      .ecc_addr  (win_ecc_addr),
      .inj_arm   (win_inj_arm),
      .inj_double(win_inj_double),
      .inj_done  (win_inj_done)
  );

  // alignment to the largest exponent of the frame; the window word is registered as it leaves the ram
  logic p3_valid_q;
  logic [31:0] p3_window_word_q;
  logic p3_odd_q;
  logic signed [15:0][15:0] p3_aligned_q;
  logic [8:0] p3_chirp_q;
  logic [2:0] p3_beat_q;
  logic p3_side_q;
  logic p3_upper_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_window_word_q <= window_word;
      p3_odd_q         <= p2_odd_q;
      for (int j = 0; j < 16; j++) begin
        p3_aligned_q[j] <= align(p2_data_q[16*j+:16], p2_shift_q);
      end
      p3_chirp_q <= p2_chirp_q;
      p3_beat_q  <= p2_beat_q;
      p3_side_q  <= p2_side_q;
      p3_upper_q <= p2_upper_q;
    end
  end

  // window multiply in two halves: signed upper byte and unsigned lower byte of the coefficient
  logic signed [15:0] p3_window;

  assign p3_window = p3_odd_q ? p3_window_word_q[31:16] : p3_window_word_q[15:0];

  logic p4_valid_q;
  logic signed [15:0][23:0] p4_high_q;
  logic signed [15:0][24:0] p4_low_q;
  logic [8:0] p4_chirp_q;
  logic [2:0] p4_beat_q;
  logic p4_side_q;
  logic p4_upper_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid_q) begin
      for (int j = 0; j < 16; j++) begin
        p4_high_q[j] <= 24'($signed(p3_aligned_q[j]) * $signed(p3_window[15:8]));
        p4_low_q[j]  <= 25'($signed(p3_aligned_q[j]) * $signed({1'b0, p3_window[7:0]}));
      end
      p4_chirp_q <= p3_chirp_q;
      p4_beat_q  <= p3_beat_q;
      p4_side_q  <= p3_side_q;
      p4_upper_q <= p3_upper_q;
    end
  end

  // sum of the halves
  logic p5_valid_q;
  logic signed [15:0][31:0] p5_product_q;
  logic [8:0] p5_chirp_q;
  logic [2:0] p5_beat_q;
  logic p5_side_q;
  logic p5_upper_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p4_valid_q) begin
      for (int j = 0; j < 16; j++) begin
        p5_product_q[j] <= (32'($signed(p4_high_q[j])) <<< 8) + 32'($signed(p4_low_q[j]));
      end
      p5_chirp_q <= p4_chirp_q;
      p5_beat_q  <= p4_beat_q;
      p5_side_q  <= p4_side_q;
      p5_upper_q <= p4_upper_q;
    end
  end

  // window rounding and corner-turn write; the upper half of the loops goes four banks on
  logic p6_valid_q;
  logic [BEAT_SAMPLES-1:0][SAMPLE_W*2-1:0] p6_samples_q;
  logic [11:0] p6_addr_q;
  logic p6_side_q;
  logic p6_upper_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p6_valid_q <= 1'b0;
      p6_side_q  <= 1'b0;
    end else begin
      p6_valid_q <= p5_valid_q;
      if (p5_valid_q) begin
        p6_side_q <= p5_side_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p5_valid_q) begin
      for (int k = 0; k < BEAT_SAMPLES; k++) begin
        p6_samples_q[k] <= {round_window(p5_product_q[2*k+1]), round_window(p5_product_q[2*k])};
      end
      p6_addr_q  <= {p5_chirp_q, p5_beat_q};
      p6_upper_q <= p5_upper_q;
    end
  end

  assign ct_we   = {p6_valid_q && p6_side_q, p6_valid_q && !p6_side_q};
  assign ct_addr = p6_addr_q;

  always_comb begin
    for (int bank = 0; bank < BEAT_SAMPLES; bank++) begin
      ct_wdata[bank] = p6_samples_q[3'(bank)-{p6_upper_q, 2'b00}];
    end
  end

  // a side is full when every beat of its group is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_beats_q <= '0;
    end else if (job_start) begin
      side_beats_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (side_release[s]) begin
          side_beats_q[s] <= '0;
        end else if (ct_we[s]) begin
          side_beats_q[s] <= side_beats_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_side
    assign side_count_done[s] = side_beats_q[s] == group_beats;
  end

  assign side_full = side_count_done;

  // idle waits for the sample pipeline too, because beats of an aborted job still in it would be
  // written into the corner turn after the next job has started
  assign idle = (state_q == ST_IDLE || state_q == ST_DONE) && outstanding_q == '0 && !req_valid_q
                && !(p0_valid_q || p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q || p5_valid_q ||
                  p6_valid_q);

  function automatic logic signed [15:0] align(input logic signed [15:0] value,
                                               input logic [3:0] shift);
    logic signed [16:0] biased;
    if (shift == 0) begin
      return value;
    end
    biased = 17'(value) + 17'(17'sd1 <<< (shift - 1));
    return 16'(biased >>> shift);
  endfunction

  function automatic logic [15:0] round_window(input logic signed [31:0] product);
    logic signed [31:0] rounded;
    rounded = (product + 32'sd16384) >>> 15;
    if (rounded > 32'sd32767) begin
      return 16'h7fff;
    end else if (rounded < -32'sd32768) begin
      return 16'h8000;
    end
    return rounded[15:0];
  endfunction

  logic unused_rdat;
  assign unused_rdat = ^{rdat.tag, rdat.err, rdat.offset[14:13]};

endmodule
