# slow-corner setup timing of the synthesized netlist
set report $::env(REPORTS_DIR)/synth_timing.txt
file delete $report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# resets are not buffered before placement, so only data pins are timed
set_false_path -to [all_registers -async_pins]

# fix slew and capacitance as the placed flow does, so that high-fanout nets
# left unbuffered by mapping do not stand for logic depth
repair_design

set wc [sta::find_scene WC]
set wns [expr {[sta::worst_slack_scene $wc max] * 1e12}]
set tns [expr {[sta::total_negative_slack_scene_cmd $wc max] * 1e12}]
set summary [format "%s: worst setup slack %.0f ps, total negative slack %.0f ps\
  at the slow corner" $::env(DESIGN_NAME) $wns $tns]

set out [open $report w]
puts $out $summary
close $out
report_checks -scenes WC -path_delay max -format summary -group_path_count 20 \
  >> $report
report_checks -scenes WC -path_delay max -fields {fanout cap slew} \
  -group_path_count 3 >> $report
puts $summary
