module prs_post_ring
  import prs_pkg::*;
#(
    localparam int BUF_RECORDS = 64,
    localparam int SEQ_W       = $clog2(BUF_RECORDS) + 1,
    localparam int BURSTS      = 8,
    localparam int BURST_W     = $clog2(BURSTS),
    localparam int SKID        = 3
) (
    input logic core_clk,
    input logic core_rst_n,

    // records in send order
    input  logic                  post_ring_we,
    input  logic [     SEQ_W-2:0] post_ring_waddr,
    input  logic [AXI_DATA_W-1:0] post_ring_wdata,
    output logic [     SEQ_W-1:0] ring_post_sent,

    // closed bursts: low address word with its carry, beats minus one, tag, frame record
    input  logic                     post_ring_burst_valid,
    input  logic     [         32:0] post_ring_burst_addr,
    input  logic     [AXI_LEN_W-1:0] post_ring_burst_len,
    input  prs_tag_t                 post_ring_burst_tag,
    input  logic                     post_ring_burst_record,
    output logic                     ring_post_burst_full,
    input  logic     [          7:0] post_ring_base_hi,
    output logic                     ring_post_idle,

    // memory writes
    output logic                      post_axi_wr_valid,
    input  logic                      axi_post_wr_ready,
    output prs_wr_req_t               post_axi_wr,
    output logic                      post_axi_wdat_valid,
    input  logic                      axi_post_wdat_ready,
    output prs_wr_dat_t               post_axi_wdat,
    input  logic                      axi_post_wrsp_valid,
    input  prs_wr_rsp_t               axi_post_wrsp,
    output logic                      ring_post_wr_err,
    output logic        [FRAME_W-1:0] ring_post_wr_err_frame,
    output logic                      ring_post_wr_poison,
    output logic                      ring_post_record_bad,

    // ecc
    input  logic         post_ring_inj_arm,
    input  logic         post_ring_inj_double,
    output logic         ring_post_inj_done,
    output prs_ecc_evt_t ring_post_ecc_evt
);

  typedef struct packed {
    logic [32:0]          addr;
    logic [AXI_LEN_W-1:0] len;
    prs_tag_t             tag;
    logic                 record;
  } burst_t;

  // written records, always in sequence order
  logic [SEQ_W-1:0] written_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      written_q <= '0;
    end else if (post_ring_we) begin
      written_q <= written_q + 1'b1;
    end
  end

  // burst queues, one for the address channel and one for the data channel
  burst_t [ BURSTS-1:0] burst_q;
  logic   [  BURST_W:0] req_count_q;
  logic   [  BURST_W:0] dat_count_q;
  logic   [BURST_W-1:0] burst_wr_q;
  logic   [BURST_W-1:0] req_rd_q;
  logic   [BURST_W-1:0] dat_rd_q;
  logic                 req_pop;
  logic                 dat_pop;

  assign ring_post_burst_full = (req_count_q == (BURST_W + 1)'(BURSTS))
                                || (dat_count_q == (BURST_W + 1)'(BURSTS));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      burst_wr_q  <= '0;
      req_rd_q    <= '0;
      dat_rd_q    <= '0;
      req_count_q <= '0;
      dat_count_q <= '0;
    end else begin
      if (post_ring_burst_valid) begin
        burst_wr_q <= burst_wr_q + 1'b1;
      end
      if (req_pop) begin
        req_rd_q <= req_rd_q + 1'b1;
      end
      if (dat_pop) begin
        dat_rd_q <= dat_rd_q + 1'b1;
      end
      req_count_q <= req_count_q + (BURST_W + 1)'(post_ring_burst_valid) - (BURST_W + 1)'(req_pop);
      dat_count_q <= dat_count_q + (BURST_W + 1)'(post_ring_burst_valid) - (BURST_W + 1)'(dat_pop);
    end
  end

  always_ff @(posedge core_clk) begin
    if (post_ring_burst_valid) begin
      burst_q[burst_wr_q] <= '{
          addr: post_ring_burst_addr,
          len: post_ring_burst_len,
          tag: post_ring_burst_tag,
          record: post_ring_burst_record
      };
    end
  end

  // address channel
  burst_t req_head;

  assign req_head              = burst_q[req_rd_q];
  assign post_axi_wr_valid     = req_count_q != '0;
  assign post_axi_wr.addr      = {post_ring_base_hi + 8'(req_head.addr[32]), req_head.addr[31:0]};
  assign post_axi_wr.len       = req_head.len;
  assign post_axi_wr.tag       = req_head.tag;
  assign post_axi_wr.burst     = BURST_ID_W'(req_head.record);
  assign post_axi_wr.last_byte = '1;
  assign req_pop               = post_axi_wr_valid && axi_post_wr_ready;

  // Write responses are registered on entry: the response check reaches the frame record data and
  // so the buffer's ecc encoder, which leaves no room for the port budget. Every use below, the
  // outstanding count included, sees the same registered response.
  logic        wrsp_valid_q;
  prs_wr_rsp_t wrsp_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wrsp_valid_q <= 1'b0;
      wrsp_q       <= '0;
    end else begin
      wrsp_valid_q <= axi_post_wrsp_valid;
      if (axi_post_wrsp_valid) begin
        wrsp_q <= axi_post_wrsp;
      end
    end
  end

  // outstanding bursts
  logic [BURST_W+1:0] outstanding_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (BURST_W + 2)'(req_pop) - (BURST_W + 2)'(wrsp_valid_q);
    end
  end

  assign ring_post_wr_err       = wrsp_valid_q && wrsp_q.err;
  assign ring_post_wr_err_frame = wrsp_q.tag.frame;
  assign ring_post_wr_poison    = wrsp_valid_q && wrsp_q.poison;

  // bursts are answered in count only, and their identity marks only the frame record
  logic unused_burst;
  assign unused_burst = ^wrsp_q.burst[BURST_ID_W-1:1];

  // data channel: beats read from the buffer in order into a small skid fifo
  // the data channel needs only the burst length, tag and record flag
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t                                dat_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [     SEQ_W-1:0]               read_q;
  logic   [ AXI_LEN_W-1:0]               beat_q;
  logic                                  read_en;
  logic                                  read_q_valid;
  logic                                  read_last_q;
  logic   [AXI_DATA_W-1:0]               buf_rdata;
  logic   [           1:0]               skid_count_q;
  logic   [           1:0]               skid_rd_q;
  logic   [           1:0]               skid_wr_q;
  logic   [      SKID-1:0][AXI_DATA_W:0] skid_q;
  logic                                  skid_pop;
  logic                                  buf_corr;
  logic                                  buf_uncorr;
  logic   [     SEQ_W-2:0]               buf_ecc_addr;

  assign dat_head = burst_q[dat_rd_q];
  assign read_en  = (dat_count_q != '0) && (read_q != written_q)
                    && ((skid_count_q + 2'(read_q_valid)) < 2'(SKID));
  assign dat_pop = read_en && (beat_q == dat_head.len);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_q       <= '0;
      beat_q       <= '0;
      read_q_valid <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_q_valid <= read_en;
      if (read_en) begin
        read_q      <= read_q + 1'b1;
        beat_q      <= dat_pop ? '0 : beat_q + 1'b1;
        read_last_q <= dat_pop;
      end
    end
  end

  assign ring_post_sent = read_q;

  prs_ram_1r1w #(
      .DEPTH (BUF_RECORDS),
      .DATA_W(AXI_DATA_W)
  ) u_buf_ram (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .we        (post_ring_we),
      .waddr     (post_ring_waddr),
      .wdata     (post_ring_wdata),
      .re        (read_en),
      .raddr     (read_q[SEQ_W-2:0]),
      .rdata     (buf_rdata),
      .ecc_corr  (buf_corr),
      .ecc_uncorr(buf_uncorr),
      .ecc_addr  (buf_ecc_addr),
      .inj_arm   (post_ring_inj_arm),
      .inj_double(post_ring_inj_double),
      .inj_done  (ring_post_inj_done)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      skid_count_q <= '0;
      skid_rd_q    <= '0;
      skid_wr_q    <= '0;
    end else begin
      if (read_q_valid) begin
        skid_wr_q <= (skid_wr_q == 2'(SKID - 1)) ? '0 : skid_wr_q + 1'b1;
      end
      if (skid_pop) begin
        skid_rd_q <= (skid_rd_q == 2'(SKID - 1)) ? '0 : skid_rd_q + 1'b1;
      end
      skid_count_q <= skid_count_q + 2'(read_q_valid) - 2'(skid_pop);
    end
  end

  always_ff @(posedge core_clk) begin
    if (read_q_valid) begin
      skid_q[skid_wr_q] <= {read_last_q, buf_rdata};
    end
  end

  assign post_axi_wdat_valid = skid_count_q != '0;
  assign post_axi_wdat.data = skid_q[skid_rd_q][AXI_DATA_W-1:0];
  assign post_axi_wdat.last = skid_q[skid_rd_q][AXI_DATA_W];
  assign skid_pop = post_axi_wdat_valid && axi_post_wdat_ready;

  assign ring_post_idle = (req_count_q == '0) && (dat_count_q == '0) && !read_q_valid
                          && (skid_count_q == '0) && (outstanding_q == '0);

  // ecc report with the tag of the record being read
  prs_tag_t read_tag_q;
  logic     read_record_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_tag_q    <= '0;
      read_record_q <= 1'b0;
    end else if (read_en) begin
      read_tag_q    <= dat_head.tag;
      read_record_q <= dat_head.record;
    end
  end

  // a frame record read uncorrectable here, or answered poisoned, must not be published
  assign ring_post_record_bad = (wrsp_valid_q && wrsp_q.poison && wrsp_q.burst[0]) || (read_q_valid && buf_uncorr
                                 && read_record_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_post_ecc_evt <= '0;
    end else begin
      ring_post_ecc_evt.corr         <= buf_corr & ~buf_uncorr;
      ring_post_ecc_evt.uncorr       <= buf_uncorr;
      ring_post_ecc_evt.ram          <= RAM_POST_BUF;
      ring_post_ecc_evt.addr         <= 16'(buf_ecc_addr);
      ring_post_ecc_evt.tag_valid    <= buf_corr | buf_uncorr;
      ring_post_ecc_evt.tag          <= read_tag_q;
      ring_post_ecc_evt.inst         <= '0;
      ring_post_ecc_evt.corr_count   <= {{(ECC_COUNT_W - 1) {1'b0}}, buf_corr && !buf_uncorr};
      ring_post_ecc_evt.uncorr_count <= {{(ECC_COUNT_W - 1) {1'b0}}, buf_uncorr};
    end
  end

endmodule
