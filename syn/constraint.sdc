# Cretonne-TAM timing constraints (ASAP7 times in picoseconds)

set net_period 1667
set tp_period 3333
set tck_period 20000
set core_period 1667
set io_fraction 0.2
set chans 16
set commons 64

# Clocks
create_clock -name net_clk -period $net_period [get_ports net_clk_i]
create_clock -name tp_clk -period $tp_period [get_ports tp_clk_i]
create_clock -name tck -period $tck_period [get_ports tck_i]
set core_ports [get_ports core_clk_i*]
set num_ep [llength [get_ports core_clk_i*]]
set core_clocks {}
for {set ep 0} {$ep < $num_ep} {incr ep} {
  create_clock -name core_clk_$ep -period $core_period [get_ports "core_clk_i\[$ep\]"]
  lappend core_clocks core_clk_$ep
}

# Every clock is asynchronous to every other
set groups [list -group net_clk -group tp_clk -group tck]
foreach clock $core_clocks {
  lappend groups -group $clock
}
set_clock_groups -asynchronous {*}$groups

# Apply minimum and maximum delays to a port group
proc port_delays {clock period ports direction} {
  set max [expr {$period * $::io_fraction}]
  set min [expr {$period * 0.05}]
  if {$direction eq "in"} {
    set_input_delay -clock $clock -max $max $ports
    set_input_delay -clock $clock -min $min $ports
  } else {
    set_output_delay -clock $clock -max $max $ports
    set_output_delay -clock $clock -min [expr {-$min}] $ports
  }
}

# Tester and JTAG ports
port_delays tp_clk $tp_period [get_ports {tp_valid_i tp_data_i*}] in
port_delays tp_clk $tp_period [get_ports {tp_stop_o tp_out_valid_o tp_out_data_o*}] out
port_delays tck $tck_period [get_ports {tms_i tdi_i}] in
port_delays tck $tck_period [get_ports {tdo_o tdo_en_o}] out

# Endpoint ports, each on its own core clock
for {set ep 0} {$ep < $num_ep} {incr ep} {
  set clock core_clk_$ep
  set inputs [get_ports "cc_ack_i\[$ep\] wso_i\[$ep\]"]
  set outputs [get_ports "scan_en_o\[$ep\] cc_req_o\[$ep\] wrck_o\[$ep\] wrstn_o\[$ep\] select_wir_o\[$ep\] shift_wr_o\[$ep\] capture_wr_o\[$ep\] update_wr_o\[$ep\] transfer_dr_o\[$ep\] wsi_o\[$ep\]"]
  for {set bit 0} {$bit < $chans} {incr bit} {
    set index [expr {$ep * $chans + $bit}]
    lappend inputs [get_ports "scan_out_i\[$index\]"]
    lappend outputs [get_ports "scan_in_o\[$index\]"]
  }
  for {set bit 0} {$bit < 2} {incr bit} {
    lappend outputs [get_ports "cc_pulses_o\[[expr {$ep * 2 + $bit}]\]"]
  }
  for {set bit 0} {$bit < $commons} {incr bit} {
    lappend outputs [get_ports "common_o\[[expr {$ep * $commons + $bit}]\]"]
  }
  port_delays $clock $core_period $inputs in
  port_delays $clock $core_period $outputs out
}

# Resets and the test mode pin are asynchronous or static; every reset enters through a synchronizer
set_false_path -from [get_ports {net_rst_ni tp_rst_ni trst_ni core_rst_ni* test_mode_i}]

# The gated scan clock leaves as a clock, timed by the core's own clock tree
set_false_path -to [get_ports scan_clk_o*]
