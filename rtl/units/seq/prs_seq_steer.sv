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

    // matrix words in address order
    output logic        word_valid,
    output logic [31:0] word,

    // read port
    output logic        seq_axi_rd_valid,
    input  logic        axi_seq_rd_ready,
    output prs_rd_req_t seq_axi_rd,
    input  logic        axi_seq_rdat_valid,
    // beats are placed by offset, so the tag and last flag are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  prs_rd_dat_t axi_seq_rdat
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BURST_BEATS = AXI_BURST_MAX;
  localparam int unsigned SLOT_IDX_W = $clog2(BURST_BEATS);
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_BEAT);
  localparam int unsigned BURST_BYTES = BURST_BEATS * AXI_DATA_W / 8;

  // one burst in flight, so the 16-beat reorder buffer stays within the flop limit
  logic     [BURST_BEATS-1:0][AXI_DATA_W-1:0] buffer_q;
  logic     [BURST_BEATS-1:0]                 filled_q;

  logic                                       active_q;
  logic                                       err_q;
  logic     [ AXI_ADDR_W-1:0]                 addr_q;
  logic     [      CHIRP_W:0]                 issue_left_q;
  logic     [      CHIRP_W:0]                 consume_left_q;
  prs_tag_t                                   tag_q;
  logic                                       req_valid_q;
  logic                                       burst_open_q;
  logic     [  AXI_LEN_W-1:0]                 burst_len_q;
  logic     [ SLOT_IDX_W-1:0]                 beat_ptr_q;
  logic     [ WORD_IDX_W-1:0]                 word_ptr_q;
  logic                                       word_valid_q;
  logic     [           31:0]                 word_q;

  logic                                       issue;
  logic                                       consume;
  logic                                       beat_done;
  logic                                       burst_done;
  logic     [  AXI_LEN_W-1:0]                 next_len;
  logic     [ SLOT_IDX_W-1:0]                 fill_idx;

  assign next_len  = (issue_left_q > (CHIRP_W + 1)'(BURST_BEATS)) ? AXI_LEN_W'(BURST_BEATS - 1)
                                                                  : AXI_LEN_W'(issue_left_q - 1'b1);
  assign issue = req_valid_q & axi_seq_rd_ready;
  assign consume = burst_open_q & filled_q[beat_ptr_q];
  assign beat_done = consume & (word_ptr_q == WORD_IDX_W'(WORDS_PER_BEAT - 1));
  assign burst_done = beat_done & (beat_ptr_q == SLOT_IDX_W'(burst_len_q));
  assign fill_idx = SLOT_IDX_W'(axi_seq_rdat.offset);

  // request one burst at a time, 512 bytes, so a 4 KB aligned base never crosses a boundary
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_q       <= 1'b0;
      err_q          <= 1'b0;
      addr_q         <= '0;
      issue_left_q   <= '0;
      consume_left_q <= '0;
      tag_q          <= '0;
      req_valid_q    <= 1'b0;
      burst_open_q   <= 1'b0;
      burst_len_q    <= '0;
    end else if (start) begin
      active_q       <= beats != '0;
      err_q          <= 1'b0;
      addr_q         <= base;
      issue_left_q   <= beats;
      consume_left_q <= beats;
      tag_q          <= tag;
      req_valid_q    <= 1'b0;
      burst_open_q   <= 1'b0;
    end else if (active_q) begin
      if (!req_valid_q && !burst_open_q && issue_left_q != '0) begin
        req_valid_q <= 1'b1;
        burst_len_q <= next_len;
      end else if (issue) begin
        req_valid_q  <= 1'b0;
        burst_open_q <= 1'b1;
        addr_q       <= addr_q + AXI_ADDR_W'(BURST_BYTES);
        issue_left_q <= issue_left_q - (CHIRP_W + 1)'(burst_len_q) - 1'b1;
      end
      if (burst_done) begin
        burst_open_q <= 1'b0;
      end
      if (beat_done) begin
        consume_left_q <= consume_left_q - 1'b1;
        if (consume_left_q == (CHIRP_W + 1)'(1)) begin
          active_q <= 1'b0;
        end
      end
      if (axi_seq_rdat_valid && axi_seq_rdat.err) begin
        err_q <= 1'b1;
      end
    end
  end

  // reorder buffer, filled by offset and drained in address order
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      filled_q <= '0;
    end else if (start) begin
      filled_q <= '0;
    end else begin
      for (int slot = 0; slot < BURST_BEATS; slot++) begin
        if (axi_seq_rdat_valid && fill_idx == SLOT_IDX_W'(slot)) begin
          filled_q[slot] <= 1'b1;
        end else if (beat_done && beat_ptr_q == SLOT_IDX_W'(slot)) begin
          filled_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (axi_seq_rdat_valid) begin
      buffer_q[fill_idx] <= axi_seq_rdat.data;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_ptr_q <= '0;
      word_ptr_q <= '0;
    end else if (start || (issue && !burst_open_q)) begin
      beat_ptr_q <= '0;
      word_ptr_q <= '0;
    end else if (consume) begin
      word_ptr_q <= word_ptr_q + 1'b1;
      if (beat_done) begin
        beat_ptr_q <= beat_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      word_valid_q <= 1'b0;
      word_q       <= '0;
    end else begin
      word_valid_q <= consume;
      if (consume) begin
        word_q <= buffer_q[beat_ptr_q][word_ptr_q*32+:32];
      end
    end
  end

  assign busy              = active_q | word_valid_q;
  assign read_err          = err_q;
  assign word_valid        = word_valid_q;
  assign word              = word_q;

  assign seq_axi_rd_valid  = req_valid_q;
  assign seq_axi_rd.addr   = addr_q;
  assign seq_axi_rd.len    = burst_len_q;
  assign seq_axi_rd.tag    = tag_q;
  assign seq_axi_rd.offset = '0;

endmodule
