# Cell count and area per module of the synthesized netlist

set out $::env(SYN_OUT)
set liberty_args {}
foreach lib $::env(SYN_LIBS) {
  yosys read_liberty -lib $lib
  lappend liberty_args -liberty $lib
}
yosys read_verilog $::env(SYN_NETLIST)
yosys hierarchy -top $::env(SYN_TOP)
yosys tee -q -o $out/cells.txt stat {*}$liberty_args -top $::env(SYN_TOP)
