foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)

proc leaf_names { cells } {
  set names [dict create]
  foreach cell $cells {
    if { [$cell is_leaf] } {
      dict set names [get_full_name $cell] 1
    }
  }
  return $names
}

# interface logic only: every cell from an input to its first register or macro and from the
# last register or macro to an output. The cells two levels back from their side inputs and every
# load of the nets kept are kept as well, because a missing driver or load changes the slews and
# delays of the kept paths. Deeper fan-in changed no slack between units of the small units.
if { $::env(CUT) } {
  # asynchronous set and clear arcs are not followed, so that every cone stops at a register
  foreach lib_cell [get_lib_cells */*] {
    foreach pin [get_lib_pins -of_objects $lib_cell] {
      if { [get_name $pin] in {RESETN SETN RESET SET} } {
        set_disable_timing -from [get_name $pin] $lib_cell
      }
    }
  }

  set starts [get_ports -filter "direction == input" *]
  set starts [lsearch -all -inline -not -glob [lmap port $starts { get_name $port }] *_clk]
  set cone [concat \
    [get_fanout -from [get_ports $starts] -flat -only_cells -trace_arcs enabled] \
    [get_fanin -to [all_outputs] -flat -only_cells -trace_arcs enabled]]
  set inputs [get_pins -quiet -of_objects $cone -filter "direction == input"]
  set cone [concat $cone [get_fanin -to $inputs -levels 2 -flat -only_cells -trace_arcs enabled]]
  set outputs [get_pins -quiet -of_objects $cone -filter "direction == output"]
  set keep [leaf_names [concat $cone [get_fanout -from $outputs -levels 1 -flat -only_cells]]]
}

set cells 0
set kept 0
foreach cell [get_cells -hierarchical *] {
  if { [$cell is_leaf] } {
    incr cells
    if { $::env(CUT) && ![dict exists $keep [get_full_name $cell]] } {
      delete_instance $cell
    } else {
      incr kept
    }
  }
}
puts "cut $::env(UNIT) cells $cells kept $kept"

write_verilog $::env(OUTPUT).flow

# every module but the unit's own is prefixed with the unit's name, so that no two units share one
set modules [dict create]
set source [open $::env(OUTPUT).flow r]
while { [gets $source line] >= 0 } {
  if { [regexp {^module (\S+)} $line -> name] && $name ne $::env(UNIT) } {
    dict set modules $name 1
  }
}
close $source
set source [open $::env(OUTPUT).flow r]
set target [open $::env(OUTPUT) w]
while { [gets $source line] >= 0 } {
  if { [regexp {^(module |\s*)(\S+)( .*)$} $line -> head name tail] && [dict exists $modules $name] } {
    set name [string trimleft $name \\]
    set line "$head\\$::env(UNIT)__$name$tail"
  }
  puts $target $line
}
close $source
close $target
file delete $::env(OUTPUT).flow
