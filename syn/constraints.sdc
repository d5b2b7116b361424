# Hoima-DEMOD timing constraints, ASAP7 units are picoseconds

set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Ports are registered on both sides, so 40 percent of the period is left to the integrator
set io_max [expr {0.4 * $clk_period}]
set io_min 20
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# Pick the reference flop, first clock pin in name order
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  dict set clock_pins [get_full_name $pin] $pin
}
set reference [dict get $clock_pins [lindex [lsort [dict keys $clock_pins]] 0]]

# The port delays count from the clock at one flop of the unit, because in the block the
# neighbouring flops sit on the same clock tree. Counted from the ideal edge, every input
# needs about 380 ps of hold buffers at WC once the clock is propagated, and these buffers
# also lie on the paths that run from port to port.
set_input_delay -max $io_max -clock core_clock -reference_pin $reference $data_inputs
set_input_delay -min $io_min -clock core_clock -reference_pin $reference $data_inputs
set_output_delay -max $io_max -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min $io_min -clock core_clock -reference_pin $reference [all_outputs]
