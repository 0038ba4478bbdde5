module prs_safe_regs_chk
  import prs_pkg::*;
(
    input logic                           core_clk,
    input logic                           core_rst_n,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pwrite,
    input logic          [APB_ADDR_W-1:0] apb_paddr,
    input logic          [APB_DATA_W-1:0] apb_pwdata,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    input logic                           regs_seq_commit_valid,
    input logic                           regs_seq_shadow_valid,
    input logic                           seq_regs_shadow_ready,
    input prs_ecc_inj_t                   regs_all_ecc_inj,
    input prs_regs_cfg_t                  regs_all_cfg,
    input prs_seq_stat_t                  seq_regs_stat,
    input logic          [  RING_IDX_W:0] ring_head,
    input logic                           irq_frame,
    input logic                           irq_ring,
    input logic                           irq_profile,
    input logic                           irq_error,
    input logic                           err_minor,
    input logic                           err_major,
    // error log
    input prs_err_evt_t  [  ERR_SRCS-1:0] all_regs_err,
    input prs_ecc_evt_t  [  ECC_SRCS-1:0] all_regs_ecc_evt,
    input logic                           busy_slot_valid,
    input logic                           clear_minor,
    input logic                           clear_major,
    input logic                           clear_ecc_corr,
    input logic                           clear_ecc_uncorr,
    input logic          [          31:0] minor_count,
    input logic          [          31:0] major_count,
    input logic          [          31:0] ecc_corr_count,
    input logic          [          31:0] ecc_uncorr_count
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

  a_register_write_no_wait :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $past(
      apb_psel && !apb_penable
  ) && apb_psel && apb_penable && apb_pwrite && !apb_paddr[APB_ADDR_W-1] |-> apb_pready);

  a_register_error_completes :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apb_pslverr && !apb_paddr[APB_ADDR_W-1] |-> apb_psel && apb_penable && apb_pready);

  a_register_write_unseen_setup :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apb_psel && apb_penable && apb_pwrite && !apb_paddr[APB_ADDR_W-1] && !apb_pready |=> apb_pready);

  a_register_read_one_wait :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apb_psel && apb_penable && !apb_pwrite && !apb_paddr[APB_ADDR_W-1] && !apb_pready |=> apb_pready);

  a_register_read_waits :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apb_psel && !apb_penable && !apb_pwrite && !apb_paddr[APB_ADDR_W-1] |=> !apb_pready);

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

  // every error of a cycle counted: a reference count from the unit reports
  logic [15:0] minor_now;
  logic [15:0] major_now;
  logic [15:0] corr_now;
  logic [15:0] uncorr_now;
  logic [15:0] minor_q;
  logic [15:0] major_q;
  logic [15:0] corr_q;
  logic [15:0] uncorr_q;
  logic [15:0] minor_2q;
  logic [15:0] major_2q;
  logic [15:0] corr_2q;
  logic [15:0] uncorr_2q;
  logic [31:0] minor_ref_q;
  logic [31:0] major_ref_q;
  logic [31:0] corr_ref_q;
  logic [31:0] uncorr_ref_q;

  always_comb begin
    minor_now  = 16'(busy_slot_valid);
    major_now  = '0;
    corr_now   = '0;
    uncorr_now = '0;
    for (int source = 0; source < ERR_SRCS; source++) begin
      if (all_regs_err[source].valid && all_regs_err[source].sev == SEV_MINOR) minor_now += 16'd1;
      if (all_regs_err[source].valid && all_regs_err[source].sev == SEV_MAJOR) major_now += 16'd1;
    end
    for (int source = 0; source < ECC_SRCS; source++) begin
      prs_ecc_evt_t evt;
      evt = all_regs_ecc_evt[source];
      if (evt.corr_count != '0) corr_now += 16'(evt.corr_count);
      else if (evt.corr && !evt.uncorr) corr_now += 16'd1;
      if (evt.uncorr_count != '0) uncorr_now += 16'(evt.uncorr_count);
      else if (evt.uncorr) uncorr_now += 16'd1;
    end
    minor_now += corr_now;
    major_now += uncorr_now;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      minor_q      <= '0;
      major_q      <= '0;
      corr_q       <= '0;
      uncorr_q     <= '0;
      minor_2q     <= '0;
      major_2q     <= '0;
      corr_2q      <= '0;
      uncorr_2q    <= '0;
      minor_ref_q  <= '0;
      major_ref_q  <= '0;
      corr_ref_q   <= '0;
      uncorr_ref_q <= '0;
    end else begin
      minor_q      <= minor_now;
      major_q      <= major_now;
      corr_q       <= corr_now;
      uncorr_q     <= uncorr_now;
      minor_2q     <= minor_q;
      major_2q     <= major_q;
      corr_2q      <= corr_q;
      uncorr_2q    <= uncorr_q;
      minor_ref_q  <= (clear_minor ? '0 : minor_ref_q) + 32'(minor_2q);
      major_ref_q  <= (clear_major ? '0 : major_ref_q) + 32'(major_2q);
      corr_ref_q   <= (clear_ecc_corr ? '0 : corr_ref_q) + 32'(corr_2q);
      uncorr_ref_q <= (clear_ecc_uncorr ? '0 : uncorr_ref_q) + 32'(uncorr_2q);
    end
  end

  a_minor_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !minor_ref_q[31] |-> minor_count == minor_ref_q);

  a_major_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !major_ref_q[31] |-> major_count == major_ref_q);

  a_ecc_corr_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !corr_ref_q[31] |-> ecc_corr_count == corr_ref_q);

  a_ecc_uncorr_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !uncorr_ref_q[31] |-> ecc_uncorr_count == uncorr_ref_q);

  // ring and cube settings held while enabled or while a frame is captured or processed
  a_settings_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      regs_all_cfg.enable || seq_regs_stat.capture_busy || seq_regs_stat.process_busy |=> $stable(
      {
        regs_all_cfg.cube_base0,
        regs_all_cfg.cube_base1,
        regs_all_cfg.half_size,
        regs_all_cfg.ring_base,
        regs_all_cfg.ring_size
      }
  ));

  // ring tail rule in positions modulo twice the ring size, against the head of the setup phase
  function automatic logic tail_rule(logic [31:0] data, logic [RING_IDX_W:0] tail,
                                     logic [RING_IDX_W:0] head, logic [RING_IDX_W:0] size);
    longint unsigned records;
    longint unsigned span;
    longint unsigned index;
    longint unsigned p_new;
    longint unsigned p_tail;
    longint unsigned p_head;
    records = longint'(size);
    span = 2 * records;
    index = longint'(data[RING_IDX_W-1:0]);
    p_new = (data[31] ? records : 0) + index;
    p_tail = (tail[RING_IDX_W] ? records : 0) + longint'(tail[RING_IDX_W-1:0]);
    p_head = (head[RING_IDX_W] ? records : 0) + longint'(head[RING_IDX_W-1:0]);
    return (index < records) && ((p_new + span - p_tail) % span <= (p_head + span - p_tail) % span);
  endfunction

  logic ring_tail_write;
  logic tail_seen_q;
  logic tail_ok_q;

  assign ring_tail_write = apb_psel && apb_penable && apb_pready && apb_pwrite
      && {apb_paddr[APB_ADDR_W-1:2], 2'b00} == 16'h0034;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tail_seen_q <= 1'b0;
      tail_ok_q   <= 1'b0;
    end else begin
      tail_seen_q <= apb_psel && !(apb_penable && apb_pready);
      if (apb_psel && !tail_seen_q) begin
        tail_ok_q <=
            tail_rule(apb_pwdata, regs_all_cfg.ring_tail, ring_head, regs_all_cfg.ring_size);
      end
    end
  end

  a_ring_tail_refused :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ring_tail_write |-> apb_pslverr == !tail_ok_q);

  a_ring_tail_kept :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ring_tail_write && apb_pslverr |=> $stable(
      regs_all_cfg.ring_tail
  ));

  a_ring_tail_stored :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ring_tail_write && !apb_pslverr |=> regs_all_cfg.ring_tail == {
        $past(
      apb_pwdata[31]
  ), $past(
      apb_pwdata[RING_IDX_W-1:0]
  )});

  a_error_pair :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      (err_minor == (minor_count != '0)) && (err_major == (major_count != '0)));

endmodule
