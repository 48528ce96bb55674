# Constraint coverage of the loaded design: OpenSTA's check_setup with every
# check, each count returned as a line, and a warning that is not read here
# fails. The forwarded out-of-band clock leaves as an output port with no
# delay of its own, because it is the reference of the delays of the pins it
# forwards, so the port of a generated clock is left out of the counts, and
# so are the endpoints in exempt, each an exception with its reason where it
# is set. Returns the lines and 1 when every count is 0.
proc constraint_checks {checks_file {exempt {}}} {
  set lines {}
  set pass 1
  set exempt_names [dict create]
  foreach name $exempt {
    dict set exempt_names $name 1
  }
  set exempt $exempt_names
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
        set port_exempt [expr {[lsearch -exact $clock_outputs $object] >= 0 &&
          [lsearch -exact {"unconstrained endpoints" "output ports without a delay"} $label] >= 0}]
        set endpoint_exempt [expr {[dict exists $exempt $object] &&
          $label eq "unconstrained endpoints"}]
        if {!$port_exempt && !$endpoint_exempt} {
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

  # every clock port of the block has its clock: the core and out-of-band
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
  return [list $lines $pass]
}
