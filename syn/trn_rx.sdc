# Trnava-UWB timing constraints, units of ps

# Clock at 332.8 MHz
set clock_period 3005
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Ports are driven and loaded by flops just outside the block. The minimum
# input delay includes the clock insertion delay of the launching flop, which
# the ideal clock at the port does not show. The tree of one unit has five
# buffer levels, so 550 ps covers its insertion delay plus the clock-to-output
# time of that flop.
set_input_delay -clock clk -max 900 $data_inputs
set_input_delay -clock clk -min 550 $data_inputs
set_output_delay -clock clk -max 900 $data_outputs
set_output_delay -clock clk -min 0 $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# Reset assertion is asynchronous and its release is synchronized inside
set_false_path -from [get_ports rst_n]
