/* verilator lint_off BLKSEQ */
module prs_close_chk
  import prs_pkg::*;
(
    input logic                           core_clk,
    input logic                           core_rst_n,
    // requests and their responses at the requester side of prs_axi
    input logic        [RD_PORTS-1:0]     req_axi_rd_valid,
    input logic        [RD_PORTS-1:0]     axi_req_rd_ready,
    // only the tags of requests and responses are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input prs_rd_req_t [RD_PORTS-1:0]     req_axi_rd,
    input logic        [RD_PORTS-1:0]     axi_req_rdat_valid,
    input prs_rd_dat_t [RD_PORTS-1:0]     axi_req_rdat,
    input logic        [WR_PORTS-1:0]     req_axi_wr_valid,
    input logic        [WR_PORTS-1:0]     axi_req_wr_ready,
    input prs_wr_req_t [WR_PORTS-1:0]     req_axi_wr,
    input logic        [WR_PORTS-1:0]     axi_req_wrsp_valid,
    input prs_wr_rsp_t [WR_PORTS-1:0]     axi_req_wrsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // close answers of prs_seq, the one prs_post takes, and frame starts
    input prs_abort_t                     seq_post_answer,
    input logic                           post_answer_taken,
    input logic                           start_fire,
    input logic        [     FRAME_W-1:0] start_frame,
    // half releases and the end of a hold, as decided in prs_seq
    input logic        [  NUM_HALVES-1:0] release_half,
    input logic        [  NUM_HALVES-1:0][FRAME_W-1:0] half_frame,
    input logic                           hold_release,
    input logic        [     FRAME_W-1:0] hold_frame,
    // address handshakes and responses at the AXI master port
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic        [    AXI_ID_W-1:0] m_axi_awid,
    input logic        [SLOT_W+FRAME_W-1:0] m_axi_awuser,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic        [    AXI_ID_W-1:0] m_axi_bid,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic        [    AXI_ID_W-1:0] m_axi_arid,
    input logic        [SLOT_W+FRAME_W-1:0] m_axi_aruser,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready,
    input logic                           m_axi_rlast,
    input logic        [    AXI_ID_W-1:0] m_axi_rid
);

  localparam int unsigned FRAMES = 1 << FRAME_W;

  // The commit check reads of prs_seq carry a frame number half the number space away from the next
  // frame, which belongs to no frame, so that port is left out.
  function automatic logic rd_port_of_frame(input int port);
    return port != RD_PORT_SEQ;
  endfunction

  // Ring writes and steering-matrix reads do not touch the cube, so an aborted frame's record may
  // still be written after its half was released.
  function automatic logic rd_port_of_cube(input int port);
    return port == RD_PORT_DFFT || port == RD_PORT_GATHER;
  endfunction

  function automatic logic wr_port_of_cube(input int port);
    return port == WR_PORT_CUBE || port == WR_PORT_DFFT;
  endfunction

  // bursts of every frame accepted and not yet answered, frames granted their close, last offers
  logic [7:0] burst_count_q[FRAMES];
  logic       granted_q    [FRAMES];
  logic       released_q   [FRAMES];
  // The release rule counts a burst in flight from its acceptance at the request port until its
  // response is taken at the AXI port, which can be cycles before the requester sees it.
  logic [7:0] flight_q[FRAMES];
  logic [FRAME_W-1:0] write_id_frame_q[AXI_NUM_IDS];
  logic [FRAME_W-1:0] read_id_frame_q [AXI_NUM_IDS];
  logic [RD_PORTS-1:0] rd_offer_q;
  logic [RD_PORTS-1:0][FRAME_W-1:0] rd_frame_q;
  logic [WR_PORTS-1:0] wr_offer_q;
  logic [WR_PORTS-1:0][FRAME_W-1:0] wr_frame_q;

  logic grant;
  logic [FRAME_W-1:0] grant_frame;
  logic offered_now;
  logic offered_before;

  function automatic logic gone(input logic [FRAME_W-1:0] frame);
    logic now;
    now = hold_release && hold_frame == frame;
    for (int half = 0; half < NUM_HALVES; half++) begin
      now |= release_half[half] && half_frame[half] == frame;
    end
    return now || released_q[frame];
  endfunction

  function automatic logic offered_before_of(input logic [FRAME_W-1:0] frame);
    logic offered;
    offered = 1'b0;
    for (int port = 0; port < RD_PORTS; port++) begin
      offered |= rd_offer_q[port] && rd_frame_q[port] == frame;
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      offered |= wr_offer_q[port] && wr_frame_q[port] == frame;
    end
    return offered;
  endfunction

  // A grant is an answer without a reason that prs_post takes while it waits for it. prs_seq also
  // answers a repeated ask of a frame that no longer holds a half, after an abort released it, and
  // prs_post ignores that answer because it is rewriting the record by then.
  assign grant = post_answer_taken && seq_post_answer.valid && seq_post_answer.reason == RSN_NONE;
  assign grant_frame = seq_post_answer.frame;

  always_comb begin
    offered_now    = 1'b0;
    offered_before = 1'b0;
    for (int port = 0; port < RD_PORTS; port++) begin
      if (rd_port_of_frame(port)) begin
        offered_now    |= req_axi_rd_valid[port] && req_axi_rd[port].tag.frame == grant_frame;
        offered_before |= rd_offer_q[port] && rd_frame_q[port] == grant_frame;
      end
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      offered_now    |= req_axi_wr_valid[port] && req_axi_wr[port].tag.frame == grant_frame;
      offered_before |= wr_offer_q[port] && wr_frame_q[port] == grant_frame;
    end
  end

  // One block checks and then counts, so every check sees the counts of earlier cycles only. The
  // answer is registered in prs_seq, so the grant was decided one cycle before it is seen. A burst
  // offered in that cycle, offered now, or accepted earlier and still unanswered fails.
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      for (int frame = 0; frame < FRAMES; frame++) begin
        burst_count_q[frame] = '0;
        granted_q[frame]     = 1'b0;
        released_q[frame]    = 1'b0;
        flight_q[frame]      = '0;
      end
      for (int id = 0; id < AXI_NUM_IDS; id++) begin
        write_id_frame_q[id] = '0;
        read_id_frame_q[id]  = '0;
      end
      rd_offer_q = '0;
      wr_offer_q = '0;
      rd_frame_q = '0;
      wr_frame_q = '0;
    end else begin
      if (grant) begin
        a_grant_no_burst_in_flight :
        assert (burst_count_q[grant_frame] == '0)
        else $error("close of frame %0d granted with %0d of its bursts in flight", grant_frame,
                    burst_count_q[grant_frame]);
        a_grant_no_burst_offered :
        assert (!offered_now && !offered_before)
        else
          $error(
              "close of frame %0d granted while a burst of it is offered (ports offering any frame: read %b, write %b)",
              grant_frame, req_axi_rd_valid | rd_offer_q, req_axi_wr_valid | wr_offer_q
          );
      end

      // a half is released, or a hold ends, with no burst of the frame in flight and no request of it
      // offered in the cycle before, on any port
      for (int half = 0; half < NUM_HALVES; half++) begin
        if (release_half[half]) begin
          a_release_no_burst_in_flight :
          assert (flight_q[half_frame[half]] == '0)
          else $error("half %0d of frame %0d released with %0d of its bursts in flight", half, half_frame[half],
                      flight_q[half_frame[half]]);
          a_release_no_burst_offered :
          assert (!offered_before_of(half_frame[half]))
          else
            $error(
                "half %0d of frame %0d released with a burst of it offered in the cycle before (read %b, write %b)",
                half, half_frame[half], rd_offer_q, wr_offer_q
            );
        end
      end
      if (hold_release) begin
        a_hold_end_no_burst_in_flight :
        assert (flight_q[hold_frame] == '0)
        else $error("hold on the half of frame %0d ended with %0d of its bursts in flight", hold_frame,
                    flight_q[hold_frame]);
        a_hold_end_no_burst_offered :
        assert (!offered_before_of(hold_frame))
        else
          $error("hold on the half of frame %0d ended with a burst of it offered in the cycle before (read %b, write %b)",
                 hold_frame, rd_offer_q, wr_offer_q);
      end

      // no request of a frame after its close
      for (int port = 0; port < RD_PORTS; port++) begin
        if (rd_port_of_frame(port) && req_axi_rd_valid[port]) begin
          a_no_read_after_close :
          assert (!granted_q[req_axi_rd[port].tag.frame])
          else $error("read port %0d offers a burst of frame %0d after its close", port,
                      req_axi_rd[port].tag.frame);
        end
      end
      for (int port = 0; port < WR_PORTS; port++) begin
        if (req_axi_wr_valid[port]) begin
          a_no_write_after_close :
          assert (!granted_q[req_axi_wr[port].tag.frame])
          else $error("write port %0d offers a burst of frame %0d after its close", port,
                      req_axi_wr[port].tag.frame);
        end
      end

      // A release is decided from the offers of the cycle before, so a request of the frame offered in
      // the cycle of the decision would also reach prs_axi after its half changed.
      for (int port = 0; port < RD_PORTS; port++) begin
        if (rd_port_of_cube(port) && req_axi_rd_valid[port]) begin
          a_no_read_after_release :
          assert (!gone(req_axi_rd[port].tag.frame))
          else $error("read port %0d offers a burst of frame %0d after its half was released or handed over",
                      port, req_axi_rd[port].tag.frame);
        end
      end
      for (int port = 0; port < WR_PORTS; port++) begin
        if (wr_port_of_cube(port) && req_axi_wr_valid[port]) begin
          a_no_write_after_release :
          assert (!gone(req_axi_wr[port].tag.frame))
          else $error("write port %0d offers a burst of frame %0d after its half was released or handed over",
                      port, req_axi_wr[port].tag.frame);
        end
      end

      // accepted bursts, then answered ones
      for (int port = 0; port < RD_PORTS; port++) begin
        if (rd_port_of_frame(port) && req_axi_rd_valid[port] && axi_req_rd_ready[port]) begin
          burst_count_q[req_axi_rd[port].tag.frame] = burst_count_q[req_axi_rd[port].tag.frame] + 1'b1;
        end
      end
      for (int port = 0; port < WR_PORTS; port++) begin
        if (req_axi_wr_valid[port] && axi_req_wr_ready[port]) begin
          burst_count_q[req_axi_wr[port].tag.frame] = burst_count_q[req_axi_wr[port].tag.frame] + 1'b1;
        end
      end
      for (int port = 0; port < RD_PORTS; port++) begin
        if (rd_port_of_frame(port) && req_axi_rd_valid[port] && axi_req_rd_ready[port]) begin
          flight_q[req_axi_rd[port].tag.frame] = flight_q[req_axi_rd[port].tag.frame] + 1'b1;
        end
      end
      for (int port = 0; port < WR_PORTS; port++) begin
        if (req_axi_wr_valid[port] && axi_req_wr_ready[port]) begin
          flight_q[req_axi_wr[port].tag.frame] = flight_q[req_axi_wr[port].tag.frame] + 1'b1;
        end
      end
      if (m_axi_bvalid && m_axi_bready && flight_q[write_id_frame_q[m_axi_bid]] != '0) begin
        flight_q[write_id_frame_q[m_axi_bid]] = flight_q[write_id_frame_q[m_axi_bid]] - 1'b1;
      end
      // the commit check reads belong to no frame and find a count of 0
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && flight_q[read_id_frame_q[m_axi_rid]] != '0) begin
        flight_q[read_id_frame_q[m_axi_rid]] = flight_q[read_id_frame_q[m_axi_rid]] - 1'b1;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        write_id_frame_q[m_axi_awid] = m_axi_awuser[FRAME_W-1:0];
      end
      if (m_axi_arvalid && m_axi_arready) begin
        read_id_frame_q[m_axi_arid] = m_axi_aruser[FRAME_W-1:0];
      end
      for (int port = 0; port < RD_PORTS; port++) begin
        if (rd_port_of_frame(port) && axi_req_rdat_valid[port] && axi_req_rdat[port].last
            && burst_count_q[axi_req_rdat[port].tag.frame] != '0) begin
          burst_count_q[axi_req_rdat[port].tag.frame] = burst_count_q[axi_req_rdat[port].tag.frame] - 1'b1;
        end
      end
      for (int port = 0; port < WR_PORTS; port++) begin
        if (axi_req_wrsp_valid[port] && burst_count_q[axi_req_wrsp[port].tag.frame] != '0) begin
          burst_count_q[axi_req_wrsp[port].tag.frame] = burst_count_q[axi_req_wrsp[port].tag.frame] - 1'b1;
        end
      end

      // a frame number used again by a new frame start loses its close
      if (grant) begin
        granted_q[grant_frame] = 1'b1;
      end
      if (hold_release) begin
        released_q[hold_frame] = 1'b1;
      end
      for (int half = 0; half < NUM_HALVES; half++) begin
        if (release_half[half]) begin
          released_q[half_frame[half]] = 1'b1;
        end
      end
      if (start_fire) begin
        granted_q[start_frame]  = 1'b0;
        released_q[start_frame] = 1'b0;
      end
      for (int port = 0; port < RD_PORTS; port++) begin
        rd_offer_q[port] = rd_port_of_frame(port) && req_axi_rd_valid[port];
        rd_frame_q[port] = req_axi_rd[port].tag.frame;
      end
      for (int port = 0; port < WR_PORTS; port++) begin
        wr_offer_q[port] = req_axi_wr_valid[port];
        wr_frame_q[port] = req_axi_wr[port].tag.frame;
      end
    end
  end

endmodule
