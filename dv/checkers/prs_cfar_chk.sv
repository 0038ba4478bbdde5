module prs_cfar_chk
  import prs_pkg::*;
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
    input logic                    cell_valid
);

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
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && in_open_q |-> in_data.tag == in_tag_q);

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && in_data.kind != KIND_SOF |-> in_open_q);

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
  logic [DOP_W-1:0] last_dop_q;
  logic [DET_W:0] out_dets_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q   <= 1'b0;
      out_tag_q    <= '0;
      out_any_q    <= 1'b0;
      last_range_q <= '0;
      last_dop_q   <= '0;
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
        last_dop_q   <= out_data.dop_bin;
        out_dets_q   <= out_dets_q + 1'b1;
      end
    end
  end

  a_out_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind != KIND_SOF |-> out_open_q && out_data.tag == out_tag_q);

  a_out_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_SOF |-> !out_open_q);

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_DATA && out_any_q |->
      out_data.range_bin > last_range_q ||
      (out_data.range_bin == last_range_q && out_data.dop_bin > last_dop_q));

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_EOF |-> (DET_W + 1)'(out_data.det_count) == out_dets_q);

  a_out_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.kind == KIND_EOF && (out_data.drop_fifo || out_data.drop_max) &&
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

  logic unused;
  assign unused = cell_valid;

endmodule
