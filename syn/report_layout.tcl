# Sign-off figures of a routed unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Count cells, leaving out fillers, taps and end caps
set block [[[ord::get_db] getChip] getBlock]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || $type eq "CORE_WELLTAP" || [string match "ENDCAP*" $type]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts "layout cells $cells macros $macros"
report_design_area

# Count signal nets with two or more pins and those without wires
set routable 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr routable
  if {[$net getWire] eq "NULL"} {
    if {[incr unrouted] <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts "layout nets routable $routable unrouted $unrouted"

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set wns [sta::worst_slack -corner $corner $flag]
    set tns [sta::total_negative_slack -corner $corner $flag]
    puts [format "layout timing %s %s wns %.1f tns %.1f" $corner $check $wns $tns]
  }
}

# Show the worst paths for the record
report_checks -path_delay max -corner WC -group_path_count 3 -fields {slew cap} -digits 1
report_checks -path_delay min -corner BC -group_path_count 3 -fields {slew cap} -digits 1
