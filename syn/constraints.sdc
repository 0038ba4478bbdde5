# times in ps, as in the ASAP7 libraries

# clocks
create_clock -name core_clk -period 1739 [get_ports core_clk]
create_clock -name ing_clk -period 6250 [get_ports ing_clk]

set core_period [get_property [get_clocks core_clk] period]
set ing_period [get_property [get_clocks ing_clk] period]

set_clock_uncertainty -setup 40 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# ports of each domain
set ing_inputs [get_ports {ing_rst_n s_axis_tvalid s_axis_tdata* s_axis_tuser*}]
set ing_outputs [get_ports {s_axis_tready}]
set core_inputs [get_ports {core_rst_n m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp*
  m_axi_arready m_axi_rvalid m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast
  apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*}]
set core_outputs [get_ports {m_axi_awvalid m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize*
  m_axi_awburst* m_axi_awcache* m_axi_awprot* m_axi_awqos* m_axi_awuser* m_axi_wvalid m_axi_wdata*
  m_axi_wstrb* m_axi_wlast m_axi_bready m_axi_arvalid m_axi_arid* m_axi_araddr* m_axi_arlen*
  m_axi_arsize* m_axi_arburst* m_axi_arcache* m_axi_arprot* m_axi_arqos* m_axi_aruser* m_axi_rready
  apb_prdata* apb_pready apb_pslverr irq_* err_*}]

# port delays, the far side taking 35% of the period at most and 10 ps at least
set_input_delay -clock ing_clk -max [expr {0.35 * $ing_period}] $ing_inputs
set_input_delay -clock ing_clk -min 10 $ing_inputs
set_output_delay -clock ing_clk -max [expr {0.35 * $ing_period}] $ing_outputs
set_output_delay -clock ing_clk -min -10 $ing_outputs

set_input_delay -clock core_clk -max [expr {0.35 * $core_period}] $core_inputs
set_input_delay -clock core_clk -min 10 $core_inputs
set_output_delay -clock core_clk -max [expr {0.35 * $core_period}] $core_outputs
set_output_delay -clock core_clk -min -10 $core_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# clock domain crossing
# the only paths between the clocks are the asynchronous FIFO in prs_ingress (gray pointers and
# the storage it reads) and the two reset-status synchronizers. Their delay is bounded by one
# core_clk period, data path only, so a gray pointer changes by one step at a time at the far
# synchronizer and the storage word is settled before its pointer is seen.
set_max_delay -ignore_clock_latency $core_period -from [get_clocks ing_clk] -to [get_clocks core_clk]
set_max_delay -ignore_clock_latency $core_period -from [get_clocks core_clk] -to [get_clocks ing_clk]

# the crossing is sampled by two-flop synchronizers, so an edge relation between the
# unrelated clocks means nothing for hold
set_false_path -hold -from [get_clocks ing_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks ing_clk]
