# under OpenROAD with BUFFERED=1 the cell views are read as well, so that repair_design can
# insert buffers into the linked netlist
set buffered [expr { [info exists ::env(BUFFERED)] && $::env(BUFFERED) }]
if { $buffered } {
  foreach lef $::env(LEF_FILES) {
    read_lef $lef
  }
}
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(NETLIST) {
  read_verilog $netlist
}
if { $buffered } {
  link_design -hier $::env(DESIGN_NAME)
} else {
  link_design $::env(DESIGN_NAME)
}
read_sdc $::env(SDC_FILE)

set report [open $::env(REPORTS_DIR)/synth_timing.rpt w]
set paths_path $::env(REPORTS_DIR)/synth_paths.rpt
set path_limit 4

proc startpoint_name { path_end } {
  return [get_full_name [[[$path_end path] start_path] pin]]
}

proc endpoint_name { path_end } {
  return [get_full_name [$path_end pin]]
}

proc unit_of { name units } {
  set unit [lindex [split $name "/"] 0]
  if { [lsearch -exact $units $unit] < 0 } {
    return top
  }
  return $unit
}

# a search frees the path ends of the one before, so each result is read at once
proc worst_slack_of { path_ends } {
  return [lindex [lsort -real [lmap path_end $path_ends { $path_end slack }]] 0]
}

# leaf cells by library cell, per unit
proc count_leaves { instance masters_name macros_name } {
  upvar $masters_name masters
  upvar $macros_name macros
  set children [$instance child_iterator]
  while { [$children has_next] } {
    set child [$children next]
    if { [$child is_leaf] } {
      set lib_cell [$child liberty_cell]
      dict incr masters $lib_cell
      if { [string match fake* [$lib_cell name]] } {
        lappend macros $child
      }
    } else {
      count_leaves $child masters macros
    }
  }
  $children finish
}

proc unit_counts { masters } {
  set cells 0
  set area 0.0
  set macro_insts 0
  dict for { lib_cell count } $masters {
    incr cells $count
    set area [expr { $area + $count * [get_property $lib_cell area] }]
    if { [string match fake* [$lib_cell name]] } {
      incr macro_insts $count
    }
  }
  return [list $cells $area $macro_insts]
}

# cells, area, flops and macros per unit
set top [sta::top_instance]
set units [list]
set black_boxes [list]
set unit_masters [dict create]
set top_masters [dict create]
set macro_insts [list]
set children [$top child_iterator]
while { [$children has_next] } {
  set child [$children next]
  if { [$child is_leaf] && [$child liberty_cell] eq "NULL" } {
    lappend black_boxes [get_full_name $child]
    continue
  }
  if { [$child is_leaf] } {
    dict incr top_masters [$child liberty_cell]
    if { [string match fake* [[$child liberty_cell] name]] } {
      lappend macro_insts $child
    }
    continue
  }
  set name [get_full_name $child]
  set masters [dict create]
  count_leaves $child masters macro_insts
  lappend units $name
  dict set unit_masters $name [list [lindex [split [[$child cell] name] "$"] 0] $masters]
}
$children finish

set flops [dict create]
foreach cell [all_registers -cells] {
  dict incr flops [unit_of [get_full_name $cell] $units]
}

proc flop_count { flops unit } {
  if { [dict exists $flops $unit] } {
    return [dict get $flops $unit]
  }
  return 0
}

proc unit_line { name module counts flop_count } {
  lassign $counts cells area macro_count
  return [format "unit %s %s cells %d area %.1f flops %d macros %d" $name $module $cells $area \
    $flop_count $macro_count]
}

puts $report "section units"
set total_cells 0
set total_area 0.0
set macro_total [dict create]
foreach unit $units {
  lassign [dict get $unit_masters $unit] module masters
  set counts [unit_counts $masters]
  puts $report [unit_line $unit $module $counts [flop_count $flops $unit]]
  incr total_cells [lindex $counts 0]
  set total_area [expr { $total_area + [lindex $counts 1] }]
}
set counts [unit_counts $top_masters]
puts $report [unit_line top $::env(DESIGN_NAME) $counts [flop_count $flops top]]
incr total_cells [lindex $counts 0]
set total_area [expr { $total_area + [lindex $counts 1] }]
puts $report [format "total cells %d area %.1f" $total_cells $total_area]
foreach name $black_boxes {
  puts $report "black box $name"
}

puts $report "section macros"
foreach macro $macro_insts {
  dict incr macro_total [[$macro liberty_cell] name]
}
foreach name [lsort [dict keys $macro_total]] {
  puts $report "macro $name count [dict get $macro_total $name]"
}
flush $report

# startpoints and endpoints, the macros' own pins included, since they are not registers
set launch_pins [all_registers -clock_pins]
set capture_pins [all_registers -data_pins]
foreach macro $macro_insts {
  foreach pin [get_pins -of_objects $macro] {
    if { [get_property $pin direction] ne "input" } {
      continue
    }
    if { [get_property $pin is_register_clock] } {
      lappend launch_pins $pin
    } else {
      lappend capture_pins $pin
    }
  }
}

# resets are unbuffered before placement, so only data pins are timed. Without BUFFERED nets
# keep the fanout that synthesis left them, with no buffer trees, so their slews are those of
# one driver. With it, repair_design buffers the nets that break the libraries' slew,
# capacitance and fanout limits, with no placement and so no wire load.
set sta_recovery_removal_checks_enabled 0
if { $buffered } {
  repair_design -pre_placement
  set repaired [dict create]
  set repaired_macros [list]
  count_leaves $top repaired repaired_macros
  puts $report [format "repair cells %d added %d" [lindex [unit_counts $repaired] 0] \
    [expr { [lindex [unit_counts $repaired] 0] - $total_cells }]]
  flush $report
}

puts $report "section clocks WC"
set clock_names [list]
foreach clock_object [all_clocks] {
  lappend clock_names [get_property $clock_object name]
}
foreach clock [lsort $clock_names] {
  set worst [find_timing_paths -path_delay max -to [get_clocks $clock] -group_path_count 1 \
    -endpoint_path_count 1]
  if { [llength $worst] == 0 } {
    error "no constrained path ends at $clock"
  }
  set worst_slack [worst_slack_of $worst]
  set failing [find_timing_paths -path_delay max -to [get_clocks $clock] \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  if { [llength $failing] >= 1000000 } {
    error "more than a million failing endpoints at $clock"
  }
  set total 0.0
  foreach path_end $failing {
    set total [expr { $total + [$path_end slack] }]
  }
  set internal [find_timing_paths -path_delay max -from $launch_pins -to [get_clocks $clock] \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $internal] == 0 } {
    error "no register to register path ends at $clock"
  }
  puts $report [format "clock %s wns %.1f tns %.1f failing %d reg2reg %.1f" $clock \
    [expr { $worst_slack * 1e12 }] [expr { $total * 1e12 }] [llength $failing] \
    [expr { [worst_slack_of $internal] * 1e12 }]]
  flush $report
}

# worst paths by the unit of their endpoint
set endpoints [dict create]
foreach pin [concat $capture_pins [all_outputs]] {
  dict lappend endpoints [unit_of [get_full_name $pin] $units] $pin
}

puts $report "section paths WC"
set paths_file [open $paths_path w]
foreach unit [concat $units top] {
  if { ![dict exists $endpoints $unit] } {
    puts $report "path $unit none"
    continue
  }
  set worst [find_timing_paths -path_delay max -to [dict get $endpoints $unit] \
    -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
  if { [llength $worst] == 0 } {
    puts $report "path $unit none"
    continue
  }
  foreach path_end $worst {
    puts $report [format "path %s slack %.1f from %s to %s" $unit [expr { [$path_end slack] * 1e12 }] \
      [startpoint_name $path_end] [endpoint_name $path_end]]
  }
  flush $report
  puts $paths_file "unit $unit"
  close $paths_file
  report_checks -path_delay max -to [dict get $endpoints $unit] -group_path_count 1 \
    -fields {fanout} -digits 1 >> $paths_path
  set paths_file [open $paths_path a]
}

# paths between units, by the unit they end in, from a register or macro of another unit. A
# unit run leaves them out, because each of its many levels takes a search of its own.
puts $report "section crossings WC"
set crossing_units [expr { $::env(CROSSINGS) ? $units : [list] }]
set launches [dict create]
set captures [dict create]
if { [llength $crossing_units] > 0 } {
  foreach pin $launch_pins {
    dict lappend launches [unit_of [get_full_name $pin] $units] $pin
  }
  foreach pin $capture_pins {
    dict lappend captures [unit_of [get_full_name $pin] $units] $pin
  }
}
foreach unit $crossing_units {
  set sources [list]
  dict for { source pins } $launches {
    if { $source ne $unit } {
      lappend sources {*}$pins
    }
  }
  if { ![dict exists $captures $unit] || [llength $sources] == 0 } {
    puts $report "crossing none $unit"
    continue
  }
  set worst [find_timing_paths -path_delay max -from $sources -to [dict get $captures $unit] \
    -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
  set found [lmap path_end $worst {
    list [[[$path_end path] start_path] pin] [$path_end pin] [$path_end slack]
  }]
  if { [llength $found] == 0 } {
    puts $report "crossing none $unit"
  }
  foreach entry $found {
    lassign $entry start end slack
    puts $report [format "crossing %s %s slack %.1f from %s to %s" \
      [unit_of [get_full_name $start] $units] $unit [expr { $slack * 1e12 }] \
      [get_full_name $start] [get_full_name $end]]
  }
  if { [llength $found] > 0 } {
    lassign [lindex $found 0] start end
    puts $paths_file "crossing [unit_of [get_full_name $start] $units] $unit"
    close $paths_file
    report_checks -path_delay max -from $start -to $end -fields {fanout} -digits 1 >> $paths_path
    set paths_file [open $paths_path a]
  }
  flush $report
}
close $paths_file
puts $report "section end"
close $report
