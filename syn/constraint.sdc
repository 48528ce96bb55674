# core clock 360 MHz and out-of-band clock 90 MHz (ASAP7 times in ps),
# each period rounded down so that no clock is slower than its requirement
set clk_period 2777.77
set fc_period 11111.11

# Every port faces a flip-flop of the neighbouring block on the same clock.
# The far side may spend 30% of the cycle (clock-to-output, wire and a gate
# or two), so a path entering or leaving this block keeps 70% of the cycle.
# The minimum input delay is a fast-corner clock-to-output (about 40 ps),
# and the minimum output delay assumes a receiving flip-flop with no hold
# requirement of its own.
set io_max [expr {0.3 * $clk_period}]
set in_min 40
set out_min 0

proc has_port {name} {
  return [expr {[llength [get_ports -quiet $name]] > 0}]
}

# A block without a clk port (the out-of-band transmitter) takes its core
# inputs from core flip-flops, timed against a virtual core clock.
if {[has_port clk]} {
  create_clock -name core_clk -period $clk_period [get_ports clk]
} else {
  create_clock -name core_clk -period $clk_period
}

proc ports_except {ports names} {
  set kept {}
  foreach port $ports {
    if {[lsearch -exact $names [get_name $port]] < 0} {
      lappend kept $port
    }
  }
  return $kept
}

set fc_in_names {}
set fc_out_names {}

# Out-of-band flow control (C2C). The 90 MHz fc_clk is forwarded as FC_CLK
# and the far side's FC_CLK is received, each carrying two bits per period.
# Each clock and the delays of the pins timed against it are keyed on the
# clock's own port, so a unit with only one of the domains is timed in it.
set fc_tx_clocks {}
set fc_rx_clocks {}
if {[has_port fc_clk]} {
  create_clock -name fc_clk -period $fc_period [get_ports fc_clk]
  lappend fc_tx_clocks fc_clk
}
if {[has_port fc_tx_clk] && [has_port fc_clk]} {
  create_generated_clock -name fc_tx_clk -source [get_ports fc_clk] \
    -divide_by 1 [get_ports fc_tx_clk]
  lappend fc_tx_clocks fc_tx_clk
  lappend fc_out_names fc_tx_clk
}
if {[has_port fc_rx_clk]} {
  create_clock -name fc_rx_clk -period $fc_period [get_ports fc_rx_clk]
  lappend fc_rx_clocks fc_rx_clk
}

# Every signal between the core and an out-of-band domain passes an azd_sync
# chain or the data register of an azd_sync_handshake. Hold checks across
# them mean nothing and are dropped. Setup is bounded by a maximum delay
# without clock latency on each crossing instead, so that no bus is left
# free to wander. The two out-of-band domains share no path.
#
# Core states into fc_clk, one synchronizer per state, and the core reset
# into its fc_clk synchronizer, are taken as independent bits, which holds
# only while they reach their synchronizers within one fc_clk period of each
# other, so the bus is held to one core period. In the result handshake from
# fc_rx_clk the data register and the request are launched by the same edge,
# and the data is captured two core clocks after the request is synchronized,
# so one core period keeps the data ahead of the request with margin. The
# receive-domain reset flag into its core synchronizer and the acknowledge
# back into fc_rx_clk are bounded the same way.
set core_clocks [get_clocks -quiet core_clk]
set fc_clocks [concat $fc_tx_clocks $fc_rx_clocks]
if {[llength $fc_tx_clocks] > 0 && [llength $fc_rx_clocks] > 0} {
  set_clock_groups -asynchronous -group [get_clocks $fc_tx_clocks] \
    -group [get_clocks $fc_rx_clocks]
}
if {[llength $core_clocks] > 0 && [llength $fc_clocks] > 0} {
  set_false_path -hold -from $core_clocks -to [get_clocks $fc_clocks]
  set_false_path -hold -from [get_clocks $fc_clocks] -to $core_clocks
  set_max_delay -ignore_clock_latency -from $core_clocks \
    -to [get_clocks $fc_clocks] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks $fc_clocks] \
    -to $core_clocks $clk_period
}

# FC_DATA and FC_SYNC pin budget, one for both halves of a pair of adapters.
# The transmitter changes them within a launch window after each edge of
# FC_CLK at its pins, and the board skews each against FC_CLK by at most
# fc_skew either way. The receiver samples each bit on the edge that follows
# its launch, and is timed for changes anywhere in the launch window widened
# by the skew and by a sampling margin on each side. Two adapters that each
# meet these constraints therefore keep that margin when joined.
set fc_launch_min 125
set fc_launch_max 1300
set fc_skew 50
set fc_margin 25
set fc_half [expr {$fc_period / 2.0}]
set fc_in_min [expr {$fc_launch_min - $fc_skew - $fc_margin}]
set fc_in_max [expr {$fc_launch_max + $fc_skew + $fc_margin}]
if {$fc_in_min < 0 || $fc_in_max >= $fc_half} {
  error "out-of-band pin budget does not fit in half an fc_clk period"
}
if {[has_port fc_rx_clk]} {
  set fc_rx_data [get_ports -quiet {fc_rx_data fc_rx_sync}]
  if {[llength $fc_rx_data] > 0} {
    foreach edge {{} -clock_fall} {
      set_input_delay -max $fc_in_max -clock fc_rx_clk {*}$edge -add_delay \
        $fc_rx_data
      set_input_delay -min $fc_in_min -clock fc_rx_clk {*}$edge -add_delay \
        $fc_rx_data
    }
  }
  lappend fc_in_names fc_rx_data fc_rx_sync
}

# The output delays are relative to the capturing edge, half a period after
# the launching one for the maximum and the launching edge itself for the
# minimum.
if {[has_port fc_tx_clk] && [has_port fc_clk]} {
  set fc_tx_data [get_ports -quiet {fc_tx_data fc_tx_sync}]
  if {[llength $fc_tx_data] > 0} {
    foreach edge {{} -clock_fall} {
      set_output_delay -max [expr {$fc_half - $fc_launch_max}] -clock fc_tx_clk \
        {*}$edge -add_delay $fc_tx_data
      set_output_delay -min [expr {-$fc_launch_min}] -clock fc_tx_clk {*}$edge \
        -add_delay $fc_tx_data
    }
  }
  lappend fc_out_names fc_tx_data fc_tx_sync
}

# Domain resets are released through their own reset synchronizers. The core
# sees a receive-domain reset through a flag register that the domain's reset
# synchronizer clears, sampled by a synchronizer on the core clock, which the
# maximum delay from fc_rx_clk above covers.
if {[has_port fc_clk] && [has_port fc_rst_n]} {
  set_input_delay -max $io_max -clock fc_clk [get_ports fc_rst_n]
  set_input_delay -min $in_min -clock fc_clk [get_ports fc_rst_n]
  lappend fc_in_names fc_rst_n
}
if {[has_port fc_rx_clk] && [has_port fc_rx_rst_n]} {
  set_input_delay -max $io_max -clock fc_rx_clk [get_ports fc_rx_rst_n]
  set_input_delay -min $in_min -clock fc_rx_clk [get_ports fc_rx_rst_n]
  lappend fc_in_names fc_rx_rst_n
}

# Core port delays are taken from the clock at one of this block's own
# flip-flops, because the neighbour sits on the same balanced clock tree.
# Without this, every input would be short by the whole insertion delay in
# the hold check and every output long by it in the setup check.
set core_ref [lindex [all_registers -clock core_clk -clock_pins] 0]
set ref_opt [expr {$core_ref eq "" ? {} : [list -reference_pin $core_ref]}]
set core_in [ports_except [all_inputs -no_clocks] $fc_in_names]
set core_out [ports_except [all_outputs] $fc_out_names]
set_input_delay -max $io_max -clock core_clk {*}$ref_opt $core_in
set_input_delay -min $in_min -clock core_clk {*}$ref_opt $core_in
set_output_delay -max $io_max -clock core_clk {*}$ref_opt $core_out
set_output_delay -min $out_min -clock core_clk {*}$ref_opt $core_out
