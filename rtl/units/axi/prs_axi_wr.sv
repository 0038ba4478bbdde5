module prs_axi_wr
  import prs_pkg::*;
#(
    parameter  int WBUF_DEPTH = 128,
    localparam int ENTRY_W    = $clog2(INFLIGHT_ENTRIES),
    localparam int PORT_W     = $clog2(WR_PORTS),
    localparam int HELD_W     = AXI_ID_W + 1,
    localparam int USER_W     = SLOT_W + FRAME_W
) (
    input  logic                                            core_clk,
    input  logic                                            core_rst_n,
    // requesters
    input  logic              [  WR_PORTS-1:0]              req_axi_wr_valid,
    output logic              [  WR_PORTS-1:0]              axi_req_wr_ready,
    input  prs_wr_req_t       [  WR_PORTS-1:0]              req_axi_wr,
    input  logic              [  WR_PORTS-1:0]              req_axi_wdat_valid,
    output logic              [  WR_PORTS-1:0]              axi_req_wdat_ready,
    input  prs_wr_dat_t       [  WR_PORTS-1:0]              req_axi_wdat,
    output logic              [  WR_PORTS-1:0]              axi_req_wrsp_valid,
    output prs_wr_rsp_t       [  WR_PORTS-1:0]              axi_req_wrsp,
    input  prs_axi_port_cfg_t [  WR_PORTS-1:0]              wr_port_cfg,
    input  logic              [           4:0]              cube_reserve,
    input  logic              [           4:0]              dfft_capture_limit,
    input  logic                                            seq_axi_capture,
    // in-flight table
    input  logic              [  WR_PORTS-1:0]              wr_hit,
    input  logic              [  WR_PORTS-1:0][ENTRY_W-1:0] wr_entry,
    output logic                                            wr_rel_valid,
    output logic              [   ENTRY_W-1:0]              wr_rel_entry,
    // error report
    output logic                                            wr_err_valid,
    output prs_tag_t                                        wr_err_tag,
    output logic              [   ENTRY_W-1:0]              wr_err_entry,
    input  logic                                            wr_err_grant,
    // write channels
    output logic                                            m_axi_awvalid,
    input  logic                                            m_axi_awready,
    output logic              [  AXI_ID_W-1:0]              m_axi_awid,
    output logic              [AXI_ADDR_W-1:0]              m_axi_awaddr,
    output logic              [           7:0]              m_axi_awlen,
    output logic              [           3:0]              m_axi_awqos,
    output logic              [    USER_W-1:0]              m_axi_awuser,
    output logic                                            m_axi_wvalid,
    input  logic                                            m_axi_wready,
    output logic              [AXI_DATA_W-1:0]              m_axi_wdata,
    output logic              [AXI_STRB_W-1:0]              m_axi_wstrb,
    output logic                                            m_axi_wlast,
    input  logic                                            m_axi_bvalid,
    output logic                                            m_axi_bready,
    input  logic              [  AXI_ID_W-1:0]              m_axi_bid,
    // bit 1 alone tells SLVERR and DECERR from OKAY and EXOKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [           1:0]              m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    // buffer ecc
    input  logic              [  WR_PORTS-1:0]              wbuf_inj_arm,
    input  logic                                            wbuf_inj_double,
    output logic                                            wbuf_inj_done,
    output prs_ecc_evt_t                                    wbuf_ecc_evt
);

  localparam int BUF_ADDR_W = $clog2(WBUF_DEPTH);
  localparam int BUF_PTR_W = BUF_ADDR_W + 1;
  localparam int BYTE_W = $clog2(AXI_STRB_W);
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // pointers wrap by their top bit, and a whole burst must fit
  if ((1 << BUF_ADDR_W) != WBUF_DEPTH || WBUF_DEPTH < AXI_BURST_MAX) begin : g_depth_check
    $error("WBUF_DEPTH must be a power of two of at least AXI_BURST_MAX");
  end

  typedef struct packed {
    prs_wr_req_t        req;
    logic [ENTRY_W-1:0] entry;
  } wr_queued_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [3:0]            qos;
    prs_tag_t              tag;
  } aw_beat_t;

  typedef struct packed {
    logic [PORT_W-1:0]    port;
    logic [AXI_ID_W-1:0]  id;
    logic [AXI_LEN_W-1:0] len;
    logic [BYTE_W-1:0]    last_byte;
    prs_tag_t             tag;
  } w_burst_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  // request queues
  logic [WR_PORTS-1:0] queue_empty;
  // fill levels and the full flag of the credited output queue are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WR_PORTS-1:0][2:0] queue_count;
  logic [1:0] aw_count;
  logic [AXI_ID_W:0] wq_count;
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WR_PORTS-1:0] queue_full;
  logic [WR_PORTS-1:0] queue_pop;
  wr_queued_t [WR_PORTS-1:0] queue_head;

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_queue
    wr_queued_t queue_in;
    assign axi_req_wr_ready[port] = !queue_full[port] && wr_hit[port];
    assign queue_in.req = req_axi_wr[port];
    assign queue_in.entry = wr_entry[port];

    prs_axi_fifo #(
        .DEPTH(4),
        .WIDTH($bits(wr_queued_t))
    ) u_queue (
        .clk      (core_clk),
        .rst_n    (core_rst_n),
        .push     (req_axi_wr_valid[port] && axi_req_wr_ready[port]),
        .push_data(queue_in),
        .pop      (queue_pop[port]),
        .head     (queue_head[port]),
        .empty    (queue_empty[port]),
        .full     (queue_full[port]),
        .count    (queue_count[port])
    );
  end

  // data buffers, with a count of the beats not yet claimed by a granted burst
  logic [WR_PORTS-1:0][BUF_PTR_W-1:0] write_ptr_q;
  logic [WR_PORTS-1:0][BUF_PTR_W-1:0] read_ptr_q;
  logic [WR_PORTS-1:0][BUF_PTR_W-1:0] unclaimed_q;
  logic [WR_PORTS-1:0] buf_read;
  logic [WR_PORTS-1:0][AXI_DATA_W-1:0] buf_rdata;
  logic [WR_PORTS-1:0] buf_corr;
  logic [WR_PORTS-1:0] buf_uncorr;
  logic [WR_PORTS-1:0][BUF_ADDR_W-1:0] buf_ecc_addr;
  logic [WR_PORTS-1:0] buf_inj_done;
  logic [WR_PORTS-1:0] claim;
  // named for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_LEN_W-1:0] grant_len;
  /* verilator lint_on UNUSEDSIGNAL */

  // strobes travel with the burst, so a corrupt buffer word can change data only
  for (genvar port = 0; port < WR_PORTS; port++) begin : g_buf
    logic write_beat;

    assign axi_req_wdat_ready[port] = write_ptr_q[port] != (read_ptr_q[port] ^ BUF_PTR_W'(WBUF_DEPTH));
    assign write_beat = req_axi_wdat_valid[port] && axi_req_wdat_ready[port];

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        write_ptr_q[port] <= '0;
      end else if (write_beat) begin
        write_ptr_q[port] <= write_ptr_q[port] + BUF_PTR_W'(1);
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        unclaimed_q[port] <= '0;
      end else if (write_beat || claim[port]) begin
        unclaimed_q[port] <= unclaimed_q[port] + BUF_PTR_W'(write_beat) -
            (claim[port] ? BUF_PTR_W'(queue_head[port].req.len) + BUF_PTR_W'(1) : '0);
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        read_ptr_q[port] <= '0;
      end else if (buf_read[port]) begin
        read_ptr_q[port] <= read_ptr_q[port] + BUF_PTR_W'(1);
      end
    end

    prs_ram_1r1w #(
        .DEPTH (WBUF_DEPTH),
        .DATA_W(AXI_DATA_W)
    ) u_ram (
        .clk       (core_clk),
        .rst_n     (core_rst_n),
        .we        (write_beat),
        .waddr     (write_ptr_q[port][BUF_ADDR_W-1:0]),
        .wdata     (req_axi_wdat[port].data),
        .re        (buf_read[port]),
        .raddr     (read_ptr_q[port][BUF_ADDR_W-1:0]),
        .rdata     (buf_rdata[port]),
        .ecc_corr  (buf_corr[port]),
        .ecc_uncorr(buf_uncorr[port]),
        .ecc_addr  (buf_ecc_addr[port]),
        .inj_arm   (wbuf_inj_arm[port]),
        .inj_double(wbuf_inj_double),
        .inj_done  (buf_inj_done[port])
    );
  end

  // the first buffer takes the injection
  assign wbuf_inj_done = |buf_inj_done;

  // id pool and burst table
  logic [AXI_NUM_IDS-1:0] id_free_q;
  logic [AXI_NUM_IDS-1:0] id_pending_q;
  logic [AXI_NUM_IDS-1:0][PORT_W-1:0] tab_port_q;
  prs_tag_t [AXI_NUM_IDS-1:0] tab_tag_q;
  logic [AXI_NUM_IDS-1:0][BURST_ID_W-1:0] tab_burst_q;
  logic [AXI_NUM_IDS-1:0][ENTRY_W-1:0] tab_entry_q;
  logic [WR_PORTS-1:0][HELD_W-1:0] held_q;
  logic [HELD_W-1:0] free_count_q;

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
  logic aw_full;
  logic wq_full;
  logic [WR_PORTS-1:0] eligible;
  logic [WR_PORTS-1:0][1:0] port_prio;
  logic grant_valid;
  logic [WR_PORTS-1:0] grant;
  logic [PORT_W-1:0] grant_port;
  wr_queued_t granted;
  logic reserve_ok;

  // other ports leave at least cube_reserve minus port 0's ids free
  assign reserve_ok = (free_count_q + held_q[WR_PORT_CUBE]) > HELD_W'(cube_reserve);

  always_comb begin
    for (int port = 0; port < WR_PORTS; port++) begin
      logic below_limit;
      logic data_ready;
      logic capture_ok;
      below_limit = (wr_port_cfg[port].limit == '0) ? (held_q[port] < HELD_W'(AXI_NUM_IDS)) :
          (held_q[port] < HELD_W'(wr_port_cfg[port].limit));
      data_ready = unclaimed_q[port] > BUF_PTR_W'(queue_head[port].req.len);
      capture_ok = 1'b1;
      if (seq_axi_capture && port != WR_PORT_CUBE) begin
        capture_ok = reserve_ok;
      end
      if (seq_axi_capture && port == WR_PORT_DFFT &&
          held_q[port] >= HELD_W'(dfft_capture_limit)) begin
        capture_ok = 1'b0;
      end
      eligible[port] = !queue_empty[port] && data_ready && below_limit && capture_ok &&
          alloc_any && !aw_full && !wq_full;
      port_prio[port] = wr_port_cfg[port].prio;
    end
  end

  prs_axi_arb #(
      .PORTS(WR_PORTS)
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
  assign claim     = grant;
  assign granted   = queue_head[grant_port];
  assign grant_len = granted.req.len;

  // address channel queue
  aw_beat_t aw_in;
  aw_beat_t aw_head;
  logic aw_empty;

  assign aw_in.id   = alloc_id;
  assign aw_in.addr = granted.req.addr;
  assign aw_in.len  = granted.req.len;
  assign aw_in.qos  = wr_port_cfg[grant_port].qos;
  assign aw_in.tag  = granted.req.tag;

  prs_axi_fifo #(
      .DEPTH(2),
      .WIDTH($bits(aw_beat_t))
  ) u_aw (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .push     (grant_valid),
      .push_data(aw_in),
      .pop      (m_axi_awvalid && m_axi_awready),
      .head     (aw_head),
      .empty    (aw_empty),
      .full     (aw_full),
      .count    (aw_count)
  );

  assign m_axi_awvalid = !aw_empty;
  assign m_axi_awid    = aw_head.id;
  assign m_axi_awaddr  = aw_head.addr;
  assign m_axi_awlen   = 8'(aw_head.len);
  assign m_axi_awqos   = aw_head.qos;
  assign m_axi_awuser  = aw_head.tag;

  // write data order, one entry per granted burst. Data may leave ahead of its address, because
  // the master must not wait for AWREADY before asserting WVALID.
  w_burst_t wq_in;
  w_burst_t wq_head;
  logic wq_empty;
  logic wq_pop;

  assign wq_in.port      = grant_port;
  assign wq_in.id        = alloc_id;
  assign wq_in.len       = granted.req.len;
  assign wq_in.last_byte = granted.req.last_byte;
  assign wq_in.tag       = granted.req.tag;

  prs_axi_fifo #(
      .DEPTH(AXI_NUM_IDS),
      .WIDTH($bits(w_burst_t))
  ) u_wq (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .push     (grant_valid),
      .push_data(wq_in),
      .pop      (wq_pop),
      .head     (wq_head),
      .empty    (wq_empty),
      .full     (wq_full),
      .count    (wq_count)
  );

  // buffer reads, credited against the output queue so a read never finds it full
  logic [AXI_LEN_W-1:0] beat_q;
  logic [OUT_COUNT_W-1:0] out_count;
  logic read_go;
  logic read_valid_q;
  logic [PORT_W-1:0] read_port_q;
  logic [AXI_ID_W-1:0] read_id_q;
  logic read_last_q;
  logic [BYTE_W-1:0] read_last_byte_q;
  prs_tag_t read_tag_q;

  assign read_go = !wq_empty && (out_count + OUT_COUNT_W'(read_valid_q)) < OUT_COUNT_W'(OUT_DEPTH);
  assign wq_pop  = read_go && beat_q == wq_head.len;

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_read
    assign buf_read[port] = read_go && wq_head.port == PORT_W'(port);
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_q <= '0;
    end else if (read_go) begin
      beat_q <= wq_pop ? '0 : beat_q + AXI_LEN_W'(1);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_go;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_port_q      <= '0;
      read_id_q        <= '0;
      read_last_q      <= 1'b0;
      read_last_byte_q <= '0;
      read_tag_q       <= '0;
    end else if (read_go) begin
      read_port_q      <= wq_head.port;
      read_id_q        <= wq_head.id;
      read_last_q      <= wq_pop;
      read_last_byte_q <= wq_head.last_byte;
      read_tag_q       <= wq_head.tag;
    end
  end

  // write data channel queue
  w_beat_t out_in;
  w_beat_t out_head;
  logic out_empty;

  // strobes decoded ahead of the queue, so the port is driven from a register as the data is
  assign out_in.data = buf_rdata[read_port_q];
  assign out_in.strb = {AXI_STRB_W{1'b1}} >> (BYTE_W'(AXI_STRB_W - 1) - read_last_byte_q);
  assign out_in.last = read_last_q;

  prs_axi_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(w_beat_t))
  ) u_out (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .push     (read_valid_q),
      .push_data(out_in),
      .pop      (m_axi_wvalid && m_axi_wready),
      .head     (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign m_axi_wvalid = !out_empty;
  assign m_axi_wdata  = out_head.data;
  assign m_axi_wstrb  = out_head.strb;
  assign m_axi_wlast  = out_head.last;

  // ecc report of the buffer read, tagged with the burst's frame
  prs_ecc_evt_t ecc_evt_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ecc_evt_q <= '0;
    end else begin
      ecc_evt_q.corr         <= read_valid_q && buf_corr[read_port_q];
      ecc_evt_q.uncorr       <= read_valid_q && buf_uncorr[read_port_q];
      ecc_evt_q.ram          <= RAM_AXI_WBUF;
      ecc_evt_q.inst         <= ECC_INST_W'(read_port_q);
      ecc_evt_q.addr         <= 16'(buf_ecc_addr[read_port_q]);
      ecc_evt_q.tag_valid    <= read_valid_q;
      ecc_evt_q.tag          <= read_tag_q;
      ecc_evt_q.corr_count   <= ECC_COUNT_W'(read_valid_q && buf_corr[read_port_q]);
      ecc_evt_q.uncorr_count <= ECC_COUNT_W'(read_valid_q && buf_uncorr[read_port_q]);
    end
  end

  assign wbuf_ecc_evt = ecc_evt_q;

  // poison per id, set by an uncorrectable beat of the burst and returned with its response. The
  // beat itself still leaves, because a write cannot be taken back once its address is granted.
  logic [AXI_NUM_IDS-1:0] poison_q;
  logic beat_uncorr;

  assign beat_uncorr = read_valid_q && buf_uncorr[read_port_q];

  for (genvar id = 0; id < AXI_NUM_IDS; id++) begin : g_poison
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        poison_q[id] <= 1'b0;
      end else if (grant_valid && alloc_id == AXI_ID_W'(id)) begin
        poison_q[id] <= 1'b0;
      end else if (beat_uncorr && read_id_q == AXI_ID_W'(id)) begin
        poison_q[id] <= 1'b1;
      end
    end
  end

  // write response input stage
  logic bready_q;
  logic resp_valid_q;
  logic [AXI_ID_W-1:0] resp_id_q;
  logic resp_err_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = bready_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= m_axi_bvalid && bready_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      resp_id_q  <= '0;
      resp_err_q <= 1'b0;
    end else if (m_axi_bvalid && bready_q) begin
      resp_id_q  <= m_axi_bid;
      resp_err_q <= m_axi_bresp[1];
    end
  end

  // lookup by id
  logic resp_take;
  logic [PORT_W-1:0] resp_port;
  logic resp_retire;
  logic resp_hold;

  assign resp_take    = resp_valid_q && !id_free_q[resp_id_q] && !id_pending_q[resp_id_q];
  assign resp_port    = tab_port_q[resp_id_q];
  assign resp_retire  = resp_take && !resp_err_q;
  assign resp_hold    = resp_take && resp_err_q;
  assign wr_rel_valid = resp_retire;
  assign wr_rel_entry = tab_entry_q[resp_id_q];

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

  assign wr_err_valid = err_any;
  assign wr_err_tag   = tab_tag_q[err_id];
  assign wr_err_entry = tab_entry_q[err_id];

  // table update
  for (genvar id = 0; id < AXI_NUM_IDS; id++) begin : g_id
    logic alloc_this;
    logic resp_this;
    logic err_this;

    assign alloc_this = grant_valid && alloc_id == AXI_ID_W'(id);
    assign resp_this  = resp_take && resp_id_q == AXI_ID_W'(id);
    assign err_this   = wr_err_grant && err_id == AXI_ID_W'(id);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        id_free_q[id]    <= 1'b1;
        id_pending_q[id] <= 1'b0;
      end else if (alloc_this || resp_this || err_this) begin
        id_free_q[id]    <= !alloc_this && ((resp_this && resp_retire) || err_this);
        id_pending_q[id] <= !alloc_this && resp_this && resp_hold;
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        tab_port_q[id]  <= '0;
        tab_tag_q[id]   <= '0;
        tab_burst_q[id] <= '0;
        tab_entry_q[id] <= '0;
      end else if (alloc_this) begin
        tab_port_q[id]  <= grant_port;
        tab_tag_q[id]   <= granted.req.tag;
        tab_burst_q[id] <= granted.req.burst;
        tab_entry_q[id] <= granted.entry;
      end
    end
  end

  // ids held per port and free in all
  for (genvar port = 0; port < WR_PORTS; port++) begin : g_held
    logic take;
    logic give_resp;
    logic give_err;

    assign take      = grant[port];
    assign give_resp = resp_retire && resp_port == PORT_W'(port);
    assign give_err  = wr_err_grant && tab_port_q[err_id] == PORT_W'(port);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        held_q[port] <= '0;
      end else if (take || give_resp || give_err) begin
        held_q[port] <= held_q[port] + HELD_W'(take) - HELD_W'(give_resp) - HELD_W'(give_err);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      free_count_q <= HELD_W'(AXI_NUM_IDS);
    end else if (grant_valid || resp_retire || wr_err_grant) begin
      free_count_q <= free_count_q - HELD_W'(grant_valid) + HELD_W'(resp_retire) +
          HELD_W'(wr_err_grant);
    end
  end

  // responses
  logic [WR_PORTS-1:0] wrsp_valid_q;
  prs_wr_rsp_t wrsp_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wrsp_valid_q <= '0;
    end else begin
      for (int port = 0; port < WR_PORTS; port++) begin
        wrsp_valid_q[port] <= resp_take && resp_port == PORT_W'(port);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wrsp_q <= '0;
    end else if (resp_take) begin
      wrsp_q.tag    <= tab_tag_q[resp_id_q];
      wrsp_q.err    <= resp_err_q;
      wrsp_q.poison <= poison_q[resp_id_q];
      wrsp_q.burst  <= tab_burst_q[resp_id_q];
    end
  end

  assign axi_req_wrsp_valid = wrsp_valid_q;
  for (genvar port = 0; port < WR_PORTS; port++) begin : g_wrsp
    assign axi_req_wrsp[port] = wrsp_q;
  end

endmodule
