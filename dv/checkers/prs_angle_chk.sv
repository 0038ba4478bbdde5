module prs_angle_chk
  import prs_pkg::*;
#(
    parameter  int LANES  = prs_angle_pkg::ANGLE_LANES,
    parameter  int BEAMS  = BEAM_MAX,
    localparam int LANE_W = $clog2(LANES)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic                     in_ready,
    input prs_det_t                 in_data,
    input logic                     out_valid,
    input logic                     out_ready,
    input prs_beam_t                out_data,
    input logic                     gather_valid,
    input logic                     gather_ready,
    input prs_rd_req_t              gather_req,
    input logic                     steer_valid,
    input logic                     steer_ready,
    input prs_rd_req_t              steer_req,
    input prs_mark_t                mark,
    input logic        [  LANE_W:0] batch_count,
    input logic        [BEAM_W-1:0] batch_beams,
    input logic                     engine_idle,
    input logic                     engine_done,

    // cube half state from the sequencer and the abort state of the input frame
    input prs_half_t [NUM_HALVES-1:0] half_in,
    input logic                       in_aborted
);

  // tag held between start and end markers at the input and at the output
  logic     in_open_q;
  prs_tag_t in_tag_q;
  logic     out_open_q;
  prs_tag_t out_tag_q;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
      out_tag_q  <= '0;
    end else if (out_valid && out_ready) begin
      if (out_data.det.kind == KIND_SOF) begin
        out_open_q <= 1'b1;
        out_tag_q  <= out_data.det.tag;
      end else if (out_data.det.kind == KIND_EOF) begin
        out_open_q <= 1'b0;
      end
    end
  end

  in_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_open_q && in_data.kind != KIND_SOF |-> in_data.tag == in_tag_q);

  in_no_start_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_open_q |-> in_data.kind != KIND_SOF);

  out_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_open_q && out_data.det.kind != KIND_SOF |-> out_data.det.tag == out_tag_q);

  out_detection_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.det.kind == KIND_DATA |-> out_open_q);

  // handshakes hold until accepted
  in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  gather_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_valid && !gather_ready |=> gather_valid && $stable(
      gather_req
  ));

  steer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      steer_valid && !steer_ready |=> steer_valid && $stable(
      steer_req
  ));

  // bursts stay within a 4 KB page
  gather_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_valid |-> (13'(gather_req.addr[11:0]) + ((13'(gather_req.len) + 13'd1) << 5)) <= 13'd4096);

  steer_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      steer_valid |-> (13'(steer_req.addr[11:0]) + ((13'(steer_req.len) + 13'd1) << 5)) <= 13'd4096);

  // a gather never runs ahead of the watermark of an earlier or the same frame
  gather_behind_mark :
  assert property (@(posedge clk) disable iff (!rst_n) gather_valid |-> mark.valid && (frame_after(
      mark.frame, gather_req.tag.frame
  ) || (mark.frame == gather_req.tag.frame)));

  // sizes of this build, not of the product
  batch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) batch_count <= (LANE_W + 1)'(LANES));

  batch_beams_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_count != '0 |-> batch_beams != '0 && 32'(batch_beams) <= BEAMS);

  engine_state :
  assert property (@(posedge clk) disable iff (!rst_n) !(engine_idle && engine_done));

  // a good start marker whose half was lost is taken as aborted, and no gather of a frame is offered
  // later than HALF_LAG cycles after its half was aborted or passed to another frame
  localparam int HALF_LAG = 4;

  function automatic logic frame_good(input prs_half_t [NUM_HALVES-1:0] halves,
                                      input logic [FRAME_W-1:0] frame);
    return (halves[0].owned && !halves[0].aborted && halves[0].frame == frame)
           || (halves[1].owned && !halves[1].aborted && halves[1].frame == frame);
  endfunction

  logic gather_held_q;
  logic gather_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_held_q <= 1'b0;
    end else begin
      gather_held_q <= gather_valid && !gather_ready;
    end
  end

  assign gather_new = gather_valid && !gather_held_q;

  start_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && in_data.kind == KIND_SOF && in_data.status == FST_GOOD
      && !frame_good($past(half_in), in_data.tag.frame) |=> in_aborted);

  gather_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_new |-> frame_good($past(half_in, HALF_LAG), gather_req.tag.frame));

endmodule
