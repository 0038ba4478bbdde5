module prs_axi_rd
  import prs_pkg::*;
#(
    localparam int ENTRY_W = $clog2(INFLIGHT_ENTRIES),
    localparam int PORT_W  = $clog2(RD_PORTS),
    localparam int HELD_W  = AXI_ID_W + 1,
    localparam int USER_W  = SLOT_W + FRAME_W
) (
    input  logic                                            core_clk,
    input  logic                                            core_rst_n,
    // requesters
    input  logic              [  RD_PORTS-1:0]              req_axi_rd_valid,
    output logic              [  RD_PORTS-1:0]              axi_req_rd_ready,
    input  prs_rd_req_t       [  RD_PORTS-1:0]              req_axi_rd,
    output logic              [  RD_PORTS-1:0]              axi_req_rdat_valid,
    output prs_rd_dat_t       [  RD_PORTS-1:0]              axi_req_rdat,
    input  prs_axi_port_cfg_t [  RD_PORTS-1:0]              rd_port_cfg,
    // in-flight table
    input  logic              [  RD_PORTS-1:0]              rd_hit,
    input  logic              [  RD_PORTS-1:0][ENTRY_W-1:0] rd_entry,
    output logic                                            rd_rel_valid,
    output logic              [   ENTRY_W-1:0]              rd_rel_entry,
    // error report
    output logic                                            rd_err_valid,
    output prs_tag_t                                        rd_err_tag,
    output logic              [   ENTRY_W-1:0]              rd_err_entry,
    input  logic                                            rd_err_grant,
    // read address channel
    output logic                                            m_axi_arvalid,
    input  logic                                            m_axi_arready,
    output logic              [  AXI_ID_W-1:0]              m_axi_arid,
    output logic              [AXI_ADDR_W-1:0]              m_axi_araddr,
    output logic              [           7:0]              m_axi_arlen,
    output logic              [           3:0]              m_axi_arqos,
    output logic              [    USER_W-1:0]              m_axi_aruser,
    // read data channel
    input  logic                                            m_axi_rvalid,
    output logic                                            m_axi_rready,
    input  logic              [  AXI_ID_W-1:0]              m_axi_rid,
    input  logic              [AXI_DATA_W-1:0]              m_axi_rdata,
    // bit 1 alone tells SLVERR and DECERR from OKAY and EXOKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [           1:0]              m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            m_axi_rlast
);

  typedef struct packed {
    prs_rd_req_t        req;
    logic [ENTRY_W-1:0] entry;
  } rd_queued_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [3:0]            qos;
    prs_tag_t              tag;
  } ar_beat_t;

  // request queues
  logic [RD_PORTS-1:0] queue_empty;
  // queue fill levels are not needed on this side
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RD_PORTS-1:0][1:0] queue_count;
  logic [1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RD_PORTS-1:0] queue_full;
  logic [RD_PORTS-1:0] queue_pop;
  rd_queued_t [RD_PORTS-1:0] queue_head;

  for (genvar port = 0; port < RD_PORTS; port++) begin : g_queue
    rd_queued_t queue_in;
    assign axi_req_rd_ready[port] = !queue_full[port] && rd_hit[port];
    assign queue_in.req = req_axi_rd[port];
    assign queue_in.entry = rd_entry[port];

    prs_axi_fifo #(
        .DEPTH(2),
        .WIDTH($bits(rd_queued_t))
    ) u_queue (
        .clk      (core_clk),
        .rst_n    (core_rst_n),
        .push     (req_axi_rd_valid[port] && axi_req_rd_ready[port]),
        .push_data(queue_in),
        .pop      (queue_pop[port]),
        .head     (queue_head[port]),
        .empty    (queue_empty[port]),
        .full     (queue_full[port]),
        .count    (queue_count[port])
    );
  end

  // id pool and burst table
  logic [AXI_NUM_IDS-1:0] id_free_q;
  logic [AXI_NUM_IDS-1:0] id_pending_q;
  logic [AXI_NUM_IDS-1:0] id_err_q;
  logic [AXI_NUM_IDS-1:0][PORT_W-1:0] tab_port_q;
  prs_tag_t [AXI_NUM_IDS-1:0] tab_tag_q;
  logic [AXI_NUM_IDS-1:0][BUF_OFFSET_W-1:0] tab_offset_q;
  logic [AXI_NUM_IDS-1:0][ENTRY_W-1:0] tab_entry_q;
  logic [RD_PORTS-1:0][HELD_W-1:0] held_q;

  logic alloc_any;
  logic [AXI_ID_W-1:0] alloc_id;

  always_comb begin
    alloc_any = 1'b0;
    alloc_id  = '0;
    for (int id = 0; id < AXI_NUM_IDS; id++) begin
      if (!alloc_any && id_free_q[id]) begin
        alloc_any = 1'b1;
        alloc_id  = AXI_ID_W'(id);
      end
    end
  end

  // arbitration
  logic ar_full;
  logic [RD_PORTS-1:0] eligible;
  logic [RD_PORTS-1:0][1:0] port_prio;
  logic grant_valid;
  logic [RD_PORTS-1:0] grant;
  logic [PORT_W-1:0] grant_port;
  rd_queued_t granted;

  always_comb begin
    for (int port = 0; port < RD_PORTS; port++) begin
      logic below_limit;
      below_limit = (rd_port_cfg[port].limit == '0) ? (held_q[port] < HELD_W'(AXI_NUM_IDS)) :
          (held_q[port] < HELD_W'(rd_port_cfg[port].limit));
      eligible[port] = !queue_empty[port] && below_limit && alloc_any && !ar_full;
      port_prio[port] = rd_port_cfg[port].prio;
    end
  end

  prs_axi_arb #(
      .PORTS(RD_PORTS)
  ) u_arb (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .eligible   (eligible),
      .prio       (port_prio),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_port)
  );

  assign queue_pop = grant;
  assign granted   = queue_head[grant_port];

  // address channel queue
  ar_beat_t ar_in;
  ar_beat_t ar_head;
  logic ar_empty;

  assign ar_in.id   = alloc_id;
  assign ar_in.addr = granted.req.addr;
  assign ar_in.len  = granted.req.len;
  assign ar_in.qos  = rd_port_cfg[grant_port].qos;
  assign ar_in.tag  = granted.req.tag;

  prs_axi_fifo #(
      .DEPTH(2),
      .WIDTH($bits(ar_beat_t))
  ) u_ar (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .push     (grant_valid),
      .push_data(ar_in),
      .pop      (m_axi_arvalid && m_axi_arready),
      .head     (ar_head),
      .empty    (ar_empty),
      .full     (ar_full),
      .count    (ar_count)
  );

  assign m_axi_arvalid = !ar_empty;
  assign m_axi_arid    = ar_head.id;
  assign m_axi_araddr  = ar_head.addr;
  assign m_axi_arlen   = 8'(ar_head.len);
  assign m_axi_arqos   = ar_head.qos;
  assign m_axi_aruser  = ar_head.tag;

  // read data input stage
  logic rready_q;
  logic beat_valid_q;
  logic [AXI_ID_W-1:0] beat_id_q;
  logic [AXI_DATA_W-1:0] beat_data_q;
  logic beat_err_q;
  logic beat_last_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_rready = rready_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= m_axi_rvalid && rready_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_id_q   <= '0;
      beat_data_q <= '0;
      beat_err_q  <= 1'b0;
      beat_last_q <= 1'b0;
    end else if (m_axi_rvalid && rready_q) begin
      beat_id_q   <= m_axi_rid;
      beat_data_q <= m_axi_rdata;
      beat_err_q  <= m_axi_rresp[1];
      beat_last_q <= m_axi_rlast;
    end
  end

  // lookup by id
  logic beat_known;
  logic beat_take;
  logic [PORT_W-1:0] beat_port;
  logic beat_burst_err;
  logic beat_retire;
  logic beat_hold;

  assign beat_known     = !id_free_q[beat_id_q] && !id_pending_q[beat_id_q];
  assign beat_take      = beat_valid_q && beat_known;
  assign beat_port      = tab_port_q[beat_id_q];
  assign beat_burst_err = id_err_q[beat_id_q] || beat_err_q;
  assign beat_retire    = beat_take && beat_last_q && !beat_burst_err;
  assign beat_hold      = beat_take && beat_last_q && beat_burst_err;
  assign rd_rel_valid   = beat_retire;
  assign rd_rel_entry   = tab_entry_q[beat_id_q];

  // error report, lowest pending id first. A burst with an error response keeps its id and its
  // in-flight count until the report goes out, so no report is lost and the sequencer sees it
  // before the frame's count can reach zero.
  logic err_any;
  logic [AXI_ID_W-1:0] err_id;

  always_comb begin
    err_any = 1'b0;
    err_id  = '0;
    for (int id = 0; id < AXI_NUM_IDS; id++) begin
      if (!err_any && id_pending_q[id]) begin
        err_any = 1'b1;
        err_id  = AXI_ID_W'(id);
      end
    end
  end

  assign rd_err_valid = err_any;
  assign rd_err_tag   = tab_tag_q[err_id];
  assign rd_err_entry = tab_entry_q[err_id];

  // table update
  for (genvar id = 0; id < AXI_NUM_IDS; id++) begin : g_id
    logic alloc_this;
    logic beat_this;
    logic err_this;

    assign alloc_this = grant_valid && alloc_id == AXI_ID_W'(id);
    assign beat_this  = beat_take && beat_id_q == AXI_ID_W'(id);
    assign err_this   = rd_err_grant && err_id == AXI_ID_W'(id);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        id_free_q[id]    <= 1'b1;
        id_pending_q[id] <= 1'b0;
        id_err_q[id]     <= 1'b0;
      end else if (alloc_this || beat_this || err_this) begin
        id_free_q[id]    <= !alloc_this && ((beat_this && beat_retire) || err_this);
        id_pending_q[id] <= !alloc_this && beat_this && beat_hold;
        id_err_q[id]     <= !alloc_this && beat_this && beat_burst_err;
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        tab_port_q[id]  <= '0;
        tab_tag_q[id]   <= '0;
        tab_entry_q[id] <= '0;
      end else if (alloc_this) begin
        tab_port_q[id]  <= grant_port;
        tab_tag_q[id]   <= granted.req.tag;
        tab_entry_q[id] <= granted.entry;
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        tab_offset_q[id] <= '0;
      end else if (alloc_this || beat_this) begin
        tab_offset_q[id] <= alloc_this ? granted.req.offset : tab_offset_q[id] + BUF_OFFSET_W'(1);
      end
    end
  end

  // ids held per port
  for (genvar port = 0; port < RD_PORTS; port++) begin : g_held
    logic take;
    logic give_beat;
    logic give_err;

    assign take      = grant[port];
    assign give_beat = beat_retire && beat_port == PORT_W'(port);
    assign give_err  = rd_err_grant && tab_port_q[err_id] == PORT_W'(port);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        held_q[port] <= '0;
      end else if (take || give_beat || give_err) begin
        held_q[port] <= held_q[port] + HELD_W'(take) - HELD_W'(give_beat) - HELD_W'(give_err);
      end
    end
  end

  // delivery
  logic [RD_PORTS-1:0] rdat_valid_q;
  prs_rd_dat_t rdat_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rdat_valid_q <= '0;
    end else begin
      for (int port = 0; port < RD_PORTS; port++) begin
        rdat_valid_q[port] <= beat_take && beat_port == PORT_W'(port);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rdat_q <= '0;
    end else if (beat_take) begin
      rdat_q.data   <= beat_data_q;
      rdat_q.offset <= tab_offset_q[beat_id_q];
      rdat_q.tag    <= tab_tag_q[beat_id_q];
      rdat_q.last   <= beat_last_q;
      rdat_q.err    <= beat_err_q;
    end
  end

  assign axi_req_rdat_valid = rdat_valid_q;
  for (genvar port = 0; port < RD_PORTS; port++) begin : g_rdat
    assign axi_req_rdat[port] = rdat_q;
  end

endmodule
