module prs_angle_gather
  import prs_pkg::*;
#(
    localparam int LANES      = 32,
    localparam int LANE_W     = $clog2(LANES),
    localparam int WORD_W     = 5,
    localparam int VEC_ADDR_W = 1 + WORD_W,
    localparam int CAL_DEPTH  = NUM_SLOTS * 24,
    localparam int CAL_ADDR_W = $clog2(CAL_DEPTH),
    localparam int CELL_W     = RANGE_W + DOP_W
) (
    input logic core_clk,
    input logic core_rst_n,

    // frame constants
    input prs_tag_t                  angle_gather_tag,
    // the base is 4 KB aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [AXI_ADDR_W-1:0] angle_gather_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [           3:0] angle_gather_n_tx,
    input logic     [           3:0] angle_gather_dop_log2,
    input logic                      angle_gather_buf,

    // detections of the batch, in lane order
    input  logic               angle_gather_push,
    input  logic [ LANE_W-1:0] angle_gather_lane,
    input  logic [RANGE_W-1:0] angle_gather_range,
    input  logic [  DOP_W-1:0] angle_gather_dop,
    input  logic [   LANE_W:0] angle_gather_count,
    input  logic               angle_gather_reset,
    input  logic               angle_gather_stop,
    output logic               gather_angle_idle,

    // watermark
    input prs_mark_t dfft_angle_mark,

    // calibration table loads
    input logic        seq_angle_cfg_valid,
    input prs_cfg_wr_t seq_angle_cfg,

    // memory reads
    output logic        gather_axi_rd_valid,
    input  logic        axi_gather_rd_ready,
    output prs_rd_req_t gather_axi_rd,
    input  logic        axi_gather_rdat_valid,
    // an error response aborts the frame through the sequencer, so only data and offset are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  prs_rd_dat_t axi_gather_rdat,
    /* verilator lint_on UNUSEDSIGNAL */

    // calibrated vector words to the lanes
    output logic                       gather_lane_we,
    output logic      [    LANE_W-1:0] gather_lane_sel,
    output logic      [VEC_ADDR_W-1:0] gather_lane_waddr,
    output prs_cplx_t [           7:0] gather_lane_wdata,

    // ecc of the calibration banks
    input  logic [                7:0] angle_gather_inj_arm,
    input  logic                       angle_gather_inj_double,
    output logic                       gather_angle_inj_done,
    output logic [7:0]                 gather_angle_ecc_corr,
    output logic [7:0]                 gather_angle_ecc_uncorr,
    output logic [7:0][          15:0] gather_angle_ecc_addr
);

  localparam int BEATS_W = 10;

  // detection cells, one per lane
  logic [LANES-1:0][CELL_W-1:0] cell_q;

  always_ff @(posedge core_clk) begin
    if (angle_gather_push) begin
      cell_q[angle_gather_lane] <= (CELL_W'(angle_gather_range) << angle_gather_dop_log2)
                                   | CELL_W'(angle_gather_dop);
    end
  end

  // watermark check of the next lane
  logic [   LANE_W:0] issue_lane_q;
  logic [RANGE_W-1:0] issue_range;
  logic               mark_ok;
  logic               lane_pending;

  assign issue_range = RANGE_W'(cell_q[issue_lane_q[LANE_W-1:0]] >> angle_gather_dop_log2);
  assign lane_pending = (issue_lane_q < angle_gather_count) && !angle_gather_stop;
  assign mark_ok = dfft_angle_mark.valid && (frame_after(
      dfft_angle_mark.frame, angle_gather_tag.frame
  ) || ((dfft_angle_mark.frame == angle_gather_tag.frame) &&
        (dfft_angle_mark.range_bin >= issue_range)));

  // address of the lane vector: base + cell x 64 n_tx, split at bit 12
  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_MULT,
    ISSUE_ADDR,
    ISSUE_BURST
  } issue_state_e;

  issue_state_e                  issue_state_q;
  logic         [    CELL_W+3:0] product_q;
  logic         [AXI_ADDR_W-1:0] addr_q;
  logic         [    WORD_W-1:0] word_q;
  logic         [    WORD_W-1:0] words;
  logic         [    WORD_W-1:0] remain;
  logic         [           7:0] to_page;
  logic         [           4:0] burst_beats;
  logic                          req_fire;
  logic         [AXI_ADDR_W-1:0] offset_full;

  assign words       = {angle_gather_n_tx, 1'b0};
  assign remain      = words - word_q;
  assign to_page     = 8'd128 - {1'b0, addr_q[11:5]};
  assign req_fire    = gather_axi_rd_valid & axi_gather_rd_ready;
  assign offset_full = AXI_ADDR_W'({product_q, 6'd0});

  always_comb begin
    burst_beats = 5'd16;
    if (5'(remain) < burst_beats) begin
      burst_beats = 5'(remain);
    end
    if (to_page < 8'(burst_beats)) begin
      burst_beats = 5'(to_page);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issue_state_q       <= ISSUE_IDLE;
      issue_lane_q        <= '0;
      product_q           <= '0;
      addr_q              <= '0;
      word_q              <= '0;
      gather_axi_rd_valid <= 1'b0;
      gather_axi_rd       <= '0;
    end else if (angle_gather_reset) begin
      issue_state_q       <= ISSUE_IDLE;
      issue_lane_q        <= '0;
      gather_axi_rd_valid <= 1'b0;
    end else begin
      unique case (issue_state_q)
        ISSUE_IDLE: begin
          if (lane_pending && mark_ok) begin
            product_q     <= (CELL_W + 4)'(cell_q[issue_lane_q[LANE_W-1:0]] * angle_gather_n_tx);
            issue_state_q <= ISSUE_MULT;
          end
        end
        ISSUE_MULT: begin
          addr_q <= {
            angle_gather_base[AXI_ADDR_W-1:12] + offset_full[AXI_ADDR_W-1:12], offset_full[11:0]
          };
          word_q <= '0;
          issue_state_q <= ISSUE_ADDR;
        end
        ISSUE_ADDR: begin
          if (angle_gather_stop) begin
            issue_state_q <= ISSUE_IDLE;
          end else begin
            gather_axi_rd_valid <= 1'b1;
            gather_axi_rd.addr <= addr_q;
            gather_axi_rd.len <= AXI_LEN_W'(burst_beats - 5'd1);
            gather_axi_rd.tag <= angle_gather_tag;
            gather_axi_rd.offset <= BUF_OFFSET_W'({
              angle_gather_buf, issue_lane_q[LANE_W-1:0], word_q
            });
            word_q <= word_q + WORD_W'(burst_beats);
            addr_q[11:0] <= addr_q[11:0] + 12'({burst_beats, 5'd0});
            if (to_page == 8'(burst_beats)) begin
              addr_q[AXI_ADDR_W-1:12] <= addr_q[AXI_ADDR_W-1:12] + 1'b1;
            end
            issue_state_q <= ISSUE_BURST;
          end
        end
        default: begin
          if (req_fire) begin
            gather_axi_rd_valid <= 1'b0;
            if (word_q == words) begin
              issue_lane_q  <= issue_lane_q + 1'b1;
              issue_state_q <= ISSUE_IDLE;
            end else begin
              issue_state_q <= ISSUE_ADDR;
            end
          end
        end
      endcase
    end
  end

  // beats requested and landed in this batch
  logic [BEATS_W-1:0] issued_q;
  logic [BEATS_W-1:0] landed_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issued_q <= '0;
    end else if (angle_gather_reset) begin
      issued_q <= '0;
    end else if (req_fire) begin
      issued_q <= issued_q + BEATS_W'(gather_axi_rd.len) + 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      landed_q <= '0;
    end else if (angle_gather_reset) begin
      landed_q <= '0;
    end else if (gather_lane_we) begin
      landed_q <= landed_q + 1'b1;
    end
  end

  assign gather_angle_idle = (issue_state_q == ISSUE_IDLE) && !lane_pending && (landed_q == issued_q);

  // calibration banks, bank k holds the gains of channels 8 j + k
  logic [CAL_ADDR_W-1:0]       cfg_addr;
  logic                        cfg_cal;
  logic [CAL_ADDR_W-1:0]       cal_raddr;
  logic [           7:0][31:0] cal_rdata;
  logic [           7:0]       cal_inj_done;
  // the table address below replaces the ram address
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0][CAL_ADDR_W-1:0]  cal_ram_ecc_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CAL_ADDR_W-1:0] cal_index(input logic [SLOT_W-1:0] slot,
                                                      input logic [WORD_W-1:0] word);
    return CAL_ADDR_W'({slot, 4'd0}) + CAL_ADDR_W'({slot, 3'd0}) + CAL_ADDR_W'(word);
  endfunction

  assign cfg_cal  = seq_angle_cfg_valid && (seq_angle_cfg.table_id == TBL_CAL);
  assign cfg_addr = cal_index(seq_angle_cfg.slot, seq_angle_cfg.addr[7:3]);

  // landing stage: offset gives buffer, lane and word
  logic      [BUF_OFFSET_W-1:0] land_offset;
  logic                         land_l1;
  logic      [      LANE_W-1:0] lane_l1;
  logic      [  VEC_ADDR_W-1:0] waddr_l1;
  prs_cplx_t [             7:0] data_l1;

  assign land_offset = axi_gather_rdat.offset;
  assign cal_raddr   = cal_index(angle_gather_tag.slot, land_offset[WORD_W-1:0]);

  for (genvar bank = 0; bank < 8; bank++) begin : g_cal
    prs_ram_1r1w #(
        .DEPTH (CAL_DEPTH),
        .DATA_W(32)
    ) u_cal_ram (
        .clk       (core_clk),
        .rst_n     (core_rst_n),
        .we        (cfg_cal && (seq_angle_cfg.addr[2:0] == 3'(bank))),
        .waddr     (cfg_addr),
        .wdata     (seq_angle_cfg.data),
        .re        (axi_gather_rdat_valid),
        .raddr     (cal_raddr),
        .rdata     (cal_rdata[bank]),
        .ecc_corr  (gather_angle_ecc_corr[bank]),
        .ecc_uncorr(gather_angle_ecc_uncorr[bank]),
        .ecc_addr  (cal_ram_ecc_addr[bank]),
        .inj_arm   (angle_gather_inj_arm[bank]),
        .inj_double(angle_gather_inj_double),
        .inj_done  (cal_inj_done[bank])
    );
  end

  assign gather_angle_inj_done = |cal_inj_done;

  // reported as the table address, slot in bits 10:9 and channel 8 j + k below, for the repair
  logic [SLOT_W-1:0] cal_read_slot_q;
  logic [WORD_W-1:0] cal_read_word_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cal_read_slot_q <= '0;
      cal_read_word_q <= '0;
    end else if (axi_gather_rdat_valid) begin
      cal_read_slot_q <= angle_gather_tag.slot;
      cal_read_word_q <= land_offset[WORD_W-1:0];
    end
  end

  for (genvar bank = 0; bank < 8; bank++) begin : g_cal_addr
    assign gather_angle_ecc_addr[bank] = {5'd0, cal_read_slot_q, 1'b0, cal_read_word_q, 3'(bank)};
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      land_l1 <= 1'b0;
    end else begin
      land_l1 <= axi_gather_rdat_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (axi_gather_rdat_valid) begin
      lane_l1  <= land_offset[WORD_W+:LANE_W];
      waddr_l1 <= {land_offset[WORD_W+LANE_W], land_offset[WORD_W-1:0]};
      data_l1  <= axi_gather_rdat.data;
    end
  end

  // calibration products
  logic                               land_l2;
  logic        [    LANE_W-1:0]       lane_l2;
  logic        [VEC_ADDR_W-1:0]       waddr_l2;
  logic signed [           7:0][31:0] prod_ii_l2;
  logic signed [           7:0][31:0] prod_qq_l2;
  logic signed [           7:0][31:0] prod_iq_l2;
  logic signed [           7:0][31:0] prod_qi_l2;
  prs_cplx_t   [           7:0]       gain;

  assign gain = cal_rdata;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      land_l2 <= 1'b0;
    end else begin
      land_l2 <= land_l1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (land_l1) begin
      lane_l2  <= lane_l1;
      waddr_l2 <= waddr_l1;
      for (int k = 0; k < 8; k++) begin
        prod_ii_l2[k] <= data_l1[k].i * gain[k].i;
        prod_qq_l2[k] <= data_l1[k].q * gain[k].q;
        prod_iq_l2[k] <= data_l1[k].i * gain[k].q;
        prod_qi_l2[k] <= data_l1[k].q * gain[k].i;
      end
    end
  end

  // complex sums
  logic                               land_l3;
  logic        [    LANE_W-1:0]       lane_l3;
  logic        [VEC_ADDR_W-1:0]       waddr_l3;
  logic signed [           7:0][32:0] sum_i_l3;
  logic signed [           7:0][32:0] sum_q_l3;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      land_l3 <= 1'b0;
    end else begin
      land_l3 <= land_l2;
    end
  end

  always_ff @(posedge core_clk) begin
    if (land_l2) begin
      lane_l3  <= lane_l2;
      waddr_l3 <= waddr_l2;
      for (int k = 0; k < 8; k++) begin
        sum_i_l3[k] <= 33'($signed(prod_ii_l2[k])) - 33'($signed(prod_qq_l2[k]));
        sum_q_l3[k] <= 33'($signed(prod_iq_l2[k])) + 33'($signed(prod_qi_l2[k]));
      end
    end
  end

  // round by 14
  logic                               land_l4_q;
  logic        [    LANE_W-1:0]       lane_l4;
  logic        [VEC_ADDR_W-1:0]       waddr_l4;
  logic signed [           7:0][18:0] round_i_l4;
  logic signed [           7:0][18:0] round_q_l4;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      land_l4_q <= 1'b0;
    end else begin
      land_l4_q <= land_l3;
    end
  end

  always_ff @(posedge core_clk) begin
    if (land_l3) begin
      lane_l4  <= lane_l3;
      waddr_l4 <= waddr_l3;
      for (int k = 0; k < 8; k++) begin
        round_i_l4[k] <= 19'(($signed(sum_i_l3[k]) + 33'sd8192) >>> 14);
        round_q_l4[k] <= 19'(($signed(sum_q_l3[k]) + 33'sd8192) >>> 14);
      end
    end
  end


  // saturate and write
  function automatic logic signed [15:0] sat16(input logic signed [18:0] value);
    if (value > 19'sd32767) begin
      return 16'sh7fff;
    end else if (value < -19'sd32768) begin
      return -16'sh8000;
    end else begin
      return value[15:0];
    end
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gather_lane_we <= 1'b0;
    end else begin
      gather_lane_we <= land_l4_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (land_l4_q) begin
      gather_lane_sel   <= lane_l4;
      gather_lane_waddr <= waddr_l4;
      for (int k = 0; k < 8; k++) begin
        gather_lane_wdata[k].i <= sat16(round_i_l4[k]);
        gather_lane_wdata[k].q <= sat16(round_q_l4[k]);
      end
    end
  end

endmodule
