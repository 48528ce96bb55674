# slow-corner setup timing of the synthesized netlist
set report $::env(REPORTS_DIR)/synth_timing.txt
file delete $report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# reset trees are not buffered before placement, so recovery checks and
# reset-to-data paths are left to the placed flow; the synchronizers and the
# inverters and buffers that mapping put on their trees are taken out of the
# timing graph so that the slew of one unbuffered net does not reach data paths
set_false_path -to [all_registers -async_pins]
set reset_tree [get_cells -quiet -hierarchical *rst_chain*]
set level $reset_tree
while {[llength $level] > 0} {
  set next {}
  foreach cell $level {
    foreach driver [get_pins -of_objects $cell -filter "direction == output"] {
      foreach load [get_pins -of_objects [get_nets -of_objects $driver] -filter "direction == input"] {
        set load_cell [get_cells -of_objects $load]
        if {[regexp {^(BUF|INV)} [get_property [get_lib_cells -of_objects $load_cell] name]]} {
          lappend next $load_cell
        }
      }
    }
  }
  lappend reset_tree {*}$next
  set level $next
}
if {[llength $reset_tree] > 0} {
  set_disable_timing $reset_tree
}

# fix slew and capacitance as the placed flow does, so that nets that
# mapping left weakly driven do not stand for logic depth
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

# worst endpoint of each unit of a top, lanes taken together
if {[string match azd_*_top $::env(DESIGN_NAME)]} {
  set worst [dict create]
  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }
  foreach pin [concat [all_registers -data_pins] [all_outputs]] {
    set name [get_full_name $pin]
    if {[lsearch -exact $clock_ports $name] >= 0} {
      continue
    }
    if {![regexp {^u_core\.(?:g_[a-z]+(?:\[[0-9]+\])?\.)?u_[A-Za-z0-9_]+} $name unit]} {
      set unit top
    }
    regsub -all {\[[0-9]+\]} $unit {[*]} unit
    set slack [get_property $pin slack_max]
    if {$slack eq "INF" || $slack eq ""} {
      continue
    }
    if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
      dict set worst $unit [list $slack $pin]
    }
  }
  set out [open $report a]
  puts $out "\nWorst setup slack per unit (endpoint unit, slack in ps, start and end)"
  foreach unit [lsort [dict keys $worst]] {
    lassign [dict get $worst $unit] slack pin
    set path [lindex [find_timing_paths -to $pin -path_delay max] 0]
    set start -
    if {$path ne ""} {
      set start [get_full_name [get_property $path startpoint]]
    }
    puts $out [format "%-36s %8.0f  %s -> %s" $unit $slack $start [get_full_name $pin]]
  }
  close $out
}
