# slow-corner setup and recovery and fast-corner removal timing of the
# synthesized netlist; the verdict is the last line of the report
set report $::env(REPORTS_DIR)/synth_timing.txt
file delete $report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The raw reset inputs reach only the asynchronous pins of the reset
# synchronizers, whose first flip-flop may go metastable by design and whose
# output is released on the clock, so those pins are the one exception. A
# register is taken as a stage of a synchronizer when a reset port clears it
# and its data input is a constant (the first stage, an azd_reset_sync
# instance) or a stage found before. Every other register that a reset port
# clears stays timed from the port.
set reset_ports {}
foreach port [all_inputs] {
  if {[string match *rst_n [get_full_name $port]]} {
    lappend reset_ports $port
  }
}
set cleared [dict create]
if {[llength $reset_ports] > 0} {
  foreach pin [get_fanout -from $reset_ports -endpoints_only -flat] {
    if {[lsearch -exact {RESETN SETN} [get_property $pin lib_pin_name]] >= 0} {
      dict set cleared [get_full_name [get_cells -of_objects $pin]] $pin
    }
  }
}
set stages [dict create]
set grown 1
while {$grown} {
  set grown 0
  dict for {name pin} $cleared {
    if {[dict exists $stages $name]} continue
    set data [get_pins -of_objects [get_cells $name] -filter "lib_pin_name == D"]
    set starts [get_fanin -to $data -startpoints_only -flat]
    set constant [expr {[llength $starts] == 1 &&
      [get_full_name [lindex $starts 0]] eq [get_full_name $data]}]
    set chained [expr {[llength $starts] > 0}]
    foreach start $starts {
      if {[get_property $start lib_pin_name] ne "CLK" ||
          ![dict exists $stages [get_full_name [get_cells -of_objects $start]]]} {
        set chained 0
      }
    }
    if {($constant && [string match *reset_sync* $name]) || $chained} {
      dict set stages $name $pin
      set grown 1
    }
  }
}
set sync_async [dict values $stages]
if {[string match azd_*_top $::env(DESIGN_NAME)] && [llength $sync_async] == 0} {
  error "no reset synchronizer found"
}
if {[llength $sync_async] > 0} {
  set_false_path -to $sync_async
}

# Every other reset is timed: recovery and removal at each asynchronous
# pin, and reset to data and output paths. Each reset tree is built as a
# balanced buffer tree, which repair_design then sizes as it fixes slew and
# capacitance. It stands for the tree that placement builds, without wire.
source [file join [file dirname [file normalize [info script]]] reset_tree.tcl]
set stage_cells {}
foreach pin $sync_async {
  lappend stage_cells [get_cells -of_objects $pin]
}
set tree_buffers 0
if {[llength $stage_cells] > 0} {
  set tree_buffers [buffer_reset_trees $stage_cells 16 BUFx4_ASAP7_75t_R]
}
repair_design

set wc [sta::find_scene WC]
set bc [sta::find_scene BC]
set wns [expr {[sta::worst_slack_scene $wc max] * 1e12}]
set tns [expr {[sta::total_negative_slack_scene_cmd $wc max] * 1e12}]

set exempt [dict create]
foreach pin $sync_async {
  dict set exempt [get_full_name $pin] 1
}
set async_pins {}
set async_set [dict create]
foreach pin [all_registers -async_pins] {
  set name [get_full_name $pin]
  if {![dict exists $exempt $name]} {
    lappend async_pins $pin
    dict set async_set $name 1
  }
}
proc worst_path_slack {pins delay scene} {
  set path [lindex [find_timing_paths -to $pins -path_delay $delay -scenes $scene \
    -sort_by_slack -group_path_count 1] 0]
  if {$path eq ""} {
    error "no $delay path to the asynchronous pins at $scene"
  }
  return [get_property $path slack]
}
set recovery [worst_path_slack $async_pins max WC]
set removal [worst_path_slack $async_pins min BC]

set summary [format "%s: worst setup slack %.0f ps, total negative slack %.0f ps\
  at the slow corner, recovery included; worst recovery slack %.0f ps at the\
  slow corner, worst removal slack %.0f ps at the fast corner; %d reset tree\
  buffers" $::env(DESIGN_NAME) $wns $tns $recovery $removal $tree_buffers]

set out [open $report w]
puts $out $summary
close $out
report_checks -scenes WC -path_delay max -format summary -group_path_count 20 \
  >> $report
report_checks -scenes WC -path_delay max -fields {fanout cap slew} \
  -group_path_count 3 >> $report
report_checks -scenes WC -path_delay max -to $async_pins -fields {fanout cap slew} \
  >> $report
report_checks -scenes BC -path_delay min -to $async_pins -format summary \
  -group_path_count 5 >> $report
puts $summary

# constraint coverage, the synchronizer pins above exempted
source [file join [file dirname [file normalize [info script]]] checks.tcl]
lassign [constraint_checks $::env(REPORTS_DIR)/synth_checks.txt [dict keys $exempt]] \
  check_lines check_pass
set pass [expr {$check_pass && $wns >= 0 && $recovery >= 0 && $removal >= 0}]

# worst endpoint of each unit of a top, lanes taken together
if {[string match azd_*_top $::env(DESIGN_NAME)]} {
  set worst [dict create]
  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }
  set worst_recovery [dict create]
  foreach pin [concat [all_registers -data_pins] [all_outputs] $async_pins] {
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
    set table worst
    if {[dict exists $async_set $name]} {
      set table worst_recovery
    }
    if {![dict exists [set $table] $unit] ||
        $slack < [lindex [dict get [set $table] $unit] 0]} {
      dict set $table $unit [list $slack $pin]
    }
  }
  set out [open $report a]
  foreach {table title} {
    worst "Worst setup slack per unit, data pins and outputs"
    worst_recovery "Worst recovery slack per unit"
  } {
    puts $out "\n$title (endpoint unit, slack in ps at the worse corner, start and end)"
    foreach unit [lsort [dict keys [set $table]]] {
      lassign [dict get [set $table] $unit] slack pin
      set path [lindex [find_timing_paths -to $pin -path_delay max -scenes WC] 0]
      set start -
      if {$path ne ""} {
        set start [get_full_name [get_property $path startpoint]]
      }
      puts $out [format "%-36s %8.0f  %s -> %s" $unit $slack $start [get_full_name $pin]]
    }
  }
  close $out
}

set out [open $report a]
puts $out "\n[join $check_lines "\n"]"
puts $out "$::env(DESIGN_NAME) [expr {$pass ? {PASS} : {FAIL}}]"
close $out
puts [join $check_lines "\n"]
puts "$::env(DESIGN_NAME) [expr {$pass ? {PASS} : {FAIL}}]"
