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

# constraint coverage: OpenSTA's check_setup with every check, each count
# printed, and a warning that is not read here fails. The forwarded
# out-of-band clock leaves as an output port with no delay of its own,
# because it is the reference of the delays of the pins it forwards, so the
# port of a generated clock is left out of the counts.
set checks_file $::env(REPORTS_DIR)/pnr_checks.txt
file delete $checks_file
set check_names {
  {unclocked register/latch pin} "unclocked register pins"
  {unconstrained endpoint} "unconstrained endpoints"
  {generated clock} "generated clocks without a source"
  {combinational loop} "combinational loops"
  {input port} "input ports without a delay"
  {output port} "output ports without a delay"
  {register/latch pin} "register pins with more than one clock"
}
set clock_outputs {}
foreach clock [all_clocks] {
  if {![get_property $clock is_generated]} continue
  foreach source [get_property $clock sources] {
    lappend clock_outputs [get_full_name $source]
  }
}
set counts [dict create]
foreach {pattern label} $check_names {
  dict set counts $label 0
}
if {[catch {check_setup -verbose > $checks_file} message] || ![file exists $checks_file]} {
  lappend lines "check_setup did not run: $message"
  set pass 0
} else {
  set handle [open $checks_file]
  set label ""
  foreach line [split [read $handle] "\n"] {
    if {[string match "Warning*" $line]} {
      set label ""
      if {[regexp {There (?:are|is) [0-9]+ (.*)\.$} $line -> what]} {
        foreach {pattern name} $check_names {
          if {[string first $pattern $what] >= 0} {
            set label $name
            break
          }
        }
      }
      if {$label eq ""} {
        lappend lines "check_setup warning not understood: $line"
        set pass 0
      }
    } elseif {[regexp {^\s+(\S+)} $line -> object] && $label ne ""} {
      if {[lsearch -exact $clock_outputs $object] < 0 ||
          [lsearch -exact {"unconstrained endpoints" "output ports without a delay"} $label] < 0} {
        dict incr counts $label
      }
    } elseif {[string trim $line] ne ""} {
      lappend lines "check_setup line not understood: $line"
      set pass 0
    }
  }
  close $handle
}
dict for {label count} $counts {
  lappend lines "$label: $count"
  if {$count > 0} { set pass 0 }
}

# Every clock port of the block has its clock: the core and out-of-band
# inputs a clock of their own, the forwarded out-of-band clock a generated
# clock. Register clock pins reached by no clock are counted apart from
# check_setup as well.
set missing {}
foreach name {clk fc_clk fc_rx_clk fc_tx_clk} {
  set port [get_ports -quiet $name]
  if {[llength $port] == 0} continue
  set found 0
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      if {[get_full_name $source] eq $name} { set found 1 }
    }
  }
  if {!$found} { lappend missing $name }
}
lappend lines [string trim "clock ports without a clock: [llength $missing] $missing"]
if {[llength $missing] > 0} { set pass 0 }
set clocked [dict create]
foreach clock [all_clocks] {
  foreach pin [all_registers -clock $clock -clock_pins] {
    dict set clocked [get_full_name $pin] 1
  }
}
set unclocked 0
foreach pin [all_registers -clock_pins] {
  if {![dict exists $clocked [get_full_name $pin]]} { incr unclocked }
}
lappend lines "register clock pins reached by no clock: $unclocked"
if {$unclocked > 0} { set pass 0 }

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
