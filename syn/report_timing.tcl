# Post-synthesis timing report at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

puts "worst setup slack (ps): [sta::worst_slack -max]"
puts "total negative slack (ps): [sta::total_negative_slack -max]"
report_checks -path_delay max -group_path_count 3 -fields {slew cap} -digits 1
report_design_area
