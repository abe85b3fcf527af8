# Trnava-UWB timing constraints, units of ps

# Clock at 332.8 MHz
set clock_period 3005
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# A hold check launches and captures on one edge, so jitter does not enter
# it. Its uncertainty covers the skew between two branches of one clock tree,
# which one library corner does not show.
set_clock_uncertainty -hold 25 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port delays count from the clock at one of this design's own flops, so that
# they follow its tree in every view of the flow: ideal before clock tree
# synthesis, then the estimated, the global-route and the extracted tree. The
# flops that drive and load the ports sit in the neighbouring units, and the
# tree above the units gives every unit's flops the clock at one time within
# the hold uncertainty. The reference is the first flop by name, so that every
# step of the flow picks the same one.
set port_ref_flop [lindex [lsort [lmap cell \
  [get_cells -filter "ref_name =~ DFF*" [all_registers -cells -edge_triggered]] \
  {get_full_name $cell}]] 0]
if {$port_ref_flop eq ""} {
  error "trn_rx.sdc: no flop to time the ports from"
}
set port_ref [get_pins $port_ref_flop/CLK]

# A DFFHQNx1 switches at least 32 ps after its clock edge and holds its input
# for at most 35 ps at the fast corner. Outside this design, a path from a
# neighbour's flop to an input port takes up to 673 ps and a path from an
# output port to a neighbour's flop up to 1,127 ps of the 3,005 ps period.
set port_clock_to_q 32
set port_hold 35
set_input_delay -clock clk -reference_pin $port_ref -max 673 $data_inputs
set_input_delay -clock clk -reference_pin $port_ref -min $port_clock_to_q $data_inputs
set_output_delay -clock clk -reference_pin $port_ref -max 1127 $data_outputs
set_output_delay -clock clk -reference_pin $port_ref -min [expr {-$port_hold}] $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# The reset synchronizer's input is asynchronous. A unit laid out alone gets
# the synchronized reset on rst_n, so there its release is timed like any
# other input, by the recovery and removal checks.
if {[current_design] eq "trn_rx"} {
  set_false_path -from [get_ports rst_n]
}
