module prs_ingress_chk
  import prs_pkg::*;
(
    input logic                       ing_clk,
    input logic                       ing_rst_n,
    input logic                       core_clk,
    input logic                       core_rst_n,
    input logic                       s_axis_tvalid,
    input logic                       s_axis_tready,
    input logic                       fifo_wr_side_ready,
    input logic                       fifo_rd_valid,
    input logic                       fifo_rd_ready,
    input logic                       ing_seq_start_req,
    input logic         [FRAME_W-1:0] ing_seq_start_frame,
    input logic                       seq_ing_start_done,
    input logic                       ing_dfe_valid,
    input prs_cap_t                   ing_dfe_data,
    input prs_err_evt_t               ing_regs_err
);

  logic                   open_q;
  prs_tag_t               open_tag_q;
  logic     [        1:0] next_chan_q;
  logic                   started_q;
  logic     [FRAME_W-1:0] last_frame_q;
  logic                   waiting_q;

  // stream slave: ready follows the reset handshake only, the fifo never fills at the specified rates
  a_ready_outside_reset :
  assert property (@(posedge ing_clk) disable iff (!ing_rst_n || !core_rst_n)
      fifo_wr_side_ready |-> s_axis_tready);

  a_not_ready_in_reset :
  assert property (@(posedge ing_clk) !fifo_wr_side_ready |-> !s_axis_tready);

  a_stream_known :
  assert property (@(posedge ing_clk) disable iff (!ing_rst_n) !$isunknown(
      {s_axis_tvalid, s_axis_tready}
  ));

  // core side pops at most every second cycle
  a_pop_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      fifo_rd_valid && fifo_rd_ready |=> !(fifo_rd_valid && fifo_rd_ready));

  // sequencer handshake: one pulse, then no new request before the answer
  a_req_pulse :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) ing_seq_start_req |=> !ing_seq_start_req);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      waiting_q <= 1'b0;
    end else if (ing_seq_start_req || seq_ing_start_done) begin
      waiting_q <= ing_seq_start_req & ~seq_ing_start_done;
    end
  end

  a_req_after_done :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) ing_seq_start_req |-> !waiting_q);

  // frame numbers count up by one from reset
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      started_q    <= 1'b0;
      last_frame_q <= '0;
    end else if (ing_seq_start_req) begin
      started_q    <= 1'b1;
      last_frame_q <= ing_seq_start_frame;
    end
  end

  a_frame_numbers :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_seq_start_req |-> (started_q ? ing_seq_start_frame == last_frame_q + FRAME_W'(1)
                                       : ing_seq_start_frame == '0));

  // capture stream: markers pair up, one tag per frame, channels in order
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q      <= 1'b0;
      open_tag_q  <= '0;
      next_chan_q <= '0;
    end else if (ing_dfe_valid) begin
      if (ing_dfe_data.kind == KIND_SOF) begin
        open_q      <= 1'b1;
        open_tag_q  <= ing_dfe_data.tag;
        next_chan_q <= '0;
      end else if (ing_dfe_data.kind == KIND_EOF) begin
        open_q <= 1'b0;
      end else begin
        next_chan_q <= ing_dfe_data.chan + 2'd1;
      end
    end
  end

  a_sof_closed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind == KIND_SOF |-> !open_q);

  a_inside_frame :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind != KIND_SOF |-> open_q && ing_dfe_data.tag == open_tag_q);

  a_chan_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind == KIND_DATA |-> ing_dfe_data.chan == next_chan_q);

  a_chirp_marks :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind == KIND_DATA
      |-> (!ing_dfe_data.chirp_first || ing_dfe_data.chan == 2'd0)
          && (!ing_dfe_data.chirp_last || ing_dfe_data.chan == 2'd3));

  a_kind_legal :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid |-> ing_dfe_data.kind != 2'd3);

  a_eof_status :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind == KIND_EOF
      |-> (ing_dfe_data.status == FST_GOOD) == (ing_dfe_data.reason == RSN_NONE));

  a_err_minor :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_regs_err.valid |-> ing_regs_err.sev == SEV_MINOR);

  a_core_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {ing_dfe_valid, ing_seq_start_req, ing_regs_err.valid, fifo_rd_ready}
  ));

endmodule
