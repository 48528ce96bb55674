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

create_clock -name core_clk -period $clk_period [get_ports clk]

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

# out-of-band flow control (C2C): the 90 MHz fc_clk is forwarded as FC_CLK
# and the far side's FC_CLK is received, each carrying two bits per period
if {[llength [get_ports -quiet fc_clk]] > 0} {
  create_clock -name fc_clk -period $fc_period [get_ports fc_clk]
  create_clock -name fc_rx_clk -period $fc_period [get_ports fc_rx_clk]
  create_generated_clock -name fc_tx_clk -source [get_ports fc_clk] \
    -divide_by 1 [get_ports fc_tx_clk]

  # Every signal between the core and an out-of-band domain passes an azd_sync
  # chain or the data register of an azd_sync_handshake. Hold checks across
  # them mean nothing and are dropped. Setup is bounded by a maximum delay
  # without clock latency on each crossing instead, so that no bus is left
  # free to wander. The two out-of-band domains share no path.
  set core_group [get_clocks core_clk]
  set fc_tx_group [get_clocks {fc_clk fc_tx_clk}]
  set fc_rx_group [get_clocks fc_rx_clk]
  set_clock_groups -asynchronous -group $fc_tx_group -group $fc_rx_group
  set_false_path -hold -from $core_group -to [concat $fc_tx_group $fc_rx_group]
  set_false_path -hold -from [concat $fc_tx_group $fc_rx_group] -to $core_group

  # Core states into fc_clk, one synchronizer per state, and the core reset
  # into its fc_clk synchronizer. The states are taken as independent bits,
  # which holds only while they reach their synchronizers within one fc_clk
  # period of each other, so the bus is held to one core period.
  set_max_delay -ignore_clock_latency -from $core_group -to $fc_tx_group \
    $clk_period

  # Result handshake from fc_rx_clk: the data register and the request are
  # launched by the same edge, and the data is captured two core clocks after
  # the request is synchronized. One core period keeps the data ahead of the
  # request with margin. The receive-domain reset into its core synchronizer
  # is bounded the same way.
  set_max_delay -ignore_clock_latency -from $fc_rx_group -to $core_group \
    $clk_period

  # Handshake acknowledge back into fc_rx_clk, a single synchronized bit,
  # bounded so that the handshake turns within its documented time.
  set_max_delay -ignore_clock_latency -from $core_group -to $fc_rx_group \
    $clk_period

  # FC_DATA and FC_SYNC change after an FC_CLK edge and are sampled on the
  # next one. The board may skew them against FC_CLK by 250 ps and the far
  # flip-flop needs 50 ps either side, so outputs change at least 300 ps after
  # the forwarded edge. Inputs arrive at least 50 ps and at most a quarter of
  # the half period after the received edge.
  set fc_skew 250
  set fc_margin 50
  set fc_in_max [expr {0.25 * $fc_period / 2}]
  set fc_rx_data [get_ports {fc_rx_data fc_rx_sync}]
  set fc_tx_data [get_ports {fc_tx_data fc_tx_sync}]
  foreach edge {{} -clock_fall} {
    set_input_delay -max $fc_in_max -clock fc_rx_clk {*}$edge -add_delay $fc_rx_data
    set_input_delay -min $fc_margin -clock fc_rx_clk {*}$edge -add_delay $fc_rx_data
    set_output_delay -max [expr {$fc_skew + $fc_margin}] -clock fc_tx_clk {*}$edge \
      -add_delay $fc_tx_data
    set_output_delay -min [expr {-$fc_skew - $fc_margin}] -clock fc_tx_clk {*}$edge \
      -add_delay $fc_tx_data
  }

  # Domain resets are released through their own reset synchronizers. The
  # receive-domain reset is also sampled by a synchronizer on the core clock,
  # which the maximum delay from fc_rx_clk above covers.
  set_input_delay -max $io_max -clock fc_clk [get_ports fc_rst_n]
  set_input_delay -min $in_min -clock fc_clk [get_ports fc_rst_n]
  set_input_delay -max $io_max -clock fc_rx_clk [get_ports fc_rx_rst_n]
  set_input_delay -min $in_min -clock fc_rx_clk [get_ports fc_rx_rst_n]

  set fc_in_names {fc_rx_data fc_rx_sync fc_rst_n fc_rx_rst_n}
  set fc_out_names {fc_tx_clk fc_tx_data fc_tx_sync}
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
