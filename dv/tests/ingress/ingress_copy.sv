// one copy of the ingress with the reset synchronizers of the top level
module ingress_copy
  import prs_pkg::*;
(
    input  logic                             ing_clk,
    input  logic                             core_clk,
    input  logic                             raw_ing_rst_n,
    input  logic                             raw_core_rst_n,
    output logic                             core_rst_n,
    input  logic                             s_axis_tvalid,
    output logic                             s_axis_tready,
    input  logic           [AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic           [AXIS_USER_W-1:0] s_axis_tuser,
    input  prs_prof_t      [  NUM_SLOTS-1:0] seq_ing_prof,
    output logic                             ing_seq_start_req,
    input  logic                             seq_ing_start_done,
    input  prs_start_rsp_t                   seq_ing_start_rsp,
    output logic                             ing_dfe_valid,
    output prs_cap_t                         ing_dfe_data,
    output prs_err_evt_t                     ing_regs_err
);

  logic               ing_rst_n;
  logic [FRAME_W-1:0] start_frame;
  logic               evt_valid;
  prs_ing_evt_t       evt;

  prs_rst_sync u_ing_rst_sync (
      .clk      (ing_clk),
      .rst_in_n (raw_ing_rst_n),
      .rst_out_n(ing_rst_n)
  );

  prs_rst_sync u_core_rst_sync (
      .clk      (core_clk),
      .rst_in_n (raw_core_rst_n),
      .rst_out_n(core_rst_n)
  );

  prs_ingress u_dut (
      .ing_clk            (ing_clk),
      .ing_rst_n          (ing_rst_n),
      .core_clk           (core_clk),
      .core_rst_n         (core_rst_n),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tuser       (s_axis_tuser),
      .regs_ing_enable    (1'b1),
      .seq_ing_prof       (seq_ing_prof),
      .ing_seq_start_req  (ing_seq_start_req),
      .ing_seq_start_frame(start_frame),
      .seq_ing_start_done (seq_ing_start_done),
      .seq_ing_start_rsp  (seq_ing_start_rsp),
      .ing_seq_evt_valid  (evt_valid),
      .ing_seq_evt        (evt),
      .seq_ing_abort      ('0),
      .ing_dfe_valid      (ing_dfe_valid),
      .ing_dfe_data       (ing_dfe_data),
      .ing_regs_err       (ing_regs_err)
  );

endmodule
