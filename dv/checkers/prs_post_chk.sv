module prs_post_chk
  import prs_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_valid,
    input logic                         in_ready,
    input prs_beam_t                    in_data,
    input logic                         wr_valid,
    input logic                         wr_ready,
    input prs_wr_req_t                  wr_req,
    input logic                         wdat_valid,
    input logic                         wdat_ready,
    input prs_wr_dat_t                  wdat,
    input logic                         close_valid,
    input prs_close_t                   close_data,
    input logic                         pipe_in,
    input logic                         pipe_out,
    input logic        [           3:0] div_valid,
    input logic                         cordic_valid,
    input logic        [           4:0] inflight,
    input logic        [           6:0] seq,
    input logic        [           6:0] sent,
    input logic        [AXI_ADDR_W-1:0] ring_base,
    input logic        [  RING_IDX_W:0] ring_size,
    input logic                         closing,
    input logic                         record_poisoned
);

  // tag held between start and end markers at the input
  logic     in_open_q;
  prs_tag_t in_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
      in_tag_q  <= '0;
    end else if (in_valid && in_ready) begin
      if (in_data.det.kind == KIND_SOF) begin
        in_open_q <= 1'b1;
        in_tag_q  <= in_data.det.tag;
      end else if (in_data.det.kind == KIND_EOF) begin
        in_open_q <= 1'b0;
      end
    end
  end

  in_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_open_q && in_data.det.kind != KIND_SOF |-> in_data.det.tag == in_tag_q);

  in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_req
  ));

  wdat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdat_valid && !wdat_ready |=> wdat_valid && $stable(
      wdat
  ));

  // ring bursts stay inside a 4 KB page and inside the ring
  wr_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (13'(wr_req.addr[11:0]) + ((13'(wr_req.len) + 13'd1) << 5)) <= 13'd4096);

  wr_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (wr_req.addr >= ring_base)
                   && ((wr_req.addr - ring_base + ((AXI_ADDR_W'(wr_req.len) + 1'b1) << 5))
                       <= (AXI_ADDR_W'(ring_size) << 5)));

  wr_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_req.last_byte == '1);

  // a frame record whose last write went out poisoned is written again before the close
  close_clean :
  assert property (@(posedge clk) disable iff (!rst_n) closing |-> !record_poisoned);

  // the offset dividers and the cordic line up with the side data
  units_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (div_valid == {4{pipe_out}}) && (cordic_valid == pipe_out));

  // buffer and pipeline bounds
  buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 7'(seq - sent) <= 7'd64);

  inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= 5'd20);

  // a frame without a record reports no detections
  close_unrecorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && !close_data.recorded |-> close_data.det_count == '0);

  // an aborted or dropped frame reports no detections
  close_not_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && (close_data.status inside {FST_ABORTED, FST_DROPPED}) |-> close_data.det_count == '0);

  pipe_accounting :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_in |-> inflight != 5'd31);

endmodule
