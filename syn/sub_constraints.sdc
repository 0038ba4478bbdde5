# times in ps, as in the ASAP7 libraries

# sub-blocks whose clock port is clk rather than core_clk. The clock keeps the name core_clk and
# every other rule is that of the unit's own constraints, so a block's timing model can be read
# beside the unit's.
create_clock -name core_clk -period 1739 [get_ports clk]

set core_period [get_property [get_clocks core_clk] period]

set_clock_uncertainty -setup 40 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# port delays, as for a unit's core ports, from a leaf of the block's own tree
set core_leaf {}
foreach pin [all_registers -clock core_clk -edge_triggered -clock_pins] {
  if { [string match {DFF*} [get_property [get_cells -of_objects $pin] ref_name]] } {
    set core_leaf [list -reference_pin $pin]
    break
  }
}
set core_inputs [all_inputs -no_clocks]
set core_outputs [all_outputs]
set_input_delay -clock core_clk -max [expr {0.35 * $core_period}] {*}$core_leaf $core_inputs
set_input_delay -clock core_clk -min [expr {0.1 * $core_period}] {*}$core_leaf $core_inputs
set_output_delay -clock core_clk -max [expr {0.35 * $core_period}] {*}$core_leaf $core_outputs
set_output_delay -clock core_clk -min -10 {*}$core_leaf $core_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
