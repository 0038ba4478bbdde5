module prs_rfft_tb
  import prs_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 15:0] prof_range_log2,
    input  logic         cfg_valid,
    input  logic [  1:0] cfg_slot,
    input  logic [  8:0] cfg_addr,
    input  logic [ 31:0] cfg_data,
    input  logic         in_valid,
    input  logic [  1:0] in_kind,
    input  logic [  1:0] in_slot,
    input  logic [ 15:0] in_frame,
    input  logic [  1:0] in_status,
    input  logic         in_first,
    input  logic         in_last,
    input  logic [  1:0] in_chan,
    input  logic [127:0] in_smp,
    output logic         out_valid,
    output logic [  1:0] out_kind,
    output logic [  1:0] out_slot,
    output logic [ 15:0] out_frame,
    output logic [  1:0] out_status,
    output logic         out_first,
    output logic         out_last,
    output logic [  3:0] out_exponent,
    output logic [  1:0] out_chan,
    output logic [127:0] out_smp,
    input  logic         inj_arm,
    input  logic [  5:0] inj_inst,
    output logic         inj_done,
    output logic         ecc_corr,
    output logic         ecc_uncorr,
    output logic [  4:0] ecc_ram,
    output logic [  5:0] ecc_inst,
    output logic         ecc_tag_valid,
    output logic [ 15:0] ecc_frame,
    output logic [  6:0] ecc_uncorr_count
);

  prs_cap_t                     data;
  prs_prof_t    [NUM_SLOTS-1:0] prof;
  prs_cfg_wr_t                  cfg;
  prs_rng_t                     result;
  prs_ecc_evt_t                 ecc;
  prs_ecc_inj_t                 inj;

  always_comb begin
    data             = '0;
    data.kind        = prs_kind_e'(in_kind);
    data.tag.slot    = in_slot;
    data.tag.frame   = in_frame;
    data.status      = prs_fstat_e'(in_status);
    data.reason      = in_status == 2'd1 ? RSN_FRAME_START : RSN_NONE;
    data.half        = in_frame[0];
    data.chirp_first = in_first;
    data.chirp_last  = in_last;
    data.chan        = in_chan;
    data.smp         = in_smp;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      prof[slot]            = '0;
      prof[slot].range_log2 = prof_range_log2[slot*4+:4];
    end
    cfg            = '0;
    cfg.table_id   = TBL_RWIN;
    cfg.slot       = cfg_slot;
    cfg.addr       = cfg_addr;
    cfg.data       = cfg_data;
    inj            = '0;
    inj.arm        = inj_arm;
    inj.double_bit = 1'b1;
    inj.ram        = RAM_RFFT_DLY;
    inj.inst       = inj_inst;
  end

  prs_rfft u_dut (
      .core_clk              (clk),
      .core_rst_n            (rst_n),
      .dfe_rfft_valid        (in_valid),
      .dfe_rfft_data         (data),
      .seq_rfft_prof         (prof),
      .seq_rfft_cfg_valid    (cfg_valid),
      .seq_rfft_cfg          (cfg),
      .rfft_cube_valid       (out_valid),
      .rfft_cube_data        (result),
      .regs_rfft_ecc_inj     (inj),
      .rfft_regs_ecc_inj_done(inj_done),
      .rfft_regs_ecc_evt     (ecc)
  );

  assign out_kind         = result.kind;
  assign out_slot         = result.tag.slot;
  assign out_frame        = result.tag.frame;
  assign out_status       = result.status;
  assign out_first        = result.chirp_first;
  assign out_last         = result.chirp_last;
  assign out_exponent     = result.exponent;
  assign out_chan         = result.chan;
  assign out_smp          = result.smp;
  assign ecc_corr         = ecc.corr;
  assign ecc_uncorr       = ecc.uncorr;
  assign ecc_ram          = ecc.ram;
  assign ecc_inst         = ecc.inst;
  assign ecc_tag_valid    = ecc.tag_valid;
  assign ecc_frame        = ecc.tag.frame;
  assign ecc_uncorr_count = ecc.uncorr_count;

  logic unused_result;
  assign unused_result = ^{result.reason, result.half, ecc.addr, ecc.tag.slot, ecc.corr_count};

endmodule
