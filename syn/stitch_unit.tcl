yosys -import

read_liberty -lib {*}$::env(LIB_FILES)
read_verilog $::env(NETLIST)
hierarchy -check -top $::env(UNIT)
setattr -mod -unset keep_hierarchy
flatten
hierarchy -top $::env(UNIT)
stat

# interface logic only: every cell from an input to its first register or macro and from the
# last register or macro to an output. The whole fan-in of those cells back to registers and
# every load of the nets kept are kept as well, because a missing side input or load would
# change the slews and delays of the kept paths.
if { $::env(CUT) } {
  set sequential {=t:*DFF* =t:DHL* =t:DLL* =t:SDF* =t:ICG* =t:fake* %u %u %u %u %u}
  set types [join [tee -q -s result.string select -list-mod {*}$sequential %M] ,]
  set clock_pins {CLK,RESETN,SETN,RESET,SET,clk,rclk,wclk}
  select -set registers {*}[string map {= ""} $sequential]

  select -set front i:* i:*_clk %d %co*:-$types
  select -set back o:* %ci*:-$types
  select -set cone @front @back %u %ci*:-$types
  select -set edge @cone %ci1 @registers %i
  select -set loads @cone %co1:-$types\[$clock_pins\]
  select -set keep @cone @edge @loads %u %u
  delete c:* @keep %d
  stat
}

write_verilog -noattr $::env(OUTPUT)
