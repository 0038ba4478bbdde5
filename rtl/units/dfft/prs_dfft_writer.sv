module prs_dfft_writer
  import prs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic                            job_start,
    input  logic                            job_stop,
    input  prs_tag_t                        job_tag,
    input  logic                            job_half,
    input  logic           [     EXP_W-1:0] job_max_exp,
    input  prs_cap_stats_t                  job_stats,
    input  logic           [AXI_ADDR_W-1:0] job_rd_base,
    input  logic           [           3:0] range_log2,
    input  logic           [           3:0] n_tx,
    input  logic           [           3:0] dop_log2,
    output logic                            done,
    output logic                            idle,

    // transpose sides
    input  logic [ 1:0]                 side_filled,
    output logic [ 1:0]                 side_free,
    output logic                        tr_read_en,
    output logic                        tr_read_side,
    output logic [10:0]                 tr_read_addr,
    input  logic [ 3:0][SAMPLE_W*2-1:0] tr_read_data,

    // start and end markers
    input  logic    marker_valid,
    input  prs_rd_t marker,
    output logic    marker_ready,

    // stream to cfar
    output logic    cfar_valid,
    input  logic    cfar_ready,
    output prs_rd_t cfar_data,

    // write port
    output logic        wr_valid,
    input  logic        wr_ready,
    output prs_wr_req_t wr,
    output logic        wdat_valid,
    input  logic        wdat_ready,
    output prs_wr_dat_t wdat,
    input  logic        wrsp_valid,
    input  prs_wr_rsp_t wrsp,

    // gather watermark
    output prs_mark_t mark,

    // ecc of the write buffer
    output logic       ecc_corr,
    output logic       ecc_uncorr,
    output logic [4:0] ecc_addr,
    input  logic       inj_arm,
    input  logic       inj_double,
    output logic       inj_done
);

  localparam int COUNT_W = 20;
  localparam int STREAM_DEPTH = 4;
  localparam int WBUF_DEPTH = 32;
  localparam int BURST_BEATS = 16;
  // bursts between the oldest unanswered one and the newest, so a burst identity is never reused
  localparam int WINDOW = 32;
  localparam int WINDOW_W = $clog2(WINDOW);

  // readout order: bin, doppler bin, group of four channels
  logic active_q;
  logic [RANGE_W-1:0] bin_q;
  logic [8:0] dop_q;
  logic [5:0] group_q;
  logic [10:0] addr_q;
  logic [1:0] full_q;
  logic [RANGE_W-1:0] bin_last;
  logic [8:0] dop_last;
  logic [5:0] group_last;
  logic side;
  logic issue;
  logic last_cell_read;
  logic [2:0] stream_count_q;
  logic read_valid_q;
  logic [COUNT_W-1:0] wbuf_pushed_q;
  logic [COUNT_W-1:0] wbuf_read_q;
  logic [COUNT_W-1:0] wbuf_level;
  logic marker_push;

  assign bin_last = RANGE_W'((11'd1 << range_log2) - 11'd1);
  assign dop_last = 9'((10'd1 << dop_log2) - 10'd1);
  assign group_last = 6'({n_tx, 2'b00} - 6'd1);
  assign side = bin_q[0];
  assign wbuf_level = wbuf_pushed_q - wbuf_read_q;

  assign last_cell_read = dop_q == dop_last && group_q == group_last;
  assign issue = active_q && !job_stop && full_q[side] &&
      (3'(stream_count_q) + 3'(read_valid_q) + 3'(marker_push) < 3'(STREAM_DEPTH)) &&
      (wbuf_level < COUNT_W'(WBUF_DEPTH - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      bin_q    <= '0;
      dop_q    <= '0;
      group_q  <= '0;
      addr_q   <= '0;
    end else if (job_start) begin
      active_q <= 1'b1;
      bin_q    <= '0;
      dop_q    <= '0;
      group_q  <= '0;
      addr_q   <= '0;
    end else if (job_stop) begin
      active_q <= 1'b0;
    end else if (issue) begin
      if (group_q != group_last) begin
        group_q <= group_q + 1'b1;
        addr_q  <= addr_q + 1'b1;
      end else begin
        group_q <= '0;
        if (dop_q != dop_last) begin
          dop_q  <= dop_q + 1'b1;
          addr_q <= addr_q + 1'b1;
        end else begin
          dop_q  <= '0;
          addr_q <= '0;
          bin_q  <= bin_q + 1'b1;
          if (bin_q == bin_last) begin
            active_q <= 1'b0;
          end
        end
      end
    end
  end

  // side states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else if (job_start) begin
      full_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (side_filled[s]) begin
          full_q[s] <= 1'b1;
        end else if (issue && last_cell_read && side == s[0]) begin
          full_q[s] <= 1'b0;
        end
      end
    end
  end

  assign side_free    = ~full_q;
  assign tr_read_en   = issue;
  assign tr_read_side = side;
  assign tr_read_addr = addr_q;

  // read data; the upper half of the doppler bins sits two banks on
  logic read_upper_q;
  logic [RANGE_W-1:0] read_bin_q;
  logic [8:0] read_dop_q;
  logic [5:0] read_group_q;
  logic read_cell_last_q;
  prs_cplx_t [3:0] read_smp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q     <= 1'b0;
      read_upper_q     <= 1'b0;
      read_bin_q       <= '0;
      read_dop_q       <= '0;
      read_group_q     <= '0;
      read_cell_last_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      if (issue) begin
        read_upper_q     <= dop_q[dop_log2-1];
        read_bin_q       <= bin_q;
        read_dop_q       <= dop_q;
        read_group_q     <= group_q;
        read_cell_last_q <= group_q == group_last;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      read_smp[i] = tr_read_data[2'(i)+{read_upper_q, 1'b0}];
    end
  end

  // stream queue, shared with the markers
  prs_rd_t stream_in;
  prs_rd_t [STREAM_DEPTH-1:0] stream_q;
  logic [1:0] stream_head_q;
  logic [1:0] stream_tail_q;
  logic stream_push;
  logic stream_pop;

  assign marker_push  = marker_valid && !read_valid_q && stream_count_q < 3'(STREAM_DEPTH);
  assign marker_ready = marker_push;

  always_comb begin
    stream_in = marker;
    if (read_valid_q) begin
      stream_in           = '0;
      stream_in.kind      = KIND_DATA;
      stream_in.tag       = job_tag;
      stream_in.status    = FST_GOOD;
      stream_in.reason    = RSN_NONE;
      stream_in.half      = job_half;
      stream_in.range_bin = read_bin_q;
      stream_in.dop_bin   = read_dop_q;
      stream_in.vch_group = read_group_q;
      stream_in.cell_last = read_cell_last_q;
      stream_in.max_exp   = job_max_exp;
      stream_in.stats     = job_stats;
      stream_in.smp       = read_smp;
    end
  end

  assign stream_push = read_valid_q || marker_push;
  assign stream_pop  = cfar_valid && cfar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_head_q  <= '0;
      stream_tail_q  <= '0;
      stream_count_q <= '0;
    end else begin
      if (stream_push) begin
        stream_tail_q <= stream_tail_q + 1'b1;
      end
      if (stream_pop) begin
        stream_head_q <= stream_head_q + 1'b1;
      end
      stream_count_q <= stream_count_q + 3'(stream_push) - 3'(stream_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (stream_push) begin
      stream_q[stream_tail_q] <= stream_in;
    end
  end

  assign cfar_valid = stream_count_q != '0;
  assign cfar_data  = stream_q[stream_head_q];

  // write beats: two reads of four channels make one beat of eight
  logic [3:0][SAMPLE_W*2-1:0] low_half_q;
  logic wbuf_push;

  always_ff @(posedge clk) begin
    if (read_valid_q && !read_group_q[0]) begin
      low_half_q <= read_smp;
    end
  end

  assign wbuf_push = read_valid_q && read_group_q[0];

  // bursts leave the buffer only when complete
  logic [COUNT_W-1:0] wbuf_sent_q;
  logic wbuf_data_valid_q;
  logic [COUNT_W-5:0] burst_req_q;
  logic [COUNT_W-5:0] bursts_ready;
  logic wbuf_read;
  logic [AXI_DATA_W-1:0] wbuf_rdata;
  logic [1:0] out_count_q;
  logic out_head_q;
  logic out_tail_q;
  logic [1:0][AXI_DATA_W:0] out_q;
  logic send;
  logic send_allowed;
  logic read_allowed;
  logic request_allowed;
  logic request_fire;
  logic window_open;

  assign bursts_ready = wbuf_pushed_q[COUNT_W-1:4];

  // a stopped job keeps its unrequested bursts out until the next job starts, because the stop is
  // released with the end marker while they may still sit in the buffer
  logic stopped_q;
  logic halted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (job_start) begin
      stopped_q <= 1'b0;
    end else if (job_stop) begin
      stopped_q <= 1'b1;
    end
  end

  assign halted = job_stop || stopped_q;

  // data of a burst follows its request, so a stop leaves no burst that still needs a request
  always_comb begin
    send_allowed = wbuf_sent_q[COUNT_W-1:4] < burst_req_q || wbuf_sent_q[3:0] != '0;
    if (halted) begin
      read_allowed    = wbuf_read_q[COUNT_W-1:4] < burst_req_q;
      request_allowed = 1'b0;
    end else begin
      read_allowed    = wbuf_read_q[COUNT_W-1:4] < bursts_ready;
      request_allowed = burst_req_q < bursts_ready && window_open;
    end
  end

  assign wbuf_read = read_allowed && (2'(out_count_q) + 2'(wbuf_data_valid_q) < 2'd2);

  prs_ram_1r1w #(
      .DEPTH (WBUF_DEPTH),
      .DATA_W(AXI_DATA_W)
  ) u_wbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (wbuf_push),
      .waddr     (wbuf_pushed_q[4:0]),
      .wdata     ({read_smp, low_half_q}),
      .re        (wbuf_read),
      .raddr     (wbuf_read_q[4:0]),
      .rdata     (wbuf_rdata),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr),
      .ecc_addr  (ecc_addr),
      .inj_arm   (inj_arm),
      .inj_double(inj_double),
      .inj_done  (inj_done)
  );

  logic wbuf_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_pushed_q <= '0;
      wbuf_read_q   <= '0;
      wbuf_sent_q   <= '0;
      wbuf_last_q   <= 1'b0;
    end else if (job_start) begin
      wbuf_pushed_q <= '0;
      wbuf_read_q   <= '0;
      wbuf_sent_q   <= '0;
      wbuf_last_q   <= 1'b0;
    end else begin
      if (wbuf_push) begin
        wbuf_pushed_q <= wbuf_pushed_q + 1'b1;
      end
      if (wbuf_read) begin
        wbuf_read_q <= wbuf_read_q + 1'b1;
        wbuf_last_q <= wbuf_read_q[3:0] == 4'hf;
      end
      if (send) begin
        wbuf_sent_q <= wbuf_sent_q + 1'b1;
      end
    end
  end

  // two-entry output stage, because ram data lasts one cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_data_valid_q <= 1'b0;
    end else begin
      wbuf_data_valid_q <= wbuf_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
      out_head_q  <= 1'b0;
      out_tail_q  <= 1'b0;
    end else if (job_start) begin
      out_count_q <= '0;
      out_head_q  <= 1'b0;
      out_tail_q  <= 1'b0;
    end else begin
      if (wbuf_data_valid_q) begin
        out_tail_q <= ~out_tail_q;
      end
      if (send) begin
        out_head_q <= ~out_head_q;
      end
      out_count_q <= out_count_q + 2'(wbuf_data_valid_q) - 2'(send);
    end
  end

  always_ff @(posedge clk) begin
    if (wbuf_data_valid_q) begin
      out_q[out_tail_q] <= {wbuf_last_q, wbuf_rdata};
    end
  end

  assign wdat_valid = out_count_q != '0 && send_allowed;
  assign wdat.data  = out_q[out_head_q][AXI_DATA_W-1:0];
  assign wdat.last  = out_q[out_head_q][AXI_DATA_W];
  assign send       = wdat_valid && wdat_ready;

  // write requests
  // a request once offered stays up until taken, also across a stop
  logic request_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_held_q <= 1'b0;
    end else begin
      request_held_q <= wr_valid && !wr_ready;
    end
  end

  // burst address kept in a register, so no adder drives the request port
  logic [AXI_ADDR_W-1:0] wr_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= '0;
    end else if (job_start) begin
      wr_addr_q <= job_rd_base;
    end else if (request_fire) begin
      wr_addr_q <= wr_addr_q + (AXI_ADDR_W'(BURST_BEATS) << 5);
    end
  end

  assign wr_valid     = request_allowed || request_held_q;
  assign wr.addr      = wr_addr_q;
  assign wr.len       = AXI_LEN_W'(BURST_BEATS - 1);
  assign wr.tag       = job_tag;
  assign wr.burst     = BURST_ID_W'(burst_req_q);
  assign wr.last_byte = '1;
  assign request_fire = wr_valid && wr_ready;

  // responses, retired in burst order
  logic [5:0] outstanding_q;
  logic [WINDOW-1:0] answered_q;
  logic [COUNT_W-5:0] retired_q;
  logic [WINDOW_W-1:0] retire_slot;
  logic retire;

  assign retire_slot = WINDOW_W'(retired_q);
  assign retire      = answered_q[retire_slot];
  assign window_open = (burst_req_q - retired_q) < (COUNT_W - 4)'(WINDOW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (request_fire || wrsp_valid) begin
      outstanding_q <= outstanding_q + 6'(request_fire) - 6'(wrsp_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else if (wrsp_valid || retire) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if (wrsp_valid && wrsp.burst[WINDOW_W-1:0] == WINDOW_W'(slot)) begin
          answered_q[slot] <= 1'b1;
        end else if (retire && retire_slot == WINDOW_W'(slot)) begin
          answered_q[slot] <= 1'b0;
        end
      end
    end
  end

  // watermark: bins whose bursts have all retired
  logic [COUNT_W-5:0] bin_bursts;
  logic [COUNT_W-5:0] burst_in_bin_q;
  logic [COUNT_W-5:0] retire_in_bin_q;
  logic [  RANGE_W:0] bins_done_q;

  assign bin_bursts = (COUNT_W - 4)'(n_tx) << (dop_log2 - 4'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_req_q    <= '0;
      burst_in_bin_q <= '0;
    end else if (job_start) begin
      burst_req_q    <= '0;
      burst_in_bin_q <= '0;
    end else if (request_fire) begin
      burst_req_q    <= burst_req_q + 1'b1;
      burst_in_bin_q <= (burst_in_bin_q == bin_bursts - 1'b1) ? '0 : burst_in_bin_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q       <= '0;
      retire_in_bin_q <= '0;
      bins_done_q     <= '0;
    end else if (job_start) begin
      retired_q       <= '0;
      retire_in_bin_q <= '0;
      bins_done_q     <= '0;
    end else if (retire) begin
      retired_q <= retired_q + 1'b1;
      if (retire_in_bin_q == bin_bursts - 1'b1) begin
        retire_in_bin_q <= '0;
        bins_done_q     <= bins_done_q + 1'b1;
      end else begin
        retire_in_bin_q <= retire_in_bin_q + 1'b1;
      end
    end
  end

  logic mark_update;
  logic [FRAME_W-1:0] mark_frame_q;

  // the job tag changes when a job is taken, ahead of its start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_frame_q <= '0;
    end else if (job_start) begin
      mark_frame_q <= job_tag.frame;
    end
  end

  assign mark_update = bins_done_q != '0 && !job_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark <= '0;
    end else if (mark_update) begin
      mark.valid     <= 1'b1;
      mark.frame     <= mark_frame_q;
      mark.range_bin <= RANGE_W'(bins_done_q - 1'b1);
    end
  end

  // completion
  logic all_sent;

  assign all_sent = wbuf_sent_q == (COUNT_W'(burst_req_q) << 4) && !wr_valid;
  assign idle = all_sent && outstanding_q == '0 && retired_q == burst_req_q && !read_valid_q;
  assign done = !active_q && !read_valid_q && wbuf_pushed_q == wbuf_sent_q &&
      burst_req_q == bursts_ready && outstanding_q == '0 && retired_q == burst_req_q;

  logic unused_rsp;
  assign unused_rsp = ^{wrsp.tag, wrsp.err, wrsp.poison, wrsp.burst[BURST_ID_W-1:WINDOW_W]};

endmodule
