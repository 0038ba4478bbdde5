# times in ps, as in the ASAP7 libraries

# clocks, the ingress clock only where the design has it
create_clock -name core_clk -period 1739 [get_ports core_clk]
set ing_domain [expr {[llength [get_ports -quiet ing_clk]] > 0}]
if { $ing_domain } {
  create_clock -name ing_clk -period 6250 [get_ports ing_clk]
}

set core_period [get_property [get_clocks core_clk] period]

set_clock_uncertainty -setup 40 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# ports of each domain, by name, so that every unit taken alone as top gets the same rules
set ing_inputs [list]
set ing_outputs [list]
set core_inputs [list]
set core_outputs [list]
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if { $ing_domain && ([string match {ing_*} $name] || [string match {s_axis_*} $name]) } {
    lappend ing_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  if { $ing_domain && [string match {s_axis_*} [get_name $port]] } {
    lappend ing_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# leaf of a clock tree, the clock pin of the first flip-flop of the clock
proc prs_tree_leaf { clock } {
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    if { [string match {DFF*} [get_property [get_cells -of_objects $pin] ref_name]] } {
      return $pin
    }
  }
  return {}
}

# port delays, the far side taking 35% of the period at most and 10% at least. The far side
# launches and captures on the same balanced tree as the unit, so every delay is taken from the
# clock arrival at a leaf of the unit's own tree. That carries the far side's insertion delay on
# both bounds and at each corner, and is zero while the clock is ideal.
proc prs_port_delays { clock inputs outputs } {
  set period [get_property [get_clocks $clock] period]
  set leaf [prs_tree_leaf $clock]
  set reference [expr {[llength $leaf] > 0 ? [list -reference_pin $leaf] : [list]}]
  if { [llength $inputs] > 0 } {
    set_input_delay -clock $clock -max [expr {0.35 * $period}] {*}$reference $inputs
    set_input_delay -clock $clock -min [expr {0.1 * $period}] {*}$reference $inputs
  }
  if { [llength $outputs] > 0 } {
    set_output_delay -clock $clock -max [expr {0.35 * $period}] {*}$reference $outputs
    set_output_delay -clock $clock -min -10 {*}$reference $outputs
  }
}

if { $ing_domain } {
  prs_port_delays ing_clk $ing_inputs $ing_outputs
}
prs_port_delays core_clk $core_inputs $core_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# clock domain crossing
# the only paths between the clocks are the asynchronous FIFO in prs_ingress (gray pointers, the
# storage it reads and the four handshake flags of its resets) and the core reset, which reaches
# the ingress side only at the asynchronous clear of its reset synchronizer (u_ing_rst_sync). The
# max delays bound the FIFO paths by one core_clk period, data path only, so a gray pointer
# changes by one step at a time at the far synchronizer and the storage word is settled before
# its pointer is seen. For the core reset they bound the recovery check of that clear by the same
# period. Its removal check is cut with the other hold checks of the crossing below: a release
# near an ing_clk edge reaches the synchronizer's output one ing_clk cycle later at most.
if { $ing_domain } {
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks ing_clk] -to [get_clocks core_clk]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks core_clk] -to [get_clocks ing_clk]

  # the crossing is sampled by two-flop synchronizers, so an edge relation between the
  # unrelated clocks means nothing for hold
  set_false_path -hold -from [get_clocks ing_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks ing_clk]
}
