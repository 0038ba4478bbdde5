module prs_seq_shadow
  import prs_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // commit engine, reads only
    input  logic                    eng_req,
    input  logic [      SLOT_W-1:0] eng_slot,
    input  logic [IMAGE_ADDR_W-1:0] eng_addr,
    output logic                    eng_grant,
    output logic                    eng_rvalid,
    output logic [            31:0] eng_rdata,
    output logic                    eng_runcorr,

    // table repair, reads only
    input  logic                    rep_req,
    input  logic [      SLOT_W-1:0] rep_slot,
    input  logic [IMAGE_ADDR_W-1:0] rep_addr,
    output logic                    rep_rvalid,
    output logic [            31:0] rep_rdata,
    output logic                    rep_runcorr,

    // apb window
    input  logic            [NUM_SLOTS-1:0] slot_idle,
    input  logic                            regs_seq_shadow_valid,
    input  prs_shadow_req_t                 regs_seq_shadow,
    output logic                            seq_regs_shadow_ready,
    output prs_shadow_rsp_t                 seq_regs_shadow_rsp,

    // ecc, merged with the steering buffer by prs_seq
    input  prs_ecc_inj_t                  regs_seq_ecc_inj,
    output logic                          inj_done,
    output logic          [NUM_SLOTS-1:0] ecc_corr,
    output logic          [NUM_SLOTS-1:0] ecc_uncorr,
    output prs_ecc_info_t [NUM_SLOTS-1:0] ecc_info
);

  logic            [NUM_SLOTS-1:0]                   ram_req;
  logic            [NUM_SLOTS-1:0]                   ram_we;
  logic            [NUM_SLOTS-1:0][IMAGE_ADDR_W-1:0] ram_addr;
  logic            [NUM_SLOTS-1:0][            31:0] ram_rdata;
  logic            [NUM_SLOTS-1:0]                   ram_corr;
  logic            [NUM_SLOTS-1:0]                   ram_uncorr;
  logic            [NUM_SLOTS-1:0][IMAGE_ADDR_W-1:0] ram_ecc_addr;
  logic            [NUM_SLOTS-1:0]                   ram_inj_done;

  logic                                              apb_want;
  logic                                              apb_grant;
  logic                                              apb_reject;
  logic                                              apb_rd_pend_q;
  logic                                              apb_ready_q;
  prs_shadow_rsp_t                                   apb_rsp_q;
  logic                                              inj_arm;
  logic                                              inj_taken_q;
  logic                                              eng_rvalid_q;
  logic            [   SLOT_W-1:0]                   eng_slot_q;
  logic                                              rep_rvalid_q;
  logic            [   SLOT_W-1:0]                   rep_slot_q;

  // port arbitration: repair, then engine, then apb
  assign eng_grant = eng_req & ~rep_req;
  assign apb_want = regs_seq_shadow_valid & ~apb_ready_q & ~apb_rd_pend_q;
  assign apb_reject = apb_want & regs_seq_shadow.write & ~slot_idle[regs_seq_shadow.slot];
  assign apb_grant  = apb_want & ~apb_reject
                    & ~(eng_grant & (eng_slot == regs_seq_shadow.slot))
                    & ~(rep_req & (rep_slot == regs_seq_shadow.slot));

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      ram_req[slot]  = 1'b0;
      ram_we[slot]   = 1'b0;
      ram_addr[slot] = regs_seq_shadow.word;
      if (rep_req && rep_slot == SLOT_W'(slot)) begin
        ram_req[slot]  = 1'b1;
        ram_addr[slot] = rep_addr;
      end else if (eng_grant && eng_slot == SLOT_W'(slot)) begin
        ram_req[slot]  = 1'b1;
        ram_addr[slot] = eng_addr;
      end else if (apb_grant && regs_seq_shadow.slot == SLOT_W'(slot)) begin
        ram_req[slot] = 1'b1;
        ram_we[slot]  = regs_seq_shadow.write;
      end
    end
  end

  // the first write to the chosen slot after arming takes the flip
  assign inj_arm = regs_seq_ecc_inj.arm & (regs_seq_ecc_inj.ram == RAM_SHADOW) & ~inj_taken_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      inj_taken_q <= 1'b0;
    end else if (!regs_seq_ecc_inj.arm || |ram_inj_done) begin
      inj_taken_q <= regs_seq_ecc_inj.arm;
    end
  end

  assign inj_done = |ram_inj_done;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    prs_ram_1p #(
        .DEPTH (IMAGE_WORDS),
        .DATA_W(32)
    ) u_ram (
        .clk       (core_clk),
        .rst_n     (core_rst_n),
        .req       (ram_req[slot]),
        .we        (ram_we[slot]),
        .addr      (ram_addr[slot]),
        .wdata     (regs_seq_shadow.wdata),
        .rdata     (ram_rdata[slot]),
        .ecc_corr  (ram_corr[slot]),
        .ecc_uncorr(ram_uncorr[slot]),
        .ecc_addr  (ram_ecc_addr[slot]),
        .inj_arm   (inj_arm && regs_seq_ecc_inj.inst == ECC_INST_W'(slot)),
        .inj_double(regs_seq_ecc_inj.double_bit),
        .inj_done  (ram_inj_done[slot])
    );
  end

  // read returns
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      eng_rvalid_q <= 1'b0;
      rep_rvalid_q <= 1'b0;
    end else begin
      eng_rvalid_q <= eng_grant;
      rep_rvalid_q <= rep_req;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      eng_slot_q <= '0;
    end else if (eng_grant) begin
      eng_slot_q <= eng_slot;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rep_slot_q <= '0;
    end else if (rep_req) begin
      rep_slot_q <= rep_slot;
    end
  end

  assign eng_rvalid  = eng_rvalid_q;
  assign eng_rdata   = ram_rdata[eng_slot_q];
  assign eng_runcorr = eng_rvalid_q & ram_uncorr[eng_slot_q];
  assign rep_rvalid  = rep_rvalid_q;
  assign rep_rdata   = ram_rdata[rep_slot_q];
  assign rep_runcorr = rep_rvalid_q & ram_uncorr[rep_slot_q];

  // apb answer
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      apb_rd_pend_q <= 1'b0;
    end else begin
      apb_rd_pend_q <= apb_grant & ~regs_seq_shadow.write;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= apb_reject | (apb_grant & regs_seq_shadow.write) | apb_rd_pend_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      apb_rsp_q <= '0;
    end else if (apb_reject || apb_grant || apb_rd_pend_q) begin
      apb_rsp_q.err   <= apb_reject;
      apb_rsp_q.rdata <= apb_rd_pend_q ? ram_rdata[regs_seq_shadow.slot] : '0;
    end
  end

  assign seq_regs_shadow_ready = apb_ready_q;
  assign seq_regs_shadow_rsp   = apb_rsp_q;

  // ecc of every slot ram
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_info
    assign ecc_info[slot] = '{
            ram: RAM_SHADOW,
            inst: ECC_INST_W'(slot),
            addr: 16'(ram_ecc_addr[slot]),
            tag_valid: 1'b0,
            tag: '0
        };
  end

  assign ecc_corr   = ram_corr;
  assign ecc_uncorr = ram_uncorr;

endmodule
