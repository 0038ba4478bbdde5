// the asynchronous reset also gates the assertions, which lint reads as a synchronous use
/* verilator lint_off SYNCASYNCNET */
module prs_axi_chk
  import prs_pkg::*;
#(
    localparam int USER_W  = SLOT_W + FRAME_W,
    localparam int COUNT_W = 6
) (
    input logic                                              core_clk,
    input logic                                              core_rst_n,
    // requesters
    input logic          [        RD_PORTS-1:0]              req_axi_rd_valid,
    input logic          [        RD_PORTS-1:0]              axi_req_rd_ready,
    input prs_rd_req_t   [        RD_PORTS-1:0]              req_axi_rd,
    input logic          [        RD_PORTS-1:0]              axi_req_rdat_valid,
    input logic          [        WR_PORTS-1:0]              req_axi_wr_valid,
    input logic          [        WR_PORTS-1:0]              axi_req_wr_ready,
    input prs_wr_req_t   [        WR_PORTS-1:0]              req_axi_wr,
    input logic          [        WR_PORTS-1:0]              req_axi_wdat_valid,
    input logic          [        WR_PORTS-1:0]              axi_req_wdat_ready,
    input prs_wr_dat_t   [        WR_PORTS-1:0]              req_axi_wdat,
    input logic          [        WR_PORTS-1:0]              axi_req_wrsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input prs_wr_rsp_t   [        WR_PORTS-1:0]              axi_req_wrsp,
    input prs_regs_cfg_t                                     regs_axi_cfg,
    input logic                                              seq_axi_capture,
    input prs_inflight_t [INFLIGHT_ENTRIES-1:0]              axi_seq_inflight,
    input logic                                              axi_seq_err_valid,
    input prs_err_evt_t                                      axi_regs_err,
    /* verilator lint_on UNUSEDSIGNAL */
    // axi4 master
    input logic                                              m_axi_awvalid,
    input logic                                              m_axi_awready,
    input logic          [        AXI_ID_W-1:0]              m_axi_awid,
    input logic          [      AXI_ADDR_W-1:0]              m_axi_awaddr,
    input logic          [                 7:0]              m_axi_awlen,
    input logic          [                 2:0]              m_axi_awsize,
    input logic          [                 1:0]              m_axi_awburst,
    input logic          [                 3:0]              m_axi_awqos,
    input logic          [          USER_W-1:0]              m_axi_awuser,
    input logic                                              m_axi_wvalid,
    input logic                                              m_axi_wready,
    input logic          [      AXI_DATA_W-1:0]              m_axi_wdata,
    input logic          [      AXI_STRB_W-1:0]              m_axi_wstrb,
    input logic                                              m_axi_wlast,
    input logic                                              m_axi_bvalid,
    input logic                                              m_axi_bready,
    input logic          [        AXI_ID_W-1:0]              m_axi_bid,
    input logic                                              m_axi_arvalid,
    input logic                                              m_axi_arready,
    input logic          [        AXI_ID_W-1:0]              m_axi_arid,
    input logic          [      AXI_ADDR_W-1:0]              m_axi_araddr,
    input logic          [                 7:0]              m_axi_arlen,
    input logic          [                 2:0]              m_axi_arsize,
    input logic          [                 1:0]              m_axi_arburst,
    input logic          [                 3:0]              m_axi_arqos,
    input logic          [          USER_W-1:0]              m_axi_aruser,
    input logic                                              m_axi_rvalid,
    input logic                                              m_axi_rready,
    input logic          [        AXI_ID_W-1:0]              m_axi_rid,
    input logic                                              m_axi_rlast,
    // grants inside the unit
    // arbitration settings as registered inside the unit
    input prs_axi_port_cfg_t [        RD_PORTS-1:0]              rd_port_cfg,
    input prs_axi_port_cfg_t [        WR_PORTS-1:0]              wr_port_cfg,
    input logic              [                 4:0]              cube_reserve,
    input logic              [                 4:0]              capture_limit,
    input logic                                              rd_grant_valid,
    input logic          [                 1:0]              rd_grant_port,
    input logic          [        AXI_ID_W-1:0]              rd_grant_id,
    input logic                                              wr_grant_valid,
    input logic          [                 1:0]              wr_grant_port,
    input logic          [        AXI_ID_W-1:0]              wr_grant_id,
    input logic          [       AXI_LEN_W-1:0]              wr_grant_len,
    input logic          [        RD_PORTS-1:0]              rd_eligible,
    input logic          [        RD_PORTS-1:0][        1:0] rd_prio,
    input logic          [        WR_PORTS-1:0]              wr_eligible,
    input logic          [        WR_PORTS-1:0][        1:0] wr_prio,
    input logic          [     AXI_NUM_IDS-1:0]              rd_id_free,
    input logic          [     AXI_NUM_IDS-1:0]              wr_id_free,
    // in-flight table inside the unit
    input logic          [INFLIGHT_ENTRIES-1:0]              inflight_valid,
    input logic          [INFLIGHT_ENTRIES-1:0][FRAME_W-1:0] inflight_frame,
    input logic          [INFLIGHT_ENTRIES-1:0][COUNT_W-1:0] inflight_count,
    input logic          [INFLIGHT_ENTRIES-1:0][COUNT_W-1:0] inflight_inc,
    input logic          [INFLIGHT_ENTRIES-1:0][COUNT_W-1:0] inflight_dec,
    input logic          [RD_PORTS+WR_PORTS-1:0]             inflight_req_valid,
    input logic          [RD_PORTS+WR_PORTS-1:0]             inflight_req_hit
);

  localparam int HELD_W = AXI_ID_W + 2;
  localparam int BEATS_W = 32;
  localparam int LEN_QUEUE = 32;
  localparam int LEN_PTR_W = $clog2(LEN_QUEUE);

  // ids outstanding on the bus and their owners
  logic [AXI_NUM_IDS-1:0] rd_out_q;
  logic [AXI_NUM_IDS-1:0] wr_out_q;
  logic [AXI_NUM_IDS-1:0] rd_owned_q;
  logic [AXI_NUM_IDS-1:0] wr_owned_q;
  logic [AXI_NUM_IDS-1:0][1:0] rd_owner_q;
  logic [AXI_NUM_IDS-1:0][1:0] wr_owner_q;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_out_q   <= '0;
      wr_out_q   <= '0;
      rd_owned_q <= '0;
      wr_owned_q <= '0;
      rd_owner_q <= '0;
      wr_owner_q <= '0;
    end else begin
      if (ar_fire) rd_out_q[m_axi_arid] <= 1'b1;
      if (r_fire && m_axi_rlast) begin
        rd_out_q[m_axi_rid]   <= 1'b0;
        rd_owned_q[m_axi_rid] <= 1'b0;
      end
      if (rd_grant_valid) begin
        rd_owned_q[rd_grant_id] <= 1'b1;
        rd_owner_q[rd_grant_id] <= rd_grant_port;
      end
      if (aw_fire) wr_out_q[m_axi_awid] <= 1'b1;
      if (b_fire) begin
        wr_out_q[m_axi_bid]   <= 1'b0;
        wr_owned_q[m_axi_bid] <= 1'b0;
      end
      if (wr_grant_valid) begin
        wr_owned_q[wr_grant_id] <= 1'b1;
        wr_owner_q[wr_grant_id] <= wr_grant_port;
      end
    end
  end

  // held ids per port, counted from the grant to the bus response
  logic [RD_PORTS-1:0][HELD_W-1:0] rd_held;
  logic [WR_PORTS-1:0][HELD_W-1:0] wr_held;
  logic [HELD_W-1:0] wr_owned_total;

  always_comb begin
    rd_held = '0;
    wr_held = '0;
    wr_owned_total = '0;
    for (int id = 0; id < AXI_NUM_IDS; id++) begin
      for (int port = 0; port < RD_PORTS; port++) begin
        if (rd_owned_q[id] && rd_owner_q[id] == 2'(port)) rd_held[port] = rd_held[port] + 1'b1;
      end
      for (int port = 0; port < WR_PORTS; port++) begin
        if (wr_owned_q[id] && wr_owner_q[id] == 2'(port)) wr_held[port] = wr_held[port] + 1'b1;
      end
      if (wr_owned_q[id]) wr_owned_total = wr_owned_total + 1'b1;
    end
  end

  function automatic logic [HELD_W-1:0] limit_of(input logic [4:0] limit);
    return (limit == '0) ? HELD_W'(AXI_NUM_IDS) : HELD_W'(limit);
  endfunction

  // ids never reused before their response
  a_ar_id_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) ar_fire |-> !rd_out_q[m_axi_arid]);

  a_aw_id_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) aw_fire |-> !wr_out_q[m_axi_awid]);

  a_rd_grant_id_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      rd_grant_valid |-> !rd_owned_q[rd_grant_id] && !rd_out_q[rd_grant_id]);

  a_wr_grant_id_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      wr_grant_valid |-> !wr_owned_q[wr_grant_id] && !wr_out_q[wr_grant_id]);

  a_r_id_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) r_fire |-> rd_out_q[m_axi_rid]);

  a_b_id_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) b_fire |-> wr_out_q[m_axi_bid]);

  a_rd_outstanding_max :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $countones(
      rd_owned_q
  ) <= AXI_NUM_IDS);

  a_wr_outstanding_max :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $countones(
      wr_owned_q
  ) <= AXI_NUM_IDS);

  // burst shape
  a_ar_shape :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && m_axi_arlen < 8'd16);

  a_aw_shape :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awlen < 8'd16);

  a_ar_4k :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_arvalid |-> 13'(m_axi_araddr[11:0]) + (13'(m_axi_arlen) + 13'd1) * 13'd32 <= 13'd4096);

  a_aw_4k :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_awvalid |-> 13'(m_axi_awaddr[11:0]) + (13'(m_axi_awlen) + 13'd1) * 13'd32 <= 13'd4096);

  // an accepted burst counts for its frame from the next cycle, as prs_seq sees the table
  function automatic logic frame_shown(input logic [FRAME_W-1:0] frame);
    logic shown;
    shown = 1'b0;
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      if (axi_seq_inflight[entry].valid && axi_seq_inflight[entry].frame == frame &&
          axi_seq_inflight[entry].count != '0) begin
        shown = 1'b1;
      end
    end
    return shown;
  endfunction

  for (genvar port = 0; port < RD_PORTS; port++) begin : g_rd_port
    a_req_4k :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        req_axi_rd_valid[port] |->
        13'(req_axi_rd[port].addr[11:0]) + (13'(req_axi_rd[port].len) + 13'd1) * 13'd32 <= 13'd4096);

    a_req_stable :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        req_axi_rd_valid[port] && !axi_req_rd_ready[port] |=>
        req_axi_rd_valid[port] && $stable(
        req_axi_rd[port]
    ));

    a_ready_registered :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        axi_req_rd_ready[port] |-> $past(
        req_axi_rd_valid[port] && !axi_req_rd_ready[port]
    ));

    a_accept_shown :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        req_axi_rd_valid[port] && axi_req_rd_ready[port] |=> frame_shown(
        $past(req_axi_rd[port].tag.frame)
    ));

    a_limit :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        rd_grant_valid && rd_grant_port == 2'(port) |->
        rd_held[port] < limit_of(
        rd_port_cfg[port].limit
    ));
  end

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_wr_port
    a_req_4k :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        req_axi_wr_valid[port] |->
        13'(req_axi_wr[port].addr[11:0]) + (13'(req_axi_wr[port].len) + 13'd1) * 13'd32 <= 13'd4096);

    a_req_stable :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        req_axi_wr_valid[port] && !axi_req_wr_ready[port] |=>
        req_axi_wr_valid[port] && $stable(
        req_axi_wr[port]
    ));

    a_ready_registered :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        axi_req_wr_ready[port] |-> $past(
        req_axi_wr_valid[port] && !axi_req_wr_ready[port]
    ));

    a_accept_shown :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        req_axi_wr_valid[port] && axi_req_wr_ready[port] |=> frame_shown(
        $past(req_axi_wr[port].tag.frame)
    ));

    a_wdat_stable :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        req_axi_wdat_valid[port] && !axi_req_wdat_ready[port] |=>
        req_axi_wdat_valid[port] && $stable(
        req_axi_wdat[port]
    ));

    a_limit :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        wr_grant_valid && wr_grant_port == 2'(port) |->
        wr_held[port] < limit_of(
        wr_port_cfg[port].limit
    ));
  end

  // arbitration grants an eligible port of the highest priority, whenever one is eligible
  a_rd_work_conserving :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rd_eligible != '0 |-> rd_grant_valid);

  a_wr_work_conserving :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) wr_eligible != '0 |-> wr_grant_valid);

  a_rd_grant_eligible :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      rd_grant_valid |-> rd_eligible[rd_grant_port]);

  a_wr_grant_eligible :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      wr_grant_valid |-> wr_eligible[wr_grant_port]);

  // within a level, a port that stays eligible is passed over by fewer grants than there are ports
  for (genvar port = 0; port < RD_PORTS; port++) begin : g_rd_prio
    logic [3:0] passed_q;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        passed_q <= '0;
      end else if (rd_grant_valid && rd_prio[rd_grant_port] == rd_prio[port]) begin
        passed_q <= (rd_eligible[port] && rd_grant_port != 2'(port)) ? passed_q + 1'b1 : '0;
      end
    end

    a_highest :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        rd_grant_valid && rd_eligible[port] |-> rd_prio[port] <= rd_prio[rd_grant_port]);

    a_round_robin :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) passed_q < 4'(RD_PORTS));
  end

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_wr_prio
    logic [3:0] passed_q;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        passed_q <= '0;
      end else if (wr_grant_valid && wr_prio[wr_grant_port] == wr_prio[port]) begin
        passed_q <= (wr_eligible[port] && wr_grant_port != 2'(port)) ? passed_q + 1'b1 : '0;
      end
    end

    a_highest :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        wr_grant_valid && wr_eligible[port] |-> wr_prio[port] <= wr_prio[wr_grant_port]);

    a_round_robin :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) passed_q < 4'(WR_PORTS));
  end

  // the lowest free id is taken
  a_rd_lowest_id :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      rd_grant_valid |-> rd_id_free[rd_grant_id] &&
      (rd_id_free & ((AXI_NUM_IDS'(1) << rd_grant_id) - 1'b1)) == '0);

  a_wr_lowest_id :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      wr_grant_valid |-> wr_id_free[wr_grant_id] &&
      (wr_id_free & ((AXI_NUM_IDS'(1) << wr_grant_id) - 1'b1)) == '0);

  // capture reserve and the doppler write-back limit
  a_capture_dfft_limit :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_axi_capture && wr_grant_valid && wr_grant_port == 2'(WR_PORT_DFFT) |->
      wr_held[WR_PORT_DFFT] < HELD_W'(capture_limit));

  a_capture_reserve :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      seq_axi_capture && wr_grant_valid && wr_grant_port != 2'(WR_PORT_CUBE) |->
      HELD_W'(AXI_NUM_IDS) - wr_owned_total - 1'b1 + wr_held[WR_PORT_CUBE] >=
      HELD_W'(cube_reserve));

  // every burst's data is buffered when its address is granted
  logic [WR_PORTS-1:0][BEATS_W-1:0] beats_in_q;
  logic [WR_PORTS-1:0][BEATS_W-1:0] beats_claimed_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beats_in_q      <= '0;
      beats_claimed_q <= '0;
    end else begin
      for (int port = 0; port < WR_PORTS; port++) begin
        if (req_axi_wdat_valid[port] && axi_req_wdat_ready[port]) begin
          beats_in_q[port] <= beats_in_q[port] + 1'b1;
        end
        if (wr_grant_valid && wr_grant_port == 2'(port)) begin
          beats_claimed_q[port] <= beats_claimed_q[port] + BEATS_W'(wr_grant_len) + 1'b1;
        end
      end
    end
  end

  a_aw_data_buffered :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      wr_grant_valid |->
      beats_in_q[wr_grant_port] - beats_claimed_q[wr_grant_port] > BEATS_W'(wr_grant_len));

  // write beats per burst match awlen, matched in address order
  logic [LEN_QUEUE-1:0][7:0] aw_len_q;
  logic [LEN_QUEUE-1:0][7:0] w_len_q;
  logic [LEN_PTR_W:0] aw_wr_q;
  logic [LEN_PTR_W:0] aw_rd_q;
  logic [LEN_PTR_W:0] w_wr_q;
  logic [LEN_PTR_W:0] w_rd_q;
  logic [7:0] w_beats_q;
  logic len_match;

  assign len_match = (aw_wr_q != aw_rd_q) && (w_wr_q != w_rd_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aw_len_q  <= '0;
      w_len_q   <= '0;
      aw_wr_q   <= '0;
      aw_rd_q   <= '0;
      w_wr_q    <= '0;
      w_rd_q    <= '0;
      w_beats_q <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_q[aw_wr_q[LEN_PTR_W-1:0]] <= m_axi_awlen;
        aw_wr_q <= aw_wr_q + 1'b1;
      end
      if (w_fire) begin
        w_beats_q <= m_axi_wlast ? '0 : w_beats_q + 1'b1;
        if (m_axi_wlast) begin
          w_len_q[w_wr_q[LEN_PTR_W-1:0]] <= w_beats_q;
          w_wr_q <= w_wr_q + 1'b1;
        end
      end
      if (len_match) begin
        aw_rd_q <= aw_rd_q + 1'b1;
        w_rd_q  <= w_rd_q + 1'b1;
      end
    end
  end

  a_w_len :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      len_match |-> aw_len_q[aw_rd_q[LEN_PTR_W-1:0]] == w_len_q[w_rd_q[LEN_PTR_W-1:0]]);

  a_w_beats_max :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) w_fire |-> w_beats_q < 8'd16);

  // strobes enable bytes 0 up to some byte, and all of them in a burst of more than one beat
  a_w_strb_run :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_wvalid |-> m_axi_wstrb[0] && ((m_axi_wstrb & (m_axi_wstrb + 1'b1)) == '0));

  a_w_strb_full :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_wvalid && (w_beats_q != '0 || !m_axi_wlast) |-> &m_axi_wstrb);

  // valid and ready on the five channels
  a_aw_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awqos, m_axi_awuser}
  ));

  a_w_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_ar_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arqos, m_axi_aruser}
  ));

  logic out_of_reset_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  a_r_ready :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) out_of_reset_q |-> m_axi_rready);

  a_b_ready :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) out_of_reset_q |-> m_axi_bready);

  a_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        m_axi_rready,
        m_axi_bready,
        axi_req_rd_ready,
        axi_req_rdat_valid,
        axi_req_wr_ready,
        axi_req_wdat_ready,
        axi_req_wrsp_valid,
        axi_seq_err_valid
      }
  ));

  // sampled on the clock, because the reset edge itself races the flops it clears
  a_no_accept_in_reset :
  assert property (@(posedge core_clk) !core_rst_n |-> (axi_req_rd_ready == '0 && axi_req_wr_ready == '0));

  // in-flight counts
  for (genvar entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin : g_entry
    a_no_underflow :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        7'(inflight_count[entry]) + 7'(inflight_inc[entry]) >= 7'(inflight_dec[entry]));

    a_no_overflow :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        7'(inflight_count[entry]) + 7'(inflight_inc[entry]) < 7'd64);

    a_release_valid :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        inflight_dec[entry] != '0 |-> inflight_valid[entry]);

    for (genvar other = entry + 1; other < INFLIGHT_ENTRIES; other++) begin : g_other
      a_unique_frame :
      assert property (@(posedge core_clk) disable iff (!core_rst_n)
          inflight_valid[entry] && inflight_valid[other] |->
          inflight_frame[entry] != inflight_frame[other]);
    end
  end

  // the table holds every frame that the frame-timing rule lets have bursts in flight at once,
  // given the ring port's reset limit of 4 or less
  logic ring_limit_small;

  assign ring_limit_small = wr_port_cfg[WR_PORT_POST].limit != '0 &&
      wr_port_cfg[WR_PORT_POST].limit <= 5'd4;

  a_entry_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ring_limit_small && (inflight_req_valid & ~inflight_req_hit) != '0 |-> !(&inflight_valid));

  // each write response carries the identity its requester gave the burst
  logic [BURST_ID_W-1:0] accepted_burst[WR_PORTS][$];
  logic [BURST_ID_W-1:0] answered_burst[WR_PORTS][$];
  logic [AXI_NUM_IDS-1:0][BURST_ID_W-1:0] id_burst_q;
  logic [AXI_NUM_IDS-1:0][1:0] id_port_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int port = 0; port < WR_PORTS; port++) begin
        accepted_burst[port].delete();
        answered_burst[port].delete();
      end
      id_burst_q <= '0;
      id_port_q  <= '0;
    end else begin
      for (int port = 0; port < WR_PORTS; port++) begin
        if (req_axi_wr_valid[port] && axi_req_wr_ready[port]) begin
          accepted_burst[port].push_back(req_axi_wr[port].burst);
        end
        if (axi_req_wrsp_valid[port]) begin
          if (answered_burst[port].size() == 0) begin
            $error("write response at port %0d without a response from memory", port);
          end else if (axi_req_wrsp[port].burst != answered_burst[port][0]) begin
            $error("write response at port %0d carries burst %0d, expected %0d", port,
                   axi_req_wrsp[port].burst, answered_burst[port][0]);
          end
          if (answered_burst[port].size() != 0) begin
            void'(answered_burst[port].pop_front());
          end
        end
      end
      if (wr_grant_valid) begin
        id_burst_q[wr_grant_id] <= accepted_burst[wr_grant_port][0];
        id_port_q[wr_grant_id]  <= wr_grant_port;
        void'(accepted_burst[wr_grant_port].pop_front());
      end
      if (m_axi_bvalid && m_axi_bready) begin
        answered_burst[id_port_q[m_axi_bid]].push_back(id_burst_q[m_axi_bid]);
      end
    end
  end

  a_err_event :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      axi_seq_err_valid == axi_regs_err.valid &&
      (!axi_regs_err.valid || (axi_regs_err.sev == SEV_MAJOR && axi_regs_err.reason == RSN_AXI_RESP)));

endmodule
