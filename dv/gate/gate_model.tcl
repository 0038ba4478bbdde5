yosys -import

set unit $::env(UNIT)

# every standard cell as a module of its Liberty function, the macros as black boxes
foreach lib $::env(CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach lib $::env(MACRO_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(NETLIST)
hierarchy -check -top $unit

# The flow keeps large submodules as modules of their own, each marked keep_hierarchy, so the
# mark is removed before the netlist is flattened.
setattr -mod -unset keep_hierarchy
flatten
hierarchy -top $unit
opt_clean -purge

# Only generic gates and macros may remain. A cell whose Liberty entry has no function would
# be left as an empty module with floating outputs.
select -assert-none t:* t:\$_* %d t:fakeram7_* %d t:fakeregfile_* %d
check -assert

yosys rename $unit ${unit}_gate
yosys tee -q -o $::env(STAT) stat
write_verilog -noattr $::env(OUTPUT)
