# Trnava-UWB timing constraints, units of ps

# Clock at 332.8 MHz
set clock_period 3005
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# A hold check launches and captures on one edge, so jitter does not enter
# it. Its uncertainty covers the variation between two branches of the clock
# tree that one library corner does not show, about a tenth of the 227 ps
# insertion delay below.
set_clock_uncertainty -hold 25 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port flops at the fast corner
# The flops that drive and load the ports sit in the neighbouring units,
# behind a clock tree like this unit's own. After clock tree synthesis of
# trn_seq, its tree reaches its flops 184 to 227 ps after the clock port at
# the fast corner. A DFFHQNx1 switches at least 32 ps after its clock edge and
# holds its input for at most 35 ps. The slow corner checks the same figures,
# which makes its input hold checks about 100 ps stricter than its own tree.
set port_tree_min 184
set port_tree_max 227
set port_clock_to_q 32
set port_hold 35

# Stand in for the tree before placement. The flow drops
# -network_latency_included when it rewrites this file, which changes only
# the hold checks before clock tree synthesis, where no hold is repaired.
set_clock_latency $port_tree_max [get_clocks clk]

# Port delays count from the clock source, tree included
set_input_delay -clock clk -network_latency_included -max 900 $data_inputs
set_input_delay -clock clk -network_latency_included -min [expr {$port_tree_min + $port_clock_to_q}] $data_inputs
set_output_delay -clock clk -network_latency_included -max 900 $data_outputs
set_output_delay -clock clk -network_latency_included -min [expr {-($port_tree_max + $port_hold)}] $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# The reset synchronizer's input is asynchronous. A unit laid out alone gets
# the synchronized reset on rst_n, so there its release is timed like any
# other input, by the recovery and removal checks.
if {[current_design] eq "trn_rx"} {
  set_false_path -from [get_ports rst_n]
}
