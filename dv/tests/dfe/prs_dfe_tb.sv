module prs_dfe_tb
  import prs_pkg::*;
(
    input  logic                        ing_clk,
    input  logic                        ing_rst_n,
    input  logic                        core_clk,
    input  logic                        core_rst_n,
    input  logic                        s_axis_tvalid,
    output logic                        s_axis_tready,
    input  logic [     AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [     AXIS_USER_W-1:0] s_axis_tuser,
    input  logic                        enable,
    input  logic [     NUM_SLOTS*4-1:0] prof_range_log2,
    input  logic [     NUM_SLOTS*2-1:0] prof_dec,
    input  logic [     NUM_SLOTS*4-1:0] prof_n_tx,
    input  logic [NUM_SLOTS*LOOP_W-1:0] prof_loops,
    input  logic [     NUM_SLOTS*4-1:0] prof_dc_shift,
    input  logic [     NUM_SLOTS*4-1:0] prof_blank_len,
    input  logic [    NUM_SLOTS*16-1:0] prof_blank_thresh,
    output logic                        start_req,
    output logic [         FRAME_W-1:0] start_frame,
    input  logic                        start_done,
    input  logic                        start_accept,
    input  logic [          SLOT_W-1:0] start_slot,
    input  logic                        start_half,
    input  logic                        abort_valid,
    input  logic [         FRAME_W-1:0] abort_frame,
    input  logic [                 4:0] abort_reason,
    input  logic                        cfg_valid,
    input  logic [          SLOT_W-1:0] cfg_slot,
    input  logic [                 8:0] cfg_addr,
    input  logic [                31:0] cfg_data,
    output logic                        evt_valid,
    output logic [                 3:0] evt_flags,
    output logic [         FRAME_W-1:0] evt_frame,
    output logic                        err_valid,
    output logic [                 4:0] err_reason,
    output logic [         FRAME_W-1:0] err_frame,
    output logic                        cap_valid,
    output logic [                 1:0] cap_kind,
    output logic [          SLOT_W-1:0] cap_slot,
    output logic [         FRAME_W-1:0] cap_frame,
    output logic [                 1:0] cap_status,
    output logic [                 4:0] cap_reason,
    output logic                        cap_half,
    output logic                        cap_first,
    output logic                        cap_last,
    output logic [                 1:0] cap_chan,
    output logic [               127:0] cap_smp,
    output logic                        out_valid,
    output logic [                 1:0] out_kind,
    output logic [          SLOT_W-1:0] out_slot,
    output logic [         FRAME_W-1:0] out_frame,
    output logic [                 1:0] out_status,
    output logic [                 4:0] out_reason,
    output logic                        out_half,
    output logic                        out_first,
    output logic                        out_last,
    output logic [                 1:0] out_chan,
    output logic [               127:0] out_smp,
    output logic                        stats_valid,
    output logic [          SLOT_W-1:0] stats_slot,
    output logic [         FRAME_W-1:0] stats_frame,
    output logic [                23:0] stats_sat,
    output logic [                23:0] stats_blank,
    output logic                        ecc_event
);

  prs_prof_t      [NUM_SLOTS-1:0] prof;
  prs_start_rsp_t                 start_rsp;
  prs_abort_t                     abort;
  prs_cfg_wr_t                    cfg;
  prs_ing_evt_t                   evt;
  prs_err_evt_t                   err;
  logic                           ing_dfe_valid;
  prs_cap_t                       ing_dfe_data;
  prs_cap_t                       dfe_data;
  prs_tag_t                       stats_tag;
  prs_cap_stats_t                 stats;
  prs_ecc_evt_t                   ecc_evt;
  logic                           inj_done;

  always_comb begin
    prof = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      prof[slot].range_log2   = prof_range_log2[slot*4+:4];
      prof[slot].dec          = prs_dec_e'(prof_dec[slot*2+:2]);
      prof[slot].n_tx         = prof_n_tx[slot*4+:4];
      prof[slot].loops        = prof_loops[slot*LOOP_W+:LOOP_W];
      // chirps per frame as the sequencer derives them for TDM
      prof[slot].chirps       = CHIRP_W'(prof_n_tx[slot*4+:4] * prof_loops[slot*LOOP_W+:LOOP_W]);
      prof[slot].dc_shift     = prof_dc_shift[slot*4+:4];
      prof[slot].blank_len    = prof_blank_len[slot*4+:4];
      prof[slot].blank_thresh = prof_blank_thresh[slot*16+:16];
    end
  end

  assign start_rsp = '{
          accept: start_accept,
          slot: start_slot,
          half: start_half,
          reason: RSN_NO_SLOT
      };
  assign abort = '{valid: abort_valid, frame: abort_frame, reason: prs_reason_e'(abort_reason)};
  assign cfg = '{table_id: TBL_IQ, slot: cfg_slot, addr: cfg_addr, data: cfg_data};

  prs_ingress u_ingress (
      .ing_clk            (ing_clk),
      .ing_rst_n          (ing_rst_n),
      .core_clk           (core_clk),
      .core_rst_n         (core_rst_n),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tuser       (s_axis_tuser),
      .regs_ing_enable    (enable),
      .seq_ing_prof       (prof),
      .ing_seq_start_req  (start_req),
      .ing_seq_start_frame(start_frame),
      .seq_ing_start_done (start_done),
      .seq_ing_start_rsp  (start_rsp),
      .ing_seq_evt_valid  (evt_valid),
      .ing_seq_evt        (evt),
      .seq_ing_abort      (abort),
      .ing_dfe_valid      (ing_dfe_valid),
      .ing_dfe_data       (ing_dfe_data),
      .ing_regs_err       (err)
  );

  prs_dfe u_dfe (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .ing_dfe_valid        (ing_dfe_valid),
      .ing_dfe_data         (ing_dfe_data),
      .seq_dfe_prof         (prof),
      .seq_dfe_cfg_valid    (cfg_valid),
      .seq_dfe_cfg          (cfg),
      .dfe_rfft_valid       (out_valid),
      .dfe_rfft_data        (dfe_data),
      .dfe_seq_stats_valid  (stats_valid),
      .dfe_seq_stats_tag    (stats_tag),
      .dfe_seq_stats        (stats),
      .regs_dfe_ecc_inj     ('0),
      .dfe_regs_ecc_inj_done(inj_done),
      .dfe_regs_ecc_evt     (ecc_evt)
  );

  assign evt_flags = {evt.frame_end, evt.chirp_end, evt.chirp_start, evt.frame_start};
  assign evt_frame = evt.frame;
  assign err_valid = err.valid;
  assign err_reason = err.reason;
  assign err_frame = err.frame;

  assign cap_valid = ing_dfe_valid;
  assign cap_kind = ing_dfe_data.kind;
  assign cap_slot = ing_dfe_data.tag.slot;
  assign cap_frame = ing_dfe_data.tag.frame;
  assign cap_status = ing_dfe_data.status;
  assign cap_reason = ing_dfe_data.reason;
  assign cap_half = ing_dfe_data.half;
  assign cap_first = ing_dfe_data.chirp_first;
  assign cap_last = ing_dfe_data.chirp_last;
  assign cap_chan = ing_dfe_data.chan;
  assign cap_smp = ing_dfe_data.smp;

  assign out_kind = dfe_data.kind;
  assign out_slot = dfe_data.tag.slot;
  assign out_frame = dfe_data.tag.frame;
  assign out_status = dfe_data.status;
  assign out_reason = dfe_data.reason;
  assign out_half = dfe_data.half;
  assign out_first = dfe_data.chirp_first;
  assign out_last = dfe_data.chirp_last;
  assign out_chan = dfe_data.chan;
  assign out_smp = dfe_data.smp;

  assign stats_slot = stats_tag.slot;
  assign stats_frame = stats_tag.frame;
  assign stats_sat = stats.sat_count;
  assign stats_blank = stats.blank_count;
  assign ecc_event = ecc_evt.corr | ecc_evt.uncorr | inj_done;

endmodule
