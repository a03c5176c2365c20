# Cretonne-TAM timing constraints (ASAP7 times in picoseconds)

set net_period 1667
set tp_period 3333
set tck_period 20000
set core_period 1667
set io_fraction 0.2
set chans 16
set commons 64

# The external hold window is the same on every port, except the network inputs of a unit, which
# are timed from the neighbour's launch further down. It comes from the neighbour's clock to
# output time and the clock skew, not from the period, so a slow clock such as TCK does not ask
# for a nanosecond of hold.
set io_hold [expr {$net_period * 0.05}]

# Serve the whole block and its units, whose network clock may be named clk_i
set net_port [get_ports -quiet net_clk_i]
if {[llength $net_port] == 0} {
  set net_port [get_ports clk_i]
}
create_clock -name net_clk -period $net_period $net_port
if {[llength [get_ports -quiet tp_clk_i]] > 0} {
  create_clock -name tp_clk -period $tp_period [get_ports tp_clk_i]
}
if {[llength [get_ports -quiet tck_i]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck_i]
}

# One core clock per endpoint, or a lone endpoint's scalar ports
set lone_endpoint [expr {[llength [get_ports -quiet {core_clk_i[0]}]] == 0}]
set num_ep [llength [get_ports -quiet core_clk_i*]]

proc ep_port {name ep width bit} {
  if {$::lone_endpoint && $width == 1} {
    return [get_ports $name]
  }
  if {$::lone_endpoint} {
    return [get_ports "$name\[$bit\]"]
  }
  return [get_ports "$name\[[expr {$ep * $width + $bit}]\]"]
}

for {set ep 0} {$ep < $num_ep} {incr ep} {
  create_clock -name core_clk_$ep -period $core_period [ep_port core_clk_i $ep 1 0]
}

# Apply minimum and maximum delays to a port group, and note which ports have them
set timed_ports [dict create]

proc port_delays {clock period ports direction} {
  if {[llength $ports] == 0} {
    return
  }
  set max [expr {$period * $::io_fraction}]
  set min $::io_hold
  if {$direction eq "in"} {
    set_input_delay -clock $clock -max $max $ports
    set_input_delay -clock $clock -min $min $ports
  } else {
    set_output_delay -clock $clock -max $max $ports
    set_output_delay -clock $clock -min [expr {-$min}] $ports
  }
  foreach port $ports {
    dict set ::timed_ports [get_full_name $port] 1
  }
}

# Tester and JTAG ports
port_delays tp_clk $tp_period [get_ports -quiet {tp_valid_i tp_data_i*}] in
port_delays tp_clk $tp_period [get_ports -quiet {tp_stop_o tp_out_valid_o tp_out_data_o*}] out
port_delays tck $tck_period [get_ports -quiet {tms_i tdi_i}] in
port_delays tck $tck_period [get_ports -quiet {tdo_o tdo_en_o net_srst_o}] out

# Endpoint ports, each on its own core clock
set single_inputs {core_rst_ni cc_ack_i wso_i}
set single_outputs {scan_en_o scan_clk_o cc_req_o wrck_o wrstn_o select_wir_o shift_wr_o capture_wr_o
  update_wr_o transfer_dr_o wsi_o}
for {set ep 0} {$ep < $num_ep} {incr ep} {
  set inputs {}
  set outputs {}
  foreach name $single_inputs {
    lappend inputs [ep_port $name $ep 1 0]
  }
  foreach name $single_outputs {
    lappend outputs [ep_port $name $ep 1 0]
  }
  for {set bit 0} {$bit < $chans} {incr bit} {
    lappend inputs [ep_port scan_out_i $ep $chans $bit]
    lappend outputs [ep_port scan_in_o $ep $chans $bit]
  }
  for {set bit 0} {$bit < 2} {incr bit} {
    lappend outputs [ep_port cc_pulses_o $ep 2 $bit]
  }
  for {set bit 0} {$bit < $commons} {incr bit} {
    lappend outputs [ep_port common_o $ep $commons $bit]
  }
  port_delays core_clk_$ep $core_period $inputs in
  port_delays core_clk_$ep $core_period $outputs out
}

# Resets and the test mode pin
port_delays net_clk $net_period \
  [get_ports -quiet {net_rst_ni rst_ni reg_rst_ni axi_rst_ni test_mode_i}] in
port_delays tp_clk $tp_period [get_ports -quiet tp_rst_ni] in
port_delays tck $tck_period [get_ports -quiet trst_ni] in

# Resets assert asynchronously and release through ctm_reset_sync, and the test mode pin is static,
# so none of them is timed from its port. In a unit run the release comes from a synchronizer
# outside the unit, and its recovery and removal at the unit's flops are not checked.
set static_ports [get_ports -quiet {net_rst_ni tp_rst_ni trst_ni rst_ni reg_rst_ni axi_rst_ni core_rst_ni*
  test_mode_i}]
if {[llength $static_ports] > 0} {
  set_false_path -from $static_ports
}

# Time the functional mode. Scan test of the block itself runs slower, and test_mode_i otherwise
# opens the reset synchronizers' bypass as a path from every reset into the logic.
set test_mode [get_ports -quiet test_mode_i]
if {[llength $test_mode] > 0} {
  set_case_analysis 0 $test_mode
}

# The gated scan clock leaves as a clock, timed by the core's own clock tree
set scan_clocks [get_ports -quiet scan_clk_o*]
if {[llength $scan_clocks] > 0} {
  set_false_path -to $scan_clocks
}

# A unit's remaining ports face the network side of its neighbours
set unit_inputs {}
set unit_outputs {}
foreach port [all_inputs -no_clocks] {
  if {![dict exists $timed_ports [get_full_name $port]]} {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  if {![dict exists $timed_ports [get_full_name $port]]} {
    lappend unit_outputs $port
  }
}
port_delays net_clk $net_period $unit_inputs in
port_delays net_clk $net_period $unit_outputs out

# Time the unit's network inputs from the neighbour's real launch. In the block one balanced tree
# clocks both units, so the neighbour launches at the latency of this unit's ungated network flops
# plus its own clock-to-port delay, which is at least net_launch_min. Against the ideal clock, the
# minimum delay left the storage rows, which sit one clock gate deeper than any launch, short by
# the whole tree latency, and hold repair ran past the flow's buffer limit. net_launch_min is the
# shortest clock-to-port delay of the network outputs at the fast corner in the placed fab_hop
# layout (11.8 ps at next_fwd_o), and every routed unit reports its own figure against it.
set net_launch_min 11

proc ungated_clock_pin {clock} {
  foreach pin [all_registers -clock $clock -clock_pins] {
    set gated 0
    foreach cell [get_fanin -to $pin -flat -only_cells] {
      if {[string match ICG* [get_property $cell ref_name]]} {
        set gated 1
        break
      }
    }
    if {!$gated} {
      return $pin
    }
  }
  return {}
}

set launch_pin [ungated_clock_pin net_clk]
if {[llength $unit_inputs] > 0 && [llength $launch_pin] == 0} {
  error "no ungated network clock flop to time the network inputs from"
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock net_clk -reference_pin $launch_pin \
    -max [expr {$net_period * $io_fraction}] $unit_inputs
  set_input_delay -clock net_clk -reference_pin $launch_pin -min $net_launch_min $unit_inputs
}

# Clock domain crossings
#
# The clocks are asynchronous, so a crossing has no clock relationship to time. Each one is given
# a maximum datapath delay instead. OpenSTA has no -datapath_only option, and -ignore_clock_latency
# is its equivalent. Every crossing has the network clock on one side, which is the fastest clock
# with the core clocks, so one bound of the shorter period serves all of them.
set cdc_bound [expr {min($net_period, $core_period)}]
set sync_inputs [get_pins -quiet -hierarchical *meta_q*/D]
set fifo_storage [get_cells -quiet -hierarchical *u_fifo_mem*row_q*]

# Gray pointers, Gray counters and levels into a two-flop synchronizer. The bound is no longer than
# either period, so two bits of a Gray code never arrive more than one sampling edge apart and the
# synchronizer sees at most one bit in flight. OpenSTA has no bus skew check, so this maximum delay
# with a zero minimum is what bounds the skew.
if {[llength $sync_inputs] > 0} {
  set_max_delay -ignore_clock_latency -to $sync_inputs $cdc_bound
  set_false_path -hold -to $sync_inputs
}

# Asynchronous FIFO data, written in one domain and read in the other. The read side uses an entry
# only after its write pointer has passed two synchronizer flops, so data that settles within the
# bound is stable for at least one read period before it is read.
if {[llength $fifo_storage] > 0} {
  set_max_delay -ignore_clock_latency -from $fifo_storage $cdc_bound
  set_false_path -hold -from $fifo_storage
}

# Reset pins of the reset synchronizers. A FIFO's synchronizers and the endpoint's flush
# synchronizer are cleared at once by a reset or flush from the other domain and released through
# their own two flops, so the path into the reset pin is a crossing like the others and gets the
# same bound, with no removal check.
set reset_sync_pins [get_pins -quiet -hierarchical {*reset_sync.meta_q*/RESETN
  *reset_sync.sync_q*/RESETN *flush_hard_sync.meta_q*/RESETN *flush_hard_sync.sync_q*/RESETN}]
if {[llength $reset_sync_pins] > 0} {
  set_max_delay -ignore_clock_latency -to $reset_sync_pins $cdc_bound
  set_false_path -hold -to $reset_sync_pins
}
