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
    output logic         ecc_event
);

  prs_cap_t                     data;
  prs_prof_t    [NUM_SLOTS-1:0] prof;
  prs_cfg_wr_t                  cfg;
  prs_rng_t                     result;
  prs_ecc_evt_t                 ecc;
  logic                         inj_done;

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
    cfg          = '0;
    cfg.table_id = TBL_RWIN;
    cfg.slot     = cfg_slot;
    cfg.addr     = cfg_addr;
    cfg.data     = cfg_data;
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
      .regs_rfft_ecc_inj     ('0),
      .rfft_regs_ecc_inj_done(inj_done),
      .rfft_regs_ecc_evt     (ecc)
  );

  assign out_kind     = result.kind;
  assign out_slot     = result.tag.slot;
  assign out_frame    = result.tag.frame;
  assign out_status   = result.status;
  assign out_first    = result.chirp_first;
  assign out_last     = result.chirp_last;
  assign out_exponent = result.exponent;
  assign out_chan     = result.chan;
  assign out_smp      = result.smp;
  assign ecc_event    = ecc.corr || ecc.uncorr;

  logic unused_result;
  assign unused_result = ^{result.reason, result.half, inj_done, ecc.ram, ecc.addr, ecc.tag,
                           ecc.tag_valid};

endmodule
