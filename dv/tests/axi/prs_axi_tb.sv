module prs_axi_tb
  import prs_pkg::*;
(
    input  logic                        core_clk,
    input  logic                        core_rst_n,
    // read requesters
    input  logic [        RD_PORTS-1:0] rd_valid,
    output logic [        RD_PORTS-1:0] rd_ready,
    input  logic [      AXI_ADDR_W-1:0] rd_addr           [        RD_PORTS],
    input  logic [       AXI_LEN_W-1:0] rd_len            [        RD_PORTS],
    input  logic [          SLOT_W-1:0] rd_slot           [        RD_PORTS],
    input  logic [         FRAME_W-1:0] rd_frame          [        RD_PORTS],
    input  logic [    BUF_OFFSET_W-1:0] rd_offset         [        RD_PORTS],
    output logic [        RD_PORTS-1:0] rdat_valid,
    output logic [      AXI_DATA_W-1:0] rdat_data         [        RD_PORTS],
    output logic [    BUF_OFFSET_W-1:0] rdat_offset       [        RD_PORTS],
    output logic [          SLOT_W-1:0] rdat_slot         [        RD_PORTS],
    output logic [         FRAME_W-1:0] rdat_frame        [        RD_PORTS],
    output logic [        RD_PORTS-1:0] rdat_last,
    output logic [        RD_PORTS-1:0] rdat_err,
    // write requesters
    input  logic [        WR_PORTS-1:0] wr_valid,
    output logic [        WR_PORTS-1:0] wr_ready,
    input  logic [      AXI_ADDR_W-1:0] wr_addr           [        WR_PORTS],
    input  logic [       AXI_LEN_W-1:0] wr_len            [        WR_PORTS],
    input  logic [          SLOT_W-1:0] wr_slot           [        WR_PORTS],
    input  logic [         FRAME_W-1:0] wr_frame          [        WR_PORTS],
    input  logic [      BURST_ID_W-1:0] wr_burst          [        WR_PORTS],
    input  logic [                 4:0] wr_last_byte      [        WR_PORTS],
    input  logic [        WR_PORTS-1:0] wdat_valid,
    output logic [        WR_PORTS-1:0] wdat_ready,
    input  logic [      AXI_DATA_W-1:0] wdat_data         [        WR_PORTS],
    input  logic [        WR_PORTS-1:0] wdat_last,
    output logic [        WR_PORTS-1:0] wrsp_valid,
    output logic [          SLOT_W-1:0] wrsp_slot         [        WR_PORTS],
    output logic [         FRAME_W-1:0] wrsp_frame        [        WR_PORTS],
    output logic [        WR_PORTS-1:0] wrsp_err,
    output logic [        WR_PORTS-1:0] wrsp_poison,
    output logic [      BURST_ID_W-1:0] wrsp_burst        [        WR_PORTS],
    // settings
    input  logic [                 1:0] rd_prio           [        RD_PORTS],
    input  logic [                 4:0] rd_limit          [        RD_PORTS],
    input  logic [                 3:0] rd_qos            [        RD_PORTS],
    input  logic [                 1:0] wr_prio           [        WR_PORTS],
    input  logic [                 4:0] wr_limit          [        WR_PORTS],
    input  logic [                 3:0] wr_qos            [        WR_PORTS],
    input  logic [                 4:0] cube_reserve,
    input  logic [                 4:0] dfft_capture_limit,
    input  logic                        capture,
    // frame accounting and errors
    output logic [INFLIGHT_ENTRIES-1:0] inflight_valid,
    output logic [         FRAME_W-1:0] inflight_frame    [INFLIGHT_ENTRIES],
    output logic [                 5:0] inflight_count    [INFLIGHT_ENTRIES],
    output logic                        seq_err_valid,
    output logic [          SLOT_W-1:0] seq_err_slot,
    output logic [         FRAME_W-1:0] seq_err_frame,
    output logic                        regs_err_valid,
    output logic [                 1:0] regs_err_sev,
    output logic [                 4:0] regs_err_reason,
    output logic [         FRAME_W-1:0] regs_err_frame,
    // ecc
    input  logic                        inj_arm,
    input  logic                        inj_double,
    input  logic [                 4:0] inj_ram,
    input  logic [        ECC_INST_W-1:0] inj_inst,
    output logic                        inj_done,
    output logic                        ecc_corr,
    output logic                        ecc_uncorr,
    output logic [                 4:0] ecc_ram,
    output logic [                15:0] ecc_addr,
    output logic [        ECC_INST_W-1:0] ecc_inst,
    output logic                        ecc_tag_valid,
    output logic [          SLOT_W-1:0] ecc_slot,
    output logic [         FRAME_W-1:0] ecc_frame,
    // axi4 master
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic [        AXI_ID_W-1:0] m_axi_awid,
    output logic [      AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [                 7:0] m_axi_awlen,
    output logic [                 2:0] m_axi_awsize,
    output logic [                 1:0] m_axi_awburst,
    output logic [                 3:0] m_axi_awcache,
    output logic [                 2:0] m_axi_awprot,
    output logic [                 3:0] m_axi_awqos,
    output logic [  SLOT_W+FRAME_W-1:0] m_axi_awuser,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    output logic [      AXI_DATA_W-1:0] m_axi_wdata,
    output logic [      AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    input  logic [        AXI_ID_W-1:0] m_axi_bid,
    input  logic [                 1:0] m_axi_bresp,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    output logic [        AXI_ID_W-1:0] m_axi_arid,
    output logic [      AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [                 7:0] m_axi_arlen,
    output logic [                 2:0] m_axi_arsize,
    output logic [                 1:0] m_axi_arburst,
    output logic [                 3:0] m_axi_arcache,
    output logic [                 2:0] m_axi_arprot,
    output logic [                 3:0] m_axi_arqos,
    output logic [  SLOT_W+FRAME_W-1:0] m_axi_aruser,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,
    input  logic [        AXI_ID_W-1:0] m_axi_rid,
    input  logic [      AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                 1:0] m_axi_rresp,
    input  logic                        m_axi_rlast
);

  prs_rd_req_t   [        RD_PORTS-1:0] req_axi_rd;
  prs_rd_dat_t   [        RD_PORTS-1:0] axi_req_rdat;
  prs_wr_req_t   [        WR_PORTS-1:0] req_axi_wr;
  prs_wr_dat_t   [        WR_PORTS-1:0] req_axi_wdat;
  prs_wr_rsp_t   [        WR_PORTS-1:0] axi_req_wrsp;
  prs_regs_cfg_t                        regs_axi_cfg;
  prs_inflight_t [INFLIGHT_ENTRIES-1:0] axi_seq_inflight;
  prs_tag_t                             axi_seq_err_tag;
  prs_err_evt_t                         axi_regs_err;
  prs_ecc_inj_t                         regs_axi_ecc_inj;
  prs_ecc_evt_t                         axi_regs_ecc_evt;

  always_comb begin
    regs_axi_cfg = '0;
    for (int port = 0; port < RD_PORTS; port++) begin
      req_axi_rd[port].addr            = rd_addr[port];
      req_axi_rd[port].len             = rd_len[port];
      req_axi_rd[port].tag.slot        = rd_slot[port];
      req_axi_rd[port].tag.frame       = rd_frame[port];
      req_axi_rd[port].offset          = rd_offset[port];
      rdat_data[port]                  = axi_req_rdat[port].data;
      rdat_offset[port]                = axi_req_rdat[port].offset;
      rdat_slot[port]                  = axi_req_rdat[port].tag.slot;
      rdat_frame[port]                 = axi_req_rdat[port].tag.frame;
      rdat_last[port]                  = axi_req_rdat[port].last;
      rdat_err[port]                   = axi_req_rdat[port].err;
      regs_axi_cfg.rd_port[port].prio  = rd_prio[port];
      regs_axi_cfg.rd_port[port].limit = rd_limit[port];
      regs_axi_cfg.rd_port[port].qos   = rd_qos[port];
    end
    for (int port = 0; port < WR_PORTS; port++) begin
      req_axi_wr[port].addr            = wr_addr[port];
      req_axi_wr[port].len             = wr_len[port];
      req_axi_wr[port].tag.slot        = wr_slot[port];
      req_axi_wr[port].tag.frame       = wr_frame[port];
      req_axi_wr[port].burst           = wr_burst[port];
      req_axi_wr[port].last_byte       = wr_last_byte[port];
      req_axi_wdat[port].data          = wdat_data[port];
      req_axi_wdat[port].last          = wdat_last[port];
      wrsp_slot[port]                  = axi_req_wrsp[port].tag.slot;
      wrsp_frame[port]                 = axi_req_wrsp[port].tag.frame;
      wrsp_err[port]                   = axi_req_wrsp[port].err;
      wrsp_poison[port]                = axi_req_wrsp[port].poison;
      wrsp_burst[port]                 = axi_req_wrsp[port].burst;
      regs_axi_cfg.wr_port[port].prio  = wr_prio[port];
      regs_axi_cfg.wr_port[port].limit = wr_limit[port];
      regs_axi_cfg.wr_port[port].qos   = wr_qos[port];
    end
    regs_axi_cfg.cube_reserve       = cube_reserve;
    regs_axi_cfg.dfft_capture_limit = dfft_capture_limit;
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      inflight_valid[entry] = axi_seq_inflight[entry].valid;
      inflight_frame[entry] = axi_seq_inflight[entry].frame;
      inflight_count[entry] = axi_seq_inflight[entry].count;
    end
    regs_axi_ecc_inj.arm        = inj_arm;
    regs_axi_ecc_inj.double_bit = inj_double;
    regs_axi_ecc_inj.ram        = prs_ram_id_e'(inj_ram);
    regs_axi_ecc_inj.inst       = inj_inst;
  end

  assign seq_err_slot    = axi_seq_err_tag.slot;
  assign seq_err_frame   = axi_seq_err_tag.frame;
  assign regs_err_valid  = axi_regs_err.valid;
  assign regs_err_sev    = axi_regs_err.sev;
  assign regs_err_reason = axi_regs_err.reason;
  assign regs_err_frame  = axi_regs_err.frame;
  assign ecc_corr        = axi_regs_ecc_evt.corr;
  assign ecc_uncorr      = axi_regs_ecc_evt.uncorr;
  assign ecc_ram         = axi_regs_ecc_evt.ram;
  assign ecc_addr        = axi_regs_ecc_evt.addr;
  assign ecc_inst        = axi_regs_ecc_evt.inst;
  assign ecc_tag_valid   = axi_regs_ecc_evt.tag_valid;
  assign ecc_slot        = axi_regs_ecc_evt.tag.slot;
  assign ecc_frame       = axi_regs_ecc_evt.tag.frame;

  prs_axi u_axi (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .req_axi_rd_valid     (rd_valid),
      .axi_req_rd_ready     (rd_ready),
      .req_axi_rd           (req_axi_rd),
      .axi_req_rdat_valid   (rdat_valid),
      .axi_req_rdat         (axi_req_rdat),
      .req_axi_wr_valid     (wr_valid),
      .axi_req_wr_ready     (wr_ready),
      .req_axi_wr           (req_axi_wr),
      .req_axi_wdat_valid   (wdat_valid),
      .axi_req_wdat_ready   (wdat_ready),
      .req_axi_wdat         (req_axi_wdat),
      .axi_req_wrsp_valid   (wrsp_valid),
      .axi_req_wrsp         (axi_req_wrsp),
      .regs_axi_cfg         (regs_axi_cfg),
      .seq_axi_capture      (capture),
      .axi_seq_inflight     (axi_seq_inflight),
      .axi_seq_err_valid    (seq_err_valid),
      .axi_seq_err_tag      (axi_seq_err_tag),
      .axi_regs_err         (axi_regs_err),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awqos          (m_axi_awqos),
      .m_axi_awuser         (m_axi_awuser),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arqos          (m_axi_arqos),
      .m_axi_aruser         (m_axi_aruser),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .regs_axi_ecc_inj     (regs_axi_ecc_inj),
      .axi_regs_ecc_inj_done(inj_done),
      .axi_regs_ecc_evt     (axi_regs_ecc_evt)
  );

endmodule
