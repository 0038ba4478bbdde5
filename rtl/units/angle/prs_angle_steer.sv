module prs_angle_steer
  import prs_pkg::*;
#(
    localparam int BUF_BEATS  = 64,
    localparam int BUF_ADDR_W = $clog2(BUF_BEATS),
    localparam int STREAM_W   = 14
) (
    input logic core_clk,
    input logic core_rst_n,

    // stream control
    input  logic                      engine_steer_start,
    input  logic     [AXI_ADDR_W-1:0] engine_steer_base,
    input  logic     [  STREAM_W-1:0] engine_steer_beats,
    input  prs_tag_t                  engine_steer_tag,
    input  logic                      engine_steer_truncate,
    input  logic                      engine_steer_go,
    output logic                      steer_engine_done,

    // coefficients in address order
    output logic             steer_engine_valid,
    output prs_cplx_t        steer_engine_coef,
    output logic      [31:0] steer_engine_crc,

    // memory reads
    output logic        steer_axi_rd_valid,
    input  logic        axi_steer_rd_ready,
    output prs_rd_req_t steer_axi_rd,
    input  logic        axi_steer_rdat_valid,
    // an error response aborts the frame through the sequencer, so only data and offset are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  prs_rd_dat_t axi_steer_rdat,
    /* verilator lint_on UNUSEDSIGNAL */

    // ecc
    input  logic                  engine_steer_inj_arm,
    input  logic                  engine_steer_inj_double,
    output logic                  steer_engine_inj_done,
    output logic                  steer_engine_ecc_corr,
    output logic                  steer_engine_ecc_uncorr,
    output logic [BUF_ADDR_W-1:0] steer_engine_ecc_addr
);

  localparam logic [31:0] CRC_POLY = 32'hEDB88320;

  function automatic logic [31:0] crc32_word(input logic [31:0] crc, input logic [31:0] data);
    logic [31:0] value;
    value = crc ^ data;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      value = value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  // stream state, beats are counted as issued when their request is formed
  logic     [  STREAM_W-1:0] limit_q;
  logic     [  STREAM_W-1:0] issued_q;
  logic     [  STREAM_W-1:0] fetched_q;
  logic     [  STREAM_W-1:0] consumed_q;
  // the steering base is 4 KB aligned by the commit range check
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [AXI_ADDR_W-1:0] base_q;
  /* verilator lint_on UNUSEDSIGNAL */
  prs_tag_t                  tag_q;
  logic     [ BUF_BEATS-1:0] landed_q;

  // request generation
  logic     [  STREAM_W-1:0] remain;
  logic     [           7:0] to_page;
  logic     [           4:0] burst_beats;
  logic     [  STREAM_W-1:0] in_buffer;
  logic                      req_fire;
  logic                      req_form;

  assign remain    = limit_q - issued_q;
  assign to_page   = 8'd128 - {1'b0, issued_q[6:0]};
  assign in_buffer = issued_q - fetched_q;

  always_comb begin
    burst_beats = 5'd16;
    if (remain < STREAM_W'(burst_beats)) begin
      burst_beats = 5'(remain);
    end
    if (to_page < 8'(burst_beats)) begin
      burst_beats = 5'(to_page);
    end
  end

  assign req_fire = steer_axi_rd_valid & axi_steer_rd_ready;
  assign req_form = (!steer_axi_rd_valid || req_fire) && !engine_steer_start && !engine_steer_truncate
                    && (remain != '0) && ((in_buffer + STREAM_W'(burst_beats)) <= STREAM_W'(BUF_BEATS));

  // the base is 4 KB aligned, so the beat count carries straight into bit 12
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      steer_axi_rd_valid <= 1'b0;
    end else if (req_form) begin
      steer_axi_rd_valid <= 1'b1;
    end else if (req_fire) begin
      steer_axi_rd_valid <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      steer_axi_rd <= '0;
    end else if (req_form) begin
      steer_axi_rd.addr <= {
        base_q[AXI_ADDR_W-1:12] + (AXI_ADDR_W - 12)'(issued_q >> 7), issued_q[6:0], 5'd0
      };
      steer_axi_rd.len <= AXI_LEN_W'(burst_beats - 5'd1);
      steer_axi_rd.tag <= tag_q;
      steer_axi_rd.offset <= BUF_OFFSET_W'(issued_q[BUF_ADDR_W-1:0]);
    end
  end

  // stream counters
  logic                       fetch;
  logic                       fetch_q;
  logic                       pop;
  logic                       cur_full_q;
  logic      [           2:0] cur_index_q;
  prs_cplx_t [           7:0] cur_q;
  logic                       next_full_q;
  prs_cplx_t [           7:0] next_q;
  logic      [AXI_DATA_W-1:0] buf_rdata;
  logic                       cur_drain;

  // a truncated stream ends with the beats already requested
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      limit_q  <= '0;
      issued_q <= '0;
      base_q   <= '0;
      tag_q    <= '0;
    end else if (engine_steer_start) begin
      limit_q  <= engine_steer_beats;
      issued_q <= '0;
      base_q   <= engine_steer_base;
      tag_q    <= engine_steer_tag;
    end else if (engine_steer_truncate) begin
      limit_q <= issued_q;
    end else if (req_form) begin
      issued_q <= issued_q + STREAM_W'(burst_beats);
    end
  end

  assign steer_engine_done = consumed_q == limit_q;

  // beat buffer, written by offset as beats return in any order
  logic [BUF_ADDR_W-1:0] fetch_addr;

  assign fetch_addr = fetched_q[BUF_ADDR_W-1:0];
  assign fetch = (fetched_q != issued_q) && landed_q[fetch_addr] && !next_full_q && !fetch_q;

  prs_ram_1r1w #(
      .DEPTH (BUF_BEATS),
      .DATA_W(AXI_DATA_W)
  ) u_buf_ram (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .we        (axi_steer_rdat_valid),
      .waddr     (axi_steer_rdat.offset[BUF_ADDR_W-1:0]),
      .wdata     (axi_steer_rdat.data),
      .re        (fetch),
      .raddr     (fetch_addr),
      .rdata     (buf_rdata),
      .ecc_corr  (steer_engine_ecc_corr),
      .ecc_uncorr(steer_engine_ecc_uncorr),
      .ecc_addr  (steer_engine_ecc_addr),
      .inj_arm   (engine_steer_inj_arm),
      .inj_double(engine_steer_inj_double),
      .inj_done  (steer_engine_inj_done)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      landed_q <= '0;
    end else begin
      for (int beat = 0; beat < BUF_BEATS; beat++) begin
        if (axi_steer_rdat_valid && (axi_steer_rdat.offset[BUF_ADDR_W-1:0] == BUF_ADDR_W'(beat))) begin
          landed_q[beat] <= 1'b1;
        end else if (fetch && (fetch_addr == BUF_ADDR_W'(beat))) begin
          landed_q[beat] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fetched_q <= '0;
      fetch_q   <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (engine_steer_start) begin
        fetched_q <= '0;
      end else if (fetch) begin
        fetched_q <= fetched_q + 1'b1;
      end
    end
  end

  // two beat registers keep one coefficient per cycle across beat boundaries
  assign pop       = cur_full_q && engine_steer_go;
  assign cur_drain = !cur_full_q || (pop && (cur_index_q == 3'd7));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      next_full_q <= 1'b0;
    end else if (fetch_q) begin
      next_full_q <= 1'b1;
    end else if (cur_drain) begin
      next_full_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (fetch_q) begin
      next_q <= buf_rdata;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cur_full_q  <= 1'b0;
      cur_index_q <= '0;
    end else if (cur_drain) begin
      cur_full_q  <= next_full_q;
      cur_index_q <= '0;
    end else if (pop) begin
      cur_index_q <= cur_index_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (cur_drain && next_full_q) begin
      cur_q <= next_q;
    end
  end

  assign steer_engine_valid = pop;
  assign steer_engine_coef  = cur_q[cur_index_q];

  // consumption count and crc
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      consumed_q       <= '0;
      steer_engine_crc <= '1;
    end else if (engine_steer_start) begin
      consumed_q       <= '0;
      steer_engine_crc <= '1;
    end else if (pop) begin
      if (cur_index_q == 3'd7) begin
        consumed_q <= consumed_q + 1'b1;
      end
      steer_engine_crc <= crc32_word(steer_engine_crc, steer_engine_coef);
    end
  end

endmodule
