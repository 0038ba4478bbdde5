module prs_dfft_chk
  import prs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job and stream
    input logic     job_valid,
    input logic     job_ready,
    input prs_job_t job,
    input logic     job_active,
    input prs_tag_t job_tag,
    input prs_job_t job_cur,
    input logic     job_start,
    input logic     job_running,

    // cube half state from the sequencer
    input prs_half_t [NUM_HALVES-1:0] half_in,
    input logic     cfar_valid,
    input logic     cfar_ready,
    input prs_rd_t  cfar_data,

    // memory ports
    input logic        rd_valid,
    input logic        rd_ready,
    input prs_rd_req_t rd,
    input logic        rdat_valid,
    input prs_rd_dat_t rdat,
    input logic        wr_valid,
    input logic        wr_ready,
    input prs_wr_req_t wr,
    input logic        wdat_valid,
    input logic        wdat_ready,
    input prs_wr_dat_t wdat,
    input logic        wrsp_valid,
    input prs_wr_rsp_t wrsp,
    input prs_mark_t   mark,
    input logic [ 3:0] n_tx,
    input logic [ 3:0] dop_log2,
    input logic [ 3:0] dop_log2_max,

    // internal counters and buffers
    input logic [ 7:0] read_outstanding,
    input logic [ 5:0] write_outstanding,
    input logic [ 2:0] feed_queue_count,
    input logic [ 2:0] stream_count,
    input logic [19:0] wbuf_level,
    input logic        step,
    input logic        pair_valid,
    input logic        pair_take,
    input logic [ 7:0] pair_k,
    input logic [ 7:0] step_k,
    input logic [ 1:0] ct_we,
    input logic [ 7:0] ct_read_en,
    input logic        ct_read_side,
    input logic [ 1:0] tr_we,
    input logic [ 1:0] tr_side_free
);

  // requests hold until taken
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> rd_valid && $stable(rd));

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> wr_valid && $stable(wr));

  a_wdat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wdat_valid && !wdat_ready |=> wdat_valid && $stable(
      wdat
  ));

  a_cfar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cfar_valid && !cfar_ready |=> cfar_valid && $stable(
      cfar_data
  ));

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid && $stable(job));

  // bursts
  a_rd_page :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> 8'(rd.addr[11:5]) + 8'(rd.len) < 8'd128);

  a_rd_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd.tag == job_tag);

  a_wr_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr.len == AXI_LEN_W'(15) && wr.addr[8:0] == '0 && wr.tag == job_tag);

  a_wr_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> &wr.last_byte);

  // no response without a request in flight
  a_rdat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rdat_valid && rdat.last |-> read_outstanding != '0);

  a_wrsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wrsp_valid |-> write_outstanding != '0);

  // queue bounds
  a_feed_queue :
  assert property (@(posedge clk) disable iff (!rst_n) feed_queue_count <= 3'd4);

  a_stream_queue :
  assert property (@(posedge clk) disable iff (!rst_n) stream_count <= 3'd4);

  a_wbuf_level :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_level <= 20'd32);

  // requests still queued in prs_axi hold no id yet, so the writer's own bound is its retire window;
  // ids on the bus are checked in the prs_axi checker
  localparam int WRITE_WINDOW = 32;

  a_write_ids :
  assert property (@(posedge clk) disable iff (!rst_n) write_outstanding <= 6'(WRITE_WINDOW));

  // pipelines take a pair only when one is there, and the pair index follows the step count
  a_pair_take :
  assert property (@(posedge clk) disable iff (!rst_n) pair_take |-> step);

  a_pair_index :
  assert property (@(posedge clk) disable iff (!rst_n) step && pair_valid |-> pair_k == step_k);

  // ping-pong sides are never written and read at once
  a_ct_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ct_we[ct_read_side] && |ct_read_en));

  a_tr_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (tr_we & ~tr_side_free) == '0);

  // stream: one tag between start and end, markers in order
  logic open_q;
  prs_tag_t open_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      open_tag_q <= '0;
    end else if (cfar_valid && cfar_ready) begin
      if (cfar_data.kind == KIND_SOF) begin
        open_q     <= 1'b1;
        open_tag_q <= cfar_data.tag;
      end else if (cfar_data.kind == KIND_EOF) begin
        open_q <= 1'b0;
      end
    end
  end

  a_stream_sof :
  assert property (@(posedge clk) disable iff (!rst_n) cfar_valid && cfar_data.kind == KIND_SOF |-> !open_q);

  a_stream_open :
  assert property (@(posedge clk) disable iff (!rst_n) cfar_valid && cfar_data.kind != KIND_SOF |-> open_q);

  a_stream_tag :
  assert property (@(posedge clk) disable iff (!rst_n) cfar_valid && open_q |-> cfar_data.tag == open_tag_q);

  // write bursts in flight by identity, each with its frame and its place in the job
  localparam int IDS = 1 << BURST_ID_W;

  logic [IDS-1:0] pend_q;
  logic [IDS-1:0][FRAME_W-1:0] pend_frame_q;
  logic [FRAME_W-1:0] wr_frame_q;
  logic [15:0] issued_q;
  logic [15:0] oldest_open;
  logic [15:0] bin_bursts;
  logic [15:0] frame_bin_bursts_q;
  logic old_frame_open;
  logic wr_fire;
  logic [FRAME_W-1:0] mark_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_frame_q <= '0;
    end else begin
      mark_frame_q <= mark.frame;
    end
  end

  assign wr_fire = wr_valid && wr_ready;
  assign bin_bursts = 16'(n_tx) << (dop_log2 - 4'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q       <= '0;
      pend_frame_q <= '0;
      wr_frame_q   <= '0;
      issued_q     <= '0;
      frame_bin_bursts_q <= '0;
    end else begin
      if (wr_fire && wr.tag.frame != wr_frame_q) begin
        frame_bin_bursts_q <= bin_bursts;
      end
      if (wr_fire) begin
        pend_q[wr.burst]       <= 1'b1;
        pend_frame_q[wr.burst] <= wr.tag.frame;
        wr_frame_q             <= wr.tag.frame;
        issued_q               <= (wr.tag.frame != wr_frame_q) ? 16'd1 : issued_q + 16'd1;
      end
      if (wrsp_valid) begin
        pend_q[wrsp.burst] <= 1'b0;
      end
    end
  end

  // lowest place in the job that has no response yet
  always_comb begin
    oldest_open = issued_q;
    old_frame_open = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      logic [15:0] place;
      place = issued_q - 16'(BURST_ID_W'(issued_q - 16'(id)));
      if (pend_q[id] && pend_frame_q[id] == wr_frame_q && place < oldest_open) begin
        oldest_open = place;
      end
      if (pend_q[id] && pend_frame_q[id] == mark_frame_q) begin
        old_frame_open = 1'b1;
      end
    end
  end

  a_burst_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> !pend_q[wr.burst]);

  a_burst_id_answered :
  assert property (@(posedge clk) disable iff (!rst_n) wrsp_valid |-> pend_q[wrsp.burst]);

  // the watermark never passes a bin with a write still unanswered
  a_mark_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark.valid && mark.frame == wr_frame_q |-> (16'(mark.range_bin) + 16'd1) * frame_bin_bursts_q <= oldest_open);

  // and moves to another frame only with every write of the last one answered
  a_mark_frame :
  assert property (@(posedge clk) disable iff (!rst_n) mark.valid && $past(
      mark.valid
  ) && mark.frame != $past(
      mark.frame
  ) |-> !old_frame_open);

  a_mark_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) mark.valid && $past(
      mark.valid
  ) && mark.frame == $past(
      mark.frame
  ) |-> mark.range_bin >= $past(
      mark.range_bin
  ));

  // a job starts only while its half is owned by its frame and not aborted, and no burst of it is
  // offered later than HALF_LAG cycles after the half was lost
  localparam int HALF_LAG = 4;

  function automatic logic half_good(input prs_half_t [NUM_HALVES-1:0] halves, input prs_job_t job);
    return halves[job.half].owned && halves[job.half].frame == job.tag.frame && !halves[job.half].aborted;
  endfunction

  logic rd_held_q;
  logic wr_held_q;
  logic rd_new;
  logic wr_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_held_q <= 1'b0;
      wr_held_q <= 1'b0;
    end else begin
      rd_held_q <= rd_valid && !rd_ready;
      wr_held_q <= wr_valid && !wr_ready;
    end
  end

  assign rd_new = rd_valid && !rd_held_q;
  assign wr_new = wr_valid && !wr_held_q;

  a_start_half :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> half_good($past(half_in, 2), job_cur));

  a_rd_half :
  assert property (@(posedge clk) disable iff (!rst_n) rd_new |-> half_good($past(half_in, HALF_LAG), job_cur));

  a_wr_half :
  assert property (@(posedge clk) disable iff (!rst_n) wr_new |-> half_good($past(half_in, HALF_LAG), job_cur));

  a_start_good :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> job_cur.status == FST_GOOD);

  // the sequencer refuses profiles past the largest FFT of the unit
  a_start_size :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> dop_log2 <= dop_log2_max);

  // the corner turn is written only while a job runs or drains, never after its end marker
  a_ct_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) ct_we != '0 |-> job_running);

  logic unused;
  assign unused = ^{job_active, rdat, wdat.last, wrsp.tag, wrsp.err};

endmodule
