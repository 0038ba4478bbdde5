module prs_dfe_chk
  import prs_pkg::*;
  import prs_dfe_pkg::*;
(
    input logic                       core_clk,
    input logic                       core_rst_n,
    input logic                       ing_dfe_valid,
    input prs_cap_t                   ing_dfe_data,
    input logic                       dfe_rfft_valid,
    input prs_cap_t                   dfe_rfft_data,
    input logic                       dfe_seq_stats_valid,
    input prs_tag_t                   dfe_seq_stats_tag,
    input logic      [LOOK_PTR_W-1:0] occupancy,
    input logic      [LOOK_PTR_W-1:0] closed_q,
    input logic                       seg_open_q,
    input logic                       emit,
    input dfe_step_t [     ST_LAST:1] step_q
);

  logic           in_open_q;
  prs_tag_t       in_tag_q;
  logic     [1:0] in_chan_q;
  logic           out_open_q;
  prs_tag_t       out_tag_q;
  logic     [1:0] out_chan_q;
  logic     [3:0] chan_gap_q [NUM_LANES];

  // input: markers pair up, one tag between them, channels in order
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_open_q <= 1'b0;
      in_tag_q  <= '0;
      in_chan_q <= '0;
    end else if (ing_dfe_valid) begin
      if (ing_dfe_data.kind == KIND_SOF) begin
        in_open_q <= 1'b1;
        in_tag_q  <= ing_dfe_data.tag;
        in_chan_q <= '0;
      end else if (ing_dfe_data.kind == KIND_EOF) begin
        in_open_q <= 1'b0;
      end else begin
        in_chan_q <= ing_dfe_data.chan + 2'd1;
      end
    end
  end

  a_in_sof_closed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind == KIND_SOF |-> !in_open_q);

  a_in_one_tag :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind != KIND_SOF |-> in_open_q && ing_dfe_data.tag == in_tag_q);

  a_in_chan_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind == KIND_DATA |-> ing_dfe_data.chan == in_chan_q);

  // a segment starts exactly where the ingress marks the chirp start
  a_in_chirp_first :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ing_dfe_valid && ing_dfe_data.kind == KIND_DATA |-> ing_dfe_data.chirp_first == !seg_open_q);

  // look-ahead ring never overwrites an entry that was not emitted
  a_ring_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      occupancy <= LOOK_PTR_W'(LOOKAHEAD_ITEMS + 1));

  a_closed_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) closed_q <= occupancy);

  a_emit_nonempty :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) emit |-> occupancy != '0);

  // the notch state of a channel is written back before that channel is read again
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int chan = 0; chan < NUM_LANES; chan++) chan_gap_q[chan] <= 4'hf;
    end else begin
      for (int chan = 0; chan < NUM_LANES; chan++) begin
        if (step_q[ST_DC_READ].valid && step_q[ST_DC_READ].chan == 2'(chan)) chan_gap_q[chan] <= '0;
        else if (chan_gap_q[chan] != 4'hf) chan_gap_q[chan] <= chan_gap_q[chan] + 4'd1;
      end
    end
  end

  a_notch_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      step_q[ST_DC_READ].valid |-> chan_gap_q[step_q[ST_DC_READ].chan] >= 4'd2);

  // output: markers pair up, one tag between them, channels in order
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_open_q <= 1'b0;
      out_tag_q  <= '0;
      out_chan_q <= '0;
    end else if (dfe_rfft_valid) begin
      if (dfe_rfft_data.kind == KIND_SOF) begin
        out_open_q <= 1'b1;
        out_tag_q  <= dfe_rfft_data.tag;
        out_chan_q <= '0;
      end else if (dfe_rfft_data.kind == KIND_EOF) begin
        out_open_q <= 1'b0;
      end else begin
        out_chan_q <= dfe_rfft_data.chan + 2'd1;
      end
    end
  end

  a_out_sof_closed :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      dfe_rfft_valid && dfe_rfft_data.kind == KIND_SOF |-> !out_open_q);

  a_out_one_tag :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      dfe_rfft_valid && dfe_rfft_data.kind != KIND_SOF |-> out_open_q && dfe_rfft_data.tag == out_tag_q);

  a_out_chan_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      dfe_rfft_valid && dfe_rfft_data.kind == KIND_DATA |-> dfe_rfft_data.chan == out_chan_q);

  a_out_chirp_marks :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      dfe_rfft_valid && dfe_rfft_data.kind == KIND_DATA
      |-> (!dfe_rfft_data.chirp_first || dfe_rfft_data.chan == 2'd0)
          && (!dfe_rfft_data.chirp_last || dfe_rfft_data.chan == 2'd3));

  a_stats_at_eof :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      dfe_seq_stats_valid == (dfe_rfft_valid && dfe_rfft_data.kind == KIND_EOF));

  a_stats_tag :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      dfe_seq_stats_valid |-> dfe_seq_stats_tag == dfe_rfft_data.tag);

  a_out_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {dfe_rfft_valid, dfe_seq_stats_valid}
  ));

  a_out_data_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) dfe_rfft_valid |-> !$isunknown(
      dfe_rfft_data
  ));

endmodule
