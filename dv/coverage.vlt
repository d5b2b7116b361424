`verilator_config

// Testbench and standard library out of line and branch coverage
coverage_off -file "*/dv/tb/*"
coverage_off -file "*verilated_std.sv"
