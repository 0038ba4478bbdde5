yosys -import

proc read_list {path} {
  set out [list]
  set fh [open $path r]
  while {[gets $fh line] >= 0} {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} { continue }
    if {[string match "-f *" $line]} {
      set out [concat $out [read_list [string trim [string range $line 3 end]]]]
    } else {
      lappend out $line
    }
  }
  close $fh
  return $out
}

set files [read_list rtl/prs_top.f]

# macros stay black boxes
set macros [lsort [glob -nocomplain dv/models/fake*.sv]]
set bbox [list]
foreach m $macros {
  lappend bbox --blackboxed-module [file rootname [file tail $m]]
}

read_slang --top prs_top {*}$bbox {*}$macros {*}$files
hierarchy -check -top prs_top
yosys proc
opt_clean
memory_dff
memory_collect

# keep memories, flops and macros, drop the rest of the logic
select -set kept t:\$mem_v2 t:\$*dff* t:fake* %u %u
setattr -set keep 1 @kept
delete t:\$* @kept %d
opt_clean -purge
write_json $::env(STORAGE_JSON)
