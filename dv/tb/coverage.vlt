`verilator_config

// Count coverage in the RTL only
coverage_off -file "*/dv/*"
coverage_off -file "*/verilated_std.sv"
