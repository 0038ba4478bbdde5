module prs_axi
  import prs_pkg::*;
#(
    parameter  int WBUF_DEPTH = 128,
    localparam int USER_W     = SLOT_W + FRAME_W
) (
    input  logic                                 core_clk,
    input  logic                                 core_rst_n,
    // read requesters
    input  logic          [        RD_PORTS-1:0] req_axi_rd_valid,
    output logic          [        RD_PORTS-1:0] axi_req_rd_ready,
    input  prs_rd_req_t   [        RD_PORTS-1:0] req_axi_rd,
    output logic          [        RD_PORTS-1:0] axi_req_rdat_valid,
    output prs_rd_dat_t   [        RD_PORTS-1:0] axi_req_rdat,
    // write requesters
    input  logic          [        WR_PORTS-1:0] req_axi_wr_valid,
    output logic          [        WR_PORTS-1:0] axi_req_wr_ready,
    input  prs_wr_req_t   [        WR_PORTS-1:0] req_axi_wr,
    input  logic          [        WR_PORTS-1:0] req_axi_wdat_valid,
    output logic          [        WR_PORTS-1:0] axi_req_wdat_ready,
    input  prs_wr_dat_t   [        WR_PORTS-1:0] req_axi_wdat,
    output logic          [        WR_PORTS-1:0] axi_req_wrsp_valid,
    output prs_wr_rsp_t   [        WR_PORTS-1:0] axi_req_wrsp,
    // settings and frame accounting
    // only the arbitration fields of the shared settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  prs_regs_cfg_t                        regs_axi_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 seq_axi_capture,
    output prs_inflight_t [INFLIGHT_ENTRIES-1:0] axi_seq_inflight,
    output logic                                 axi_seq_err_valid,
    output prs_tag_t                             axi_seq_err_tag,
    output prs_err_evt_t                         axi_regs_err,
    // axi4 master
    output logic                                 m_axi_awvalid,
    input  logic                                 m_axi_awready,
    output logic          [        AXI_ID_W-1:0] m_axi_awid,
    output logic          [      AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic          [                 7:0] m_axi_awlen,
    output logic          [                 2:0] m_axi_awsize,
    output logic          [                 1:0] m_axi_awburst,
    output logic          [                 3:0] m_axi_awcache,
    output logic          [                 2:0] m_axi_awprot,
    output logic          [                 3:0] m_axi_awqos,
    output logic          [          USER_W-1:0] m_axi_awuser,
    output logic                                 m_axi_wvalid,
    input  logic                                 m_axi_wready,
    output logic          [      AXI_DATA_W-1:0] m_axi_wdata,
    output logic          [      AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                 m_axi_wlast,
    input  logic                                 m_axi_bvalid,
    output logic                                 m_axi_bready,
    input  logic          [        AXI_ID_W-1:0] m_axi_bid,
    input  logic          [                 1:0] m_axi_bresp,
    output logic                                 m_axi_arvalid,
    input  logic                                 m_axi_arready,
    output logic          [        AXI_ID_W-1:0] m_axi_arid,
    output logic          [      AXI_ADDR_W-1:0] m_axi_araddr,
    output logic          [                 7:0] m_axi_arlen,
    output logic          [                 2:0] m_axi_arsize,
    output logic          [                 1:0] m_axi_arburst,
    output logic          [                 3:0] m_axi_arcache,
    output logic          [                 2:0] m_axi_arprot,
    output logic          [                 3:0] m_axi_arqos,
    output logic          [          USER_W-1:0] m_axi_aruser,
    input  logic                                 m_axi_rvalid,
    output logic                                 m_axi_rready,
    input  logic          [        AXI_ID_W-1:0] m_axi_rid,
    input  logic          [      AXI_DATA_W-1:0] m_axi_rdata,
    input  logic          [                 1:0] m_axi_rresp,
    input  logic                                 m_axi_rlast,
    // ecc
    input  prs_ecc_inj_t                         regs_axi_ecc_inj,
    output logic                                 axi_regs_ecc_inj_done,
    output prs_ecc_evt_t                         axi_regs_ecc_evt
);

  localparam int ENTRY_W = $clog2(INFLIGHT_ENTRIES);
  localparam int SOURCES = WR_PORTS + RD_PORTS;
  localparam int RELEASES = 3;

  // fixed burst attributes
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  // arbitration settings and the capture flag are registered at the port, because each one
  // feeds a limit compare and the arbiter in the cycle that grants a request. The capture flag
  // may lag by a cycle, since the first capture write comes through the whole capture pipeline.
  prs_axi_port_cfg_t [RD_PORTS-1:0] rd_port_cfg_q;
  prs_axi_port_cfg_t [WR_PORTS-1:0] wr_port_cfg_q;
  logic              [         4:0] cube_reserve_q;
  logic              [         4:0] capture_limit_q;
  logic                             capture_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_port_cfg_q   <= '0;
      wr_port_cfg_q   <= '0;
      cube_reserve_q  <= '0;
      capture_limit_q <= '0;
      capture_q       <= 1'b0;
    end else begin
      rd_port_cfg_q   <= regs_axi_cfg.rd_port;
      wr_port_cfg_q   <= regs_axi_cfg.wr_port;
      cube_reserve_q  <= regs_axi_cfg.cube_reserve;
      capture_limit_q <= regs_axi_cfg.dfft_capture_limit;
      capture_q       <= seq_axi_capture;
    end
  end

  // in-flight table, write requesters ahead of readers
  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0][FRAME_W-1:0] source_frame;
  logic [SOURCES-1:0] source_hit;
  logic [SOURCES-1:0][ENTRY_W-1:0] source_entry;
  logic [SOURCES-1:0] source_accept;
  logic [RELEASES-1:0] rel_valid;
  logic [RELEASES-1:0][ENTRY_W-1:0] rel_entry;

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_wr_source
    assign source_valid[port]  = req_axi_wr_valid[port];
    assign source_frame[port]  = req_axi_wr[port].tag.frame;
    assign source_accept[port] = req_axi_wr_valid[port] && axi_req_wr_ready[port];
  end

  for (genvar port = 0; port < RD_PORTS; port++) begin : g_rd_source
    assign source_valid[WR_PORTS+port]  = req_axi_rd_valid[port];
    assign source_frame[WR_PORTS+port]  = req_axi_rd[port].tag.frame;
    assign source_accept[WR_PORTS+port] = req_axi_rd_valid[port] && axi_req_rd_ready[port];
  end

  prs_axi_inflight #(
      .SOURCES (SOURCES),
      .RELEASES(RELEASES)
  ) u_inflight (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .req_valid       (source_valid),
      .req_frame       (source_frame),
      .req_hit         (source_hit),
      .req_entry       (source_entry),
      .req_accept      (source_accept),
      .rel_valid       (rel_valid),
      .rel_entry       (rel_entry),
      .axi_seq_inflight(axi_seq_inflight)
  );

  // read side
  logic rd_err_valid;
  prs_tag_t rd_err_tag;
  logic [ENTRY_W-1:0] rd_err_entry;
  logic rd_err_grant;

  prs_axi_rd u_rd (
      .core_clk          (core_clk),
      .core_rst_n        (core_rst_n),
      .req_axi_rd_valid  (req_axi_rd_valid),
      .axi_req_rd_ready  (axi_req_rd_ready),
      .req_axi_rd        (req_axi_rd),
      .axi_req_rdat_valid(axi_req_rdat_valid),
      .axi_req_rdat      (axi_req_rdat),
      .rd_port_cfg       (rd_port_cfg_q),
      .rd_hit            (source_hit[SOURCES-1:WR_PORTS]),
      .rd_entry          (source_entry[SOURCES-1:WR_PORTS]),
      .rd_rel_valid      (rel_valid[0]),
      .rd_rel_entry      (rel_entry[0]),
      .rd_err_valid      (rd_err_valid),
      .rd_err_tag        (rd_err_tag),
      .rd_err_entry      (rd_err_entry),
      .rd_err_grant      (rd_err_grant),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_aruser      (m_axi_aruser),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast)
  );

  // write side
  logic wr_err_valid;
  prs_tag_t wr_err_tag;
  logic [ENTRY_W-1:0] wr_err_entry;
  logic wr_err_grant;
  logic [WR_PORTS-1:0] wbuf_inj_arm;

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_wbuf_inj
    assign wbuf_inj_arm[port] = regs_axi_ecc_inj.arm && regs_axi_ecc_inj.ram == RAM_AXI_WBUF &&
        regs_axi_ecc_inj.inst == ECC_INST_W'(port);
  end

  prs_axi_wr #(
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_wr (
      .core_clk          (core_clk),
      .core_rst_n        (core_rst_n),
      .req_axi_wr_valid  (req_axi_wr_valid),
      .axi_req_wr_ready  (axi_req_wr_ready),
      .req_axi_wr        (req_axi_wr),
      .req_axi_wdat_valid(req_axi_wdat_valid),
      .axi_req_wdat_ready(axi_req_wdat_ready),
      .req_axi_wdat      (req_axi_wdat),
      .axi_req_wrsp_valid(axi_req_wrsp_valid),
      .axi_req_wrsp      (axi_req_wrsp),
      .wr_port_cfg       (wr_port_cfg_q),
      .cube_reserve      (cube_reserve_q),
      .dfft_capture_limit(capture_limit_q),
      .seq_axi_capture   (capture_q),
      .wr_hit            (source_hit[WR_PORTS-1:0]),
      .wr_entry          (source_entry[WR_PORTS-1:0]),
      .wr_rel_valid      (rel_valid[1]),
      .wr_rel_entry      (rel_entry[1]),
      .wr_err_valid      (wr_err_valid),
      .wr_err_tag        (wr_err_tag),
      .wr_err_entry      (wr_err_entry),
      .wr_err_grant      (wr_err_grant),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awuser      (m_axi_awuser),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .wbuf_inj_arm      (wbuf_inj_arm),
      .wbuf_inj_double   (regs_axi_ecc_inj.double_bit),
      .wbuf_inj_done     (axi_regs_ecc_inj_done),
      .wbuf_ecc_evt      (axi_regs_ecc_evt)
  );

  // error reports
  prs_axi_err u_err (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .rd_err_valid     (rd_err_valid),
      .rd_err_tag       (rd_err_tag),
      .rd_err_entry     (rd_err_entry),
      .rd_err_grant     (rd_err_grant),
      .wr_err_valid     (wr_err_valid),
      .wr_err_tag       (wr_err_tag),
      .wr_err_entry     (wr_err_entry),
      .wr_err_grant     (wr_err_grant),
      .err_rel_valid    (rel_valid[2]),
      .err_rel_entry    (rel_entry[2]),
      .axi_seq_err_valid(axi_seq_err_valid),
      .axi_seq_err_tag  (axi_seq_err_tag),
      .axi_regs_err     (axi_regs_err)
  );

endmodule
