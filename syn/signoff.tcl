# routed-design checks: every net routed, no route DRC, setup and hold met
# at the slow and fast corners, every register clocked, every endpoint
# constrained and every clock port clocked; the verdict is the last line of
# the report
set report $::env(REPORTS_DIR)/pnr_signoff.txt
file delete $report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  estimate_parasitics -global_routing
}

set block [ord::get_db_block]
set lines {}
set pass 1

# unrouted nets
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} { incr unrouted }
}
lappend lines "unrouted nets: $unrouted"
if {$unrouted > 0} { set pass 0 }

# route DRC
set drc 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file]
  foreach line [split [read $handle] "\n"] {
    if {[string match "violation type*" $line]} { incr drc }
  }
  close $handle
}
lappend lines "route DRC violations: $drc"
if {$drc > 0} { set pass 0 }

# setup and hold at both corners, recovery and removal included
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  lappend lines [format "%s: worst setup slack %.0f ps, worst hold slack %.0f ps" \
    $corner $setup $hold]
  if {$setup < 0 || $hold < 0} { set pass 0 }
}

# constraint coverage
source [file join [file dirname [file normalize [info script]]] checks.tcl]
lassign [constraint_checks $::env(REPORTS_DIR)/pnr_checks.txt] check_lines check_pass
lappend lines {*}$check_lines
if {!$check_pass} { set pass 0 }

# size without fill, decap and tap cells
set cells 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {![string match {FILLER*} $master] && ![string match {DECAP*} $master] &&
      ![string match {TAPCELL*} $master]} {
    incr cells
  }
}
set dbu [$block getDbUnitsPerMicron]
lappend lines [format "cells without fill and taps: %d, core area %.0f um2" $cells \
  [expr {[[$block getCoreArea] area] / double($dbu * $dbu)}]]
lappend lines "$::env(DESIGN_NAME) [expr {$pass ? {PASS} : {FAIL}}]"

report_checks -scenes WC -path_delay max -format summary -group_path_count 5 > $report
report_checks -scenes BC -path_delay min -format summary -group_path_count 5 >> $report
set out [open $report a]
puts $out [join $lines "\n"]
close $out
puts [join $lines "\n"]
