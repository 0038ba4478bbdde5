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

# port delays, the far side taking 35% of the period at most. The far side launches from the
# same balanced clock tree, so its minimum includes that insertion delay, which reached 490 ps
# at the slow corner in the 5,500-flop tree of prs_axi. The core minimum of 30% covers it. With
# 10%, 880 reset pins and 2,951 register and macro inputs of prs_axi failed hold after clock-tree
# synthesis. The ingress minimum of 10% (625 ps) already covers it.
if { $ing_domain } {
  set ing_period [get_property [get_clocks ing_clk] period]
  set_input_delay -clock ing_clk -max [expr {0.35 * $ing_period}] $ing_inputs
  set_input_delay -clock ing_clk -min [expr {0.1 * $ing_period}] $ing_inputs
  if { [llength $ing_outputs] > 0 } {
    set_output_delay -clock ing_clk -max [expr {0.35 * $ing_period}] $ing_outputs
    set_output_delay -clock ing_clk -min -10 $ing_outputs
  }
}

set_input_delay -clock core_clk -max [expr {0.35 * $core_period}] $core_inputs
set_input_delay -clock core_clk -min [expr {0.3 * $core_period}] $core_inputs
set_output_delay -clock core_clk -max [expr {0.35 * $core_period}] $core_outputs
set_output_delay -clock core_clk -min -10 $core_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# clock domain crossing
# the only paths between the clocks are the asynchronous FIFO in prs_ingress (gray pointers and
# the storage it reads) and the two reset-status synchronizers. Their delay is bounded by one
# core_clk period, data path only, so a gray pointer changes by one step at a time at the far
# synchronizer and the storage word is settled before its pointer is seen.
if { $ing_domain } {
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks ing_clk] -to [get_clocks core_clk]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks core_clk] -to [get_clocks ing_clk]

  # the crossing is sampled by two-flop synchronizers, so an edge relation between the
  # unrelated clocks means nothing for hold
  set_false_path -hold -from [get_clocks ing_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks ing_clk]
}
