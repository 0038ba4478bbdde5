module prs_cfar_chk
  import prs_pkg::*;
  import prs_cfar_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    in_ready,
    input prs_rd_t                 in_data,
    input logic                    out_valid,
    input logic                    out_ready,
    input prs_det_t                out_data,
    input prs_policy_e             policy,
    input logic        [DET_W-1:0] max_dets,
    input logic        [DET_W-1:0] kept,
    input logic        [      6:0] fifo_count,
    input logic                    fifo_push,
    input logic                    drop_fifo,
    input logic                    frame_begin,
    input prs_tag_t                frame_tag,
    input logic                    frame_end,

    // frame of the fifo reads
    input logic           fifo_push_first,
    input prs_kind_e      fifo_push_kind,
    input prs_tag_t       fifo_push_tag,
    input logic           fifo_push_half,
    input prs_fstat_e     fifo_push_status,
    input prs_reason_e    fifo_push_reason,
    input logic           fifo_pop,
    input logic           fifo_drop,
    input logic           out_failed,
    input logic           fifo_frames_full,
    input logic     [3:0] fifo_frame_count,
    input logic           fifo_ram_read,
    input logic           fifo_ecc_valid,
    input prs_tag_t       fifo_ecc_tag,

    // folded line and band search
    input logic                        ddm,
    input logic          [        3:0] line_log2,
    input logic          [        2:0] bands_log2,
    input logic                        cell_valid,
    input logic          [RANGE_W-1:0] cell_range,
    input logic          [  RANGE_W:0] eval_line,
    input logic                        cand_valid,
    input logic                        cand_ready,
    input logic                        hit_valid,
    input logic                        hit_ready,
    input prs_cfar_hit_t               hit,
    input logic                        band_flush,
    input logic                        band_idle,
    input logic                        fold_read,
    input logic          [        7:0] fold_read_addr,
    input logic                        fold_write,
    input logic          [        7:0] fold_write_addr,
    input logic                        fold_pending,
    input logic          [        7:0] fold_pending_addr
);

  logic [DOP_W-1:0] line_mask;

  assign line_mask = DOP_W'((DOP_W + 1)'(1) << line_log2) - 1'b1;

  // line length of each frame still in the fifo, by the low bits of its number
  logic [3:0][3:0] frame_line_log2_q;
  logic [3:0] out_line_log2_q;
  logic [DOP_W-1:0] out_line_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_line_log2_q <= '0;
    end else if (frame_begin) begin
      frame_line_log2_q[frame_tag.frame[1:0]] <= line_log2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_line_log2_q <= '0;
    end else if (out_valid && out_ready && out_data.kind == KIND_SOF) begin
      out_line_log2_q <= frame_line_log2_q[out_data.tag.frame[1:0]];
    end
  end

  assign out_line_mask = DOP_W'((DOP_W + 1)'(1) << out_line_log2_q) - 1'b1;

  // input stream: one tag between start and end
  logic in_open_q;
  prs_tag_t in_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
      in_tag_q  <= '0;
    end else if (in_valid && in_ready) begin
      if (in_data.kind == KIND_SOF) begin
        in_open_q <= 1'b1;
        in_tag_q  <= in_data.tag;
      end else if (in_data.kind == KIND_EOF) begin
        in_open_q <= 1'b0;
      end
    end
  end

  a_in_tag :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_open_q |-> in_data.tag == in_tag_q);

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_data.kind != KIND_SOF |-> in_open_q);

  // detection output holds until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // output: start, detections in order of range then doppler, end, all with one tag
  logic out_open_q;
  prs_tag_t out_tag_q;
  logic out_any_q;
  logic [RANGE_W-1:0] last_range_q;
  logic [DOP_W-1:0] last_index_q;
  logic [DET_W:0] out_dets_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q   <= 1'b0;
      out_tag_q    <= '0;
      out_any_q    <= 1'b0;
      last_range_q <= '0;
      last_index_q <= '0;
      out_dets_q   <= '0;
    end else if (out_valid && out_ready) begin
      if (out_data.kind == KIND_SOF) begin
        out_open_q <= 1'b1;
        out_tag_q  <= out_data.tag;
        out_any_q  <= 1'b0;
        out_dets_q <= '0;
      end else if (out_data.kind == KIND_EOF) begin
        out_open_q <= 1'b0;
      end else begin
        out_any_q    <= 1'b1;
        last_range_q <= out_data.range_bin;
        last_index_q <= out_data.dop_bin & out_line_mask;
        out_dets_q   <= out_dets_q + 1'b1;
      end
    end
  end

  a_out_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind != KIND_SOF |-> out_open_q && out_data.tag == out_tag_q);

  a_out_sof :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_data.kind == KIND_SOF |-> !out_open_q);

  // in ddm the order is that of the folded index u
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_DATA && out_any_q |->
      out_data.range_bin > last_range_q ||
      (out_data.range_bin == last_range_q && (out_data.dop_bin & out_line_mask) > last_index_q));

  a_out_band_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_DATA |->
      (out_data.dop_bin >> out_line_log2_q) == DOP_W'(out_data.band_shift));

  // the counts and flags of a failed marker are passed as read, and a failed detection is dropped
  logic out_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_lost_q <= 1'b0;
    end else if (out_valid && out_ready && out_data.kind == KIND_SOF) begin
      out_lost_q <= 1'b0;
    end else if (fifo_drop) begin
      out_lost_q <= 1'b1;
    end
  end

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_EOF && !out_failed && !out_lost_q |->
      (DET_W + 1)'(out_data.det_count) == out_dets_q);

  a_out_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_EOF && !out_failed && (out_data.drop_fifo || out_data.drop_max) &&
      out_data.status != FST_ABORTED && out_data.status != FST_DROPPED |-> out_data.status == FST_TRUNCATED);

  // fifo and limits
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 7'd64);

  a_fifo_push :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_count < 7'd64);

  a_stall_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) policy == POLICY_STALL |-> !drop_fifo);

  a_max_dets :
  assert property (@(posedge clk) disable iff (!rst_n) kept <= max_dets);

  // band search: a candidate is only produced when the search takes it, and a finished
  // detection holds until the fifo side takes it
  a_cand_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> cand_ready);

  a_hit_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid && !hit_ready && !band_flush |=> hit_valid && $stable(
      hit
  ));

  a_hit_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid |-> (ddm ? 5'(hit.band_shift) < (5'd1 << bands_log2) : hit.band_shift == '0));

  a_hit_band_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid |-> (hit.dop_bin >> line_log2) == DOP_W'(hit.band_shift));

  // in tdm the search takes one pass per candidate and only the output can hold it back
  a_tdm_no_search_stall :
  assert property (@(posedge clk) disable iff (!rst_n) !ddm && !cand_ready |-> hit_valid && !hit_ready);

  a_end_band_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> band_idle);

  // an unfolded line is written only into a slot that the search no longer reads
  a_unfolded_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ddm && cell_valid |-> (RANGE_W + 1)'(cell_range) < eval_line + (RANGE_W + 1)'(16));

  // the frame named by a fifo read is the tag pushed with that entry, taken from a model here
  logic [6:0] model_pushed_q;
  logic [6:0] model_read_q;
  prs_tag_t model_tags_q[128];
  prs_tag_t model_read_tag_q;
  prs_tag_t model_report_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pushed_q     <= '0;
      model_read_q       <= '0;
      model_read_tag_q   <= '0;
      model_report_tag_q <= '0;
    end else begin
      if (fifo_push) begin
        model_pushed_q <= model_pushed_q + 1'b1;
      end
      if (fifo_ram_read) begin
        model_read_q     <= model_read_q + 1'b1;
        model_read_tag_q <= model_tags_q[model_read_q];
      end
      model_report_tag_q <= model_read_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      model_tags_q[model_pushed_q] <= fifo_push_tag;
    end
  end

  a_fifo_report_frame :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_ecc_valid |-> fifo_ecc_tag == model_report_tag_q);

  // every record leaves with the kind, tag and half pushed with its entry, and a marker with its
  // status and reason, failed or not, and only a failed detection is dropped
  typedef struct packed {
    prs_kind_e   kind;
    prs_tag_t    tag;
    logic        half;
    prs_fstat_e  status;
    prs_reason_e reason;
  } model_entry_t;

  logic [6:0] model_popped_q;
  model_entry_t model_entries_q[128];
  model_entry_t model_out;

  assign model_out = model_entries_q[model_popped_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_popped_q <= '0;
    end else if (fifo_pop) begin
      model_popped_q <= model_popped_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      model_entries_q[model_pushed_q] <= '{
          kind: fifo_push_kind,
          tag: fifo_push_tag,
          half: fifo_push_half,
          status: fifo_push_status,
          reason: fifo_push_reason
      };
    end
  end

  a_out_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data.kind == model_out.kind && out_data.tag == model_out.tag &&
      out_data.half == model_out.half);

  a_out_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && model_out.kind != KIND_DATA |->
      out_data.status == model_out.status && out_data.reason == model_out.reason);

  a_out_drop :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_drop |-> model_out.kind == KIND_DATA);

  a_fifo_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push_first |-> !fifo_frames_full);

  a_fifo_push_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push |-> fifo_push_first || fifo_frame_count != '0);

  // a partial band sum is never read while its update is still on the way
  a_fold_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
      fold_read |-> !(fold_write && fold_write_addr == fold_read_addr) &&
      !(fold_pending && fold_pending_addr == fold_read_addr));

endmodule
