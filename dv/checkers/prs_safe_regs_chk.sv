module prs_safe_regs_chk
  import prs_pkg::*;
(
    input logic                          core_clk,
    input logic                          core_rst_n,
    input logic                          apb_psel,
    input logic                          apb_penable,
    input logic                          apb_pwrite,
    input logic         [APB_ADDR_W-1:0] apb_paddr,
    input logic                          apb_pready,
    input logic                          apb_pslverr,
    input logic                          regs_seq_commit_valid,
    input logic                          regs_seq_shadow_valid,
    input logic                          seq_regs_shadow_ready,
    input prs_ecc_inj_t                  regs_all_ecc_inj,
    input logic                          irq_frame,
    input logic                          irq_ring,
    input logic                          irq_profile,
    input logic                          irq_error,
    input logic                          err_minor,
    input logic                          err_major
);

  // apb protocol as seen by the slave
  a_setup_then_access :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_access_holds :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  a_register_no_wait :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apb_psel && apb_penable && !apb_paddr[APB_ADDR_W-1] |-> apb_pready);

  a_shadow_forwarded :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      regs_seq_shadow_valid |-> apb_psel && apb_penable && apb_paddr[APB_ADDR_W-1]);

  a_shadow_waits :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      regs_seq_shadow_valid |-> apb_pready == seq_regs_shadow_ready);

  a_commit_pulse :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      regs_seq_commit_valid |=> !regs_seq_commit_valid);

  a_levels_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {
        irq_frame,
        irq_ring,
        irq_profile,
        irq_error,
        err_minor,
        err_major,
        apb_pslverr,
        regs_all_ecc_inj
      }
  ));

endmodule
