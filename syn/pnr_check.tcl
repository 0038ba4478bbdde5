source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# parasitics extracted from the detailed route by the final report step
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "pnr_check: $spef missing, the final report step did not extract the routed parasitics"
}
read_spef $spef

set report [open $::env(REPORTS_DIR)/pnr_check.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# cells and area, fill and tap cells left out
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP} } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
puts $report "cells $cells area [format %.1f $area]"
puts $report "parasitics extracted"

# signal nets without a routed wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# worst setup and hold slack per corner, in ps
proc worst { corner delay } {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    return INF
  }
  return [format %.1f [expr { [[lindex $paths 0] slack] * 1e12 }]]
}

foreach corner $::env(CORNERS) {
  puts $report "corner $corner setup [worst $corner max] hold [worst $corner min]"
}
close $report

# worst setup and hold path of each corner
set paths $::env(REPORTS_DIR)/pnr_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -format full_clock_expanded \
      -fields {slew capacitance fanout} -digits 1 >> $paths
  }
}
