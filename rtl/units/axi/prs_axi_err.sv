module prs_axi_err
  import prs_pkg::*;
#(
    localparam int ENTRY_W = $clog2(INFLIGHT_ENTRIES)
) (
    input  logic                       core_clk,
    input  logic                       core_rst_n,
    input  logic                       rd_err_valid,
    input  prs_tag_t                   rd_err_tag,
    input  logic         [ENTRY_W-1:0] rd_err_entry,
    output logic                       rd_err_grant,
    input  logic                       wr_err_valid,
    input  prs_tag_t                   wr_err_tag,
    input  logic         [ENTRY_W-1:0] wr_err_entry,
    output logic                       wr_err_grant,
    output logic                       err_rel_valid,
    output logic         [ENTRY_W-1:0] err_rel_entry,
    output logic                       axi_seq_err_valid,
    output prs_tag_t                   axi_seq_err_tag,
    output prs_err_evt_t               axi_regs_err
);

  logic prefer_wr_q;
  logic event_valid;
  prs_tag_t event_tag;
  logic event_valid_q;
  prs_tag_t event_tag_q;

  // one report per cycle, alternating between directions when both wait
  assign wr_err_grant  = wr_err_valid && (prefer_wr_q || !rd_err_valid);
  assign rd_err_grant  = rd_err_valid && !wr_err_grant;
  assign event_valid   = rd_err_grant || wr_err_grant;
  assign event_tag     = wr_err_grant ? wr_err_tag : rd_err_tag;
  assign err_rel_valid = event_valid;
  assign err_rel_entry = wr_err_grant ? wr_err_entry : rd_err_entry;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prefer_wr_q <= 1'b0;
    end else if (event_valid) begin
      prefer_wr_q <= rd_err_grant;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= event_valid;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      event_tag_q <= '0;
    end else if (event_valid) begin
      event_tag_q <= event_tag;
    end
  end

  assign axi_seq_err_valid   = event_valid_q;
  assign axi_seq_err_tag     = event_tag_q;
  assign axi_regs_err.valid  = event_valid_q;
  assign axi_regs_err.sev    = SEV_MAJOR;
  assign axi_regs_err.reason = RSN_AXI_RESP;
  assign axi_regs_err.frame  = event_tag_q.frame;

endmodule
