# Post-synthesis timing report at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

puts "worst setup slack (ps): [sta::worst_slack -max]"
puts "total negative slack (ps): [sta::total_negative_slack -max]"
report_checks -path_delay max -group_path_count 3 -fields {slew cap} -digits 1
report_design_area

# Time the data paths alone, because the reset input is not buffered before placement
set_false_path -from [get_ports i_rst_n]
puts "worst setup slack of the data paths (ps): [sta::worst_slack -max]"
puts "total negative slack of the data paths (ps): [sta::total_negative_slack -max]"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {slew cap} -digits 1

# Time the paths the software reset does not start, because its net is unbuffered before placement too.
# Only the register block and the top hold that flop.
set srst_flops [get_cells -hierarchical -quiet *o_srst*]
if {$::env(DESIGN_NAME) in {hd_regs hd_top}} {
  if {[llength $srst_flops] == 0} {
    error "no software reset flop found"
  }
  set_false_path -from $srst_flops
  puts "worst setup slack without the software reset (ps): [sta::worst_slack -max]"
  puts "total negative slack without the software reset (ps): [sta::total_negative_slack -max]"
  report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {slew cap} -digits 1
} elseif {[llength $srst_flops] != 0} {
  error "software reset flop found in $::env(DESIGN_NAME)"
}

# Decide on the paths timed last. Only the two reset nets are left out, because they are not
# buffered before placement, and the layout times them.
set worst [sta::worst_slack -max]
if {$worst < 0} {
  puts "timing check: FAIL, worst setup slack $worst ps"
  error "negative setup slack before placement"
}
puts "timing check: PASS"
