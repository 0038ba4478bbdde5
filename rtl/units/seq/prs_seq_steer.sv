module prs_seq_steer
  import prs_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // one matrix read per start
    input  logic                      start,
    input  logic     [AXI_ADDR_W-1:0] base,
    input  logic     [     CHIRP_W:0] beats,
    input  prs_tag_t                  tag,
    output logic                      busy,
    output logic                      read_err,
    output logic                      ecc_err,

    // matrix beats in address order
    output logic                  beat_valid,
    output logic [AXI_DATA_W-1:0] beat,

    // read port
    output logic        seq_axi_rd_valid,
    input  logic        axi_seq_rd_ready,
    output prs_rd_req_t seq_axi_rd,
    input  logic        axi_seq_rdat_valid,
    // beats are placed by offset, so the tag and last flag are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  prs_rd_dat_t axi_seq_rdat,
    /* verilator lint_on UNUSEDSIGNAL */

    // ecc of the reorder buffer
    input  prs_ecc_inj_t  regs_seq_ecc_inj,
    output logic          inj_done,
    output logic          ram_corr,
    output logic          ram_uncorr,
    output prs_ecc_info_t ecc_info
);

  localparam int unsigned BURST_BEATS = AXI_BURST_MAX;
  localparam int unsigned BURST_BYTES = BURST_BEATS * AXI_DATA_W / 8;
  localparam int unsigned BUF_BEATS = STEER_BUF_BEATS;
  localparam int unsigned BUF_ADDR_W = STEER_BUF_ADDR_W;
  localparam int unsigned COUNT_W = CHIRP_W + 1;

  logic                      active_q;
  logic                      err_q;
  prs_tag_t                  tag_q;
  logic     [AXI_ADDR_W-1:0] addr_q;
  logic     [   COUNT_W-1:0] issue_left_q;
  logic     [   COUNT_W-1:0] consume_left_q;
  logic     [BUF_ADDR_W-1:0] req_ptr_q;
  logic     [  BUF_ADDR_W:0] held_q;
  logic                      req_valid_q;
  logic     [ AXI_LEN_W-1:0] req_len_q;
  logic     [ BUF_BEATS-1:0] filled_q;
  logic     [BUF_ADDR_W-1:0] read_ptr_q;
  logic                      read_valid_q;

  logic     [ AXI_LEN_W-1:0] next_len;
  logic     [  BUF_ADDR_W:0] next_beats;
  logic                      request;
  logic                      issue;
  logic                      read_en;
  logic     [BUF_ADDR_W-1:0] fill_addr;
  logic                      ecc_err_q;
  logic     [BUF_ADDR_W-1:0] ram_ecc_addr;
  logic                      ram_inj_arm;

  // bursts of 16 beats (512 bytes) from a 4 KB aligned base never cross a 4 KB boundary
  assign next_len   = (issue_left_q > COUNT_W'(BURST_BEATS)) ? AXI_LEN_W'(BURST_BEATS - 1)
                                                             : AXI_LEN_W'(issue_left_q - 1'b1);
  assign next_beats = (BUF_ADDR_W + 1)'(next_len) + 1'b1;
  assign request    = active_q && !req_valid_q && (issue_left_q != '0)
                      && ((held_q + next_beats) <= (BUF_ADDR_W + 1)'(BUF_BEATS));
  assign issue = req_valid_q && axi_seq_rd_ready;
  assign read_en = active_q && (consume_left_q != '0) && filled_q[read_ptr_q];
  assign fill_addr = BUF_ADDR_W'(axi_seq_rdat.offset);

  // requests; buffer space is reserved when a burst is requested, so every burst in
  // flight has its beats' places in the reorder buffer
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_q       <= 1'b0;
      tag_q          <= '0;
      addr_q         <= '0;
      issue_left_q   <= '0;
      consume_left_q <= '0;
      req_ptr_q      <= '0;
      req_valid_q    <= 1'b0;
      req_len_q      <= '0;
    end else if (start) begin
      active_q       <= beats != '0;
      tag_q          <= tag;
      addr_q         <= base;
      issue_left_q   <= beats;
      consume_left_q <= beats;
      req_ptr_q      <= '0;
      req_valid_q    <= 1'b0;
    end else begin
      if (request) begin
        req_valid_q  <= 1'b1;
        req_len_q    <= next_len;
        issue_left_q <= issue_left_q - COUNT_W'(next_beats);
      end else if (issue) begin
        req_valid_q <= 1'b0;
        addr_q      <= addr_q + AXI_ADDR_W'(BURST_BYTES);
        req_ptr_q   <= req_ptr_q + BUF_ADDR_W'(BURST_BEATS);
      end
      if (read_en) begin
        consume_left_q <= consume_left_q - 1'b1;
        if (consume_left_q == COUNT_W'(1)) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      held_q <= '0;
    end else if (start) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (request ? next_beats : '0) - (BUF_ADDR_W + 1)'(read_en);
    end
  end

  // reorder buffer, written by offset and read in address order
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      filled_q <= '0;
    end else if (start) begin
      filled_q <= '0;
    end else begin
      for (int index = 0; index < BUF_BEATS; index++) begin
        if (axi_seq_rdat_valid && fill_addr == BUF_ADDR_W'(index)) begin
          filled_q[index] <= 1'b1;
        end else if (read_en && read_ptr_q == BUF_ADDR_W'(index)) begin
          filled_q[index] <= 1'b0;
        end
      end
    end
  end

  assign ram_inj_arm = regs_seq_ecc_inj.arm && regs_seq_ecc_inj.ram == RAM_STEER_REO
      && regs_seq_ecc_inj.inst == '0;

  prs_ram_1r1w #(
      .DEPTH (BUF_BEATS),
      .DATA_W(AXI_DATA_W)
  ) u_buf_ram (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .we        (axi_seq_rdat_valid),
      .waddr     (fill_addr),
      .wdata     (axi_seq_rdat.data),
      .re        (read_en),
      .raddr     (read_ptr_q),
      .rdata     (beat),
      .ecc_corr  (ram_corr),
      .ecc_uncorr(ram_uncorr),
      .ecc_addr  (ram_ecc_addr),
      .inj_arm   (ram_inj_arm),
      .inj_double(regs_seq_ecc_inj.double_bit),
      .inj_done  (inj_done)
  );

  assign ecc_info = '{
          ram: RAM_STEER_REO,
          inst: '0,
          addr: 16'(ram_ecc_addr),
          tag_valid: 1'b0,
          tag: '0
      };

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_ptr_q   <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_en;
      if (start) begin
        read_ptr_q <= '0;
      end else if (read_en) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // a read error or an uncorrectable buffer word fails the check once every beat is back
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      err_q <= 1'b0;
    end else if (start) begin
      err_q <= 1'b0;
    end else if (axi_seq_rdat_valid && axi_seq_rdat.err) begin
      err_q <= 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ecc_err_q <= 1'b0;
    end else if (start) begin
      ecc_err_q <= 1'b0;
    end else if (ram_uncorr) begin
      ecc_err_q <= 1'b1;
    end
  end

  assign busy              = active_q | read_valid_q;
  assign read_err          = err_q;
  assign ecc_err           = ecc_err_q;
  assign beat_valid        = read_valid_q;

  assign seq_axi_rd_valid  = req_valid_q;
  assign seq_axi_rd.addr   = addr_q;
  assign seq_axi_rd.len    = req_len_q;
  assign seq_axi_rd.tag    = tag_q;
  assign seq_axi_rd.offset = BUF_OFFSET_W'(req_ptr_q);

endmodule
