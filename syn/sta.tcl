# Static timing of the synthesized netlist at the slow corner

set out $::env(SYN_OUT)
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(SDC_FILE)

# The reset net is unbuffered before placement, so its release is timed only
# in the layout of each unit
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $out/worst_setup.txt
report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $out/worst_hold.txt

set summary [open $out/timing_summary.txt w]
puts $summary "clock period [get_property [get_clocks clk] period] ps"
puts $summary "setup worst slack [format %.1f [worst_slack -max]] ps, total negative [format %.1f [total_negative_slack -max]] ps"
puts $summary "hold worst slack [format %.1f [worst_slack -min]] ps, total negative [format %.1f [total_negative_slack -min]] ps"
close $summary
