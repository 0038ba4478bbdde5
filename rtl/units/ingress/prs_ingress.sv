module prs_ingress
  import prs_pkg::*;
(
    input  logic                             ing_clk,
    input  logic                             ing_rst_n,
    input  logic                             core_clk,
    input  logic                             core_rst_n,
    input  logic                             s_axis_tvalid,
    output logic                             s_axis_tready,
    input  logic           [AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic           [AXIS_USER_W-1:0] s_axis_tuser,
    input  logic                             regs_ing_enable,
    input  prs_prof_t      [  NUM_SLOTS-1:0] seq_ing_prof,
    output logic                             ing_seq_start_req,
    output logic           [    FRAME_W-1:0] ing_seq_start_frame,
    input  logic                             seq_ing_start_done,
    input  prs_start_rsp_t                   seq_ing_start_rsp,
    output logic                             ing_seq_evt_valid,
    output prs_ing_evt_t                     ing_seq_evt,
    input  prs_abort_t                       seq_ing_abort,
    output logic                             ing_dfe_valid,
    output prs_cap_t                         ing_dfe_data,
    output prs_err_evt_t                     ing_regs_err
);

  localparam int FIFO_DEPTH_LOG2 = 3;
  localparam int BEAT_W = AXIS_USER_W + AXIS_DATA_W;

  logic              ing_rst_sync_n;
  logic              ing_discard_q;
  logic              ing_beat_accept;
  logic              ing_frame_start;
  logic              fifo_wr_valid;
  logic              fifo_wr_ready;
  logic              fifo_wr_side_ready;
  logic              fifo_rd_valid;
  logic              fifo_rd_ready;
  logic [BEAT_W-1:0] fifo_rd_data;
  logic              fifo_rd_side_ready;

  // The ingress side is held in reset by either reset input. A core reset closes the write side of
  // the FIFO at its assertion, and its release reaches this domain only through this synchronizer,
  // two ing_clk edges after it. The write side then runs the handshake as after its own reset, so
  // the port stays closed until the handshake has completed, however short the core reset was.
  prs_rst_sync u_ing_rst_sync (
      .clk      (ing_clk),
      .rst_in_n (ing_rst_n & core_rst_n),
      .rst_out_n(ing_rst_sync_n)
  );

  // discard after a reset of either side up to the next frame start
  assign ing_frame_start = s_axis_tuser[TUSER_FRAME_START];
  assign ing_beat_accept = s_axis_tvalid & fifo_wr_ready;

  always_ff @(posedge ing_clk or negedge ing_rst_sync_n) begin
    if (!ing_rst_sync_n) begin
      ing_discard_q <= 1'b1;
    end else if (!fifo_wr_side_ready || (ing_beat_accept && ing_frame_start)) begin
      ing_discard_q <= !fifo_wr_side_ready;
    end
  end

  assign fifo_wr_valid = s_axis_tvalid & (~ing_discard_q | ing_frame_start);

  // The ingress reset input also closes the port directly. In a two-state simulation a
  // synchronizer output that powers up low never falls, so the flops behind it keep their power-up
  // value until the first clock edge.
  assign s_axis_tready = fifo_wr_ready & ing_rst_n;

  prs_async_fifo #(
      .DATA_W    (BEAT_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo (
      .wclk         (ing_clk),
      .wrst_n       (ing_rst_sync_n),
      .wr_valid     (fifo_wr_valid),
      .wr_ready     (fifo_wr_ready),
      .wr_data      ({s_axis_tuser, s_axis_tdata}),
      .wr_side_ready(fifo_wr_side_ready),
      .rclk         (core_clk),
      .rrst_n       (core_rst_n),
      .rd_valid     (fifo_rd_valid),
      .rd_ready     (fifo_rd_ready),
      .rd_data      (fifo_rd_data),
      .rd_side_ready(fifo_rd_side_ready)
  );

  prs_ingress_frame u_frame (
      .core_clk           (core_clk),
      .core_rst_n         (core_rst_n),
      .fifo_frame_valid   (fifo_rd_valid),
      .frame_fifo_ready   (fifo_rd_ready),
      .fifo_frame_data    (fifo_rd_data),
      .fifo_frame_live    (fifo_rd_side_ready),
      .regs_ing_enable    (regs_ing_enable),
      .seq_ing_prof       (seq_ing_prof),
      .ing_seq_start_req  (ing_seq_start_req),
      .ing_seq_start_frame(ing_seq_start_frame),
      .seq_ing_start_done (seq_ing_start_done),
      .seq_ing_start_rsp  (seq_ing_start_rsp),
      .ing_seq_evt_valid  (ing_seq_evt_valid),
      .ing_seq_evt        (ing_seq_evt),
      .seq_ing_abort      (seq_ing_abort),
      .ing_dfe_valid      (ing_dfe_valid),
      .ing_dfe_data       (ing_dfe_data),
      .ing_regs_err       (ing_regs_err)
  );

endmodule
