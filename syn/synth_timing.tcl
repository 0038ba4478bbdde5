source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_path $::env(REPORTS_DIR)/synth_timing.rpt
set paths_path $::env(REPORTS_DIR)/synth_paths.rpt
set report [open $report_path w]
set scene [lindex $::env(CORNERS) 0]
set path_limit 4

proc endpoint_name { path_end } {
  return [get_full_name [$path_end pin]]
}

proc startpoint_name { path_end } {
  return [get_full_name [[[$path_end path] start_path] pin]]
}

# cells, area, flops and macros per unit
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macro_count [dict create]

proc count_insts { module dbu macros_name } {
  upvar $macros_name macros
  set cells 0
  set area 0.0
  set flops 0
  set macro_insts 0
  foreach inst [$module getInsts] {
    set master [$inst getMaster]
    incr cells
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
    if { [$master isBlock] } {
      incr macro_insts
      dict incr macros [$master getName]
    } elseif { [$master isSequential] } {
      incr flops
    }
  }
  return [list $cells $area $flops $macro_insts]
}

proc count_module { module dbu macros_name } {
  upvar $macros_name macros
  set counts [count_insts $module $dbu macros]
  foreach child [$module getChildren] {
    set child_counts [count_module [$child getMaster] $dbu macros]
    set counts [lmap total $counts part $child_counts { expr { $total + $part } }]
  }
  return $counts
}

proc unit_line { name module counts } {
  lassign $counts cells area flops macro_insts
  return [format "unit %s %s cells %d area %.1f flops %d macros %d" $name $module $cells $area \
    $flops $macro_insts]
}

puts $report "section units"
set top [$block getTopModule]
set units [list]
foreach child [$top getChildren] {
  set name [string map {"\\" ""} [$child getName]]
  set module [lindex [split [[$child getMaster] getName] "$"] 0]
  lappend units $name
  puts $report [unit_line $name $module [count_module [$child getMaster] $dbu macro_count]]
}
set top_macros [dict create]
puts $report [unit_line top $::env(DESIGN_NAME) [count_insts $top $dbu top_macros]]
set total_macros [dict create]
lassign [count_module $top $dbu total_macros] total_cells total_area
puts $report [format "total cells %d area %.1f" $total_cells $total_area]

puts $report "section macros"
foreach name [lsort [dict keys $total_macros]] {
  puts $report "macro $name count [dict get $total_macros $name]"
}

# resets are unbuffered until placement, so only data pins are timed. High-fanout nets
# get the buffer trees that placement would give them, after the cells are counted.
set sta_recovery_removal_checks_enabled 0
repair_design -pre_placement

# slack per clock
puts $report "section clocks $scene"
set clock_names [list]
foreach clock_object [all_clocks] {
  lappend clock_names [get_property $clock_object name]
}
foreach clock [lsort $clock_names] {
  set worst [find_timing_paths -path_delay max -scenes $scene -to [get_clocks $clock] \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $worst] == 0 } {
    error "no constrained path ends at $clock"
  }
  # one path comes back per path group, the clock's own and those of the crossing
  set worst_slack [lindex [lsort -real [lmap path_end $worst { $path_end slack }]] 0]
  set failing [find_timing_paths -path_delay max -scenes $scene -to [get_clocks $clock] \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path_end $failing {
    set total [expr { $total + [$path_end slack] }]
  }
  # register to register alone, which the port budgets of a unit run do not touch
  set internal [find_timing_paths -path_delay max -scenes $scene -from [all_registers -clock_pins] \
    -to [get_clocks $clock] -group_path_count 1 -endpoint_path_count 1]
  if { [llength $internal] == 0 } {
    error "no register to register path ends at $clock"
  }
  puts $report [format "clock %s wns %.1f tns %.1f failing %d reg2reg %.1f" $clock \
    [expr { $worst_slack * 1e12 }] [expr { $total * 1e12 }] [llength $failing] \
    [expr { [lindex [lsort -real [lmap path_end $internal { $path_end slack }]] 0] * 1e12 }]]
}

# worst paths per unit, by endpoint
set endpoints [dict create]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set name [get_full_name $pin]
  set unit [lindex [split $name "/"] 0]
  if { [lsearch -exact $units $unit] < 0 } {
    set unit top
  }
  dict lappend endpoints $unit $pin
}

puts $report "section paths $scene"
set paths_file [open $paths_path w]
foreach unit [concat $units top] {
  if { ![dict exists $endpoints $unit] } {
    puts $report "path $unit none"
    continue
  }
  set worst [find_timing_paths -path_delay max -scenes $scene -to [dict get $endpoints $unit] \
    -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
  if { [llength $worst] == 0 } {
    puts $report "path $unit none"
    continue
  }
  foreach path_end $worst {
    puts $report [format "path %s slack %.1f from %s to %s" $unit [expr { [$path_end slack] * 1e12 }] \
      [startpoint_name $path_end] [endpoint_name $path_end]]
  }
  set internal [find_timing_paths -path_delay max -scenes $scene -from [all_registers -clock_pins] \
    -to [dict get $endpoints $unit] -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $internal {
    puts $report [format "internal %s slack %.1f from %s to %s" $unit [expr { [$path_end slack] * 1e12 }] \
      [startpoint_name $path_end] [endpoint_name $path_end]]
  }
  puts $paths_file "unit $unit"
  close $paths_file
  report_checks -path_delay max -scenes $scene -to [dict get $endpoints $unit] \
    -group_path_count 1 -fields {fanout} -digits 1 >> $paths_path
  report_checks -path_delay max -scenes $scene -from [all_registers -clock_pins] \
    -to [dict get $endpoints $unit] -group_path_count 1 -fields {fanout} -digits 1 >> $paths_path
  set paths_file [open $paths_path a]
}
close $paths_file
puts $report "section end"
close $report
