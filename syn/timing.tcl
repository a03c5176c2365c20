# Static timing of the synthesized netlist

set netlist $::env(NETLIST)
set sdc $::env(SDC_FILE)
set top $::env(DESIGN_NAME)
set report_dir $::env(REPORT_DIR)

# Quiet the known library warnings
suppress_msg 1111 1212

# Read both corners
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# Resets are not buffered before placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

# Group the clocks as the constraints do
set groups [list net_clk tp_clk tck core_clk_*]

# Find the worst path into a clock group
proc worst_path {pattern corner delay} {
  set clocks [get_clocks -quiet $pattern]
  if {[llength $clocks] == 0} {
    return [list none -]
  }
  set worst ""
  set endpoint "-"
  foreach path [find_timing_paths -path_delay $delay -corner $corner -to $clocks \
                  -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
      set endpoint [get_full_name [get_property $path endpoint]]
    }
  }
  if {$worst eq ""} {
    return [list unconstrained -]
  }
  return [list [format "%.1f" $worst] $endpoint]
}

# Print the worst slack per group
puts [format "%-12s %-6s %-6s %12s  %s" "clock" "corner" "check" "slack (ps)" "endpoint"]
foreach group $groups {
  foreach {corner check delay} {WC setup max BC hold min} {
    lassign [worst_path $group $corner $delay] slack endpoint
    puts [format "%-12s %-6s %-6s %12s  %s" $group $corner $check $slack $endpoint]
  }
}

# Write the worst paths of every group
close [open $report_dir/paths.rpt w]
foreach group $groups {
  set clocks [get_clocks -quiet $group]
  if {[llength $clocks] == 0} {
    continue
  }
  report_checks -path_delay max -corner WC -to $clocks -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 >> $report_dir/paths.rpt
  report_checks -path_delay min -corner BC -to $clocks -group_path_count 5 -endpoint_path_count 1 \
    -digits 1 >> $report_dir/paths.rpt
}
check_setup -verbose >> $report_dir/paths.rpt
puts "paths written to $report_dir/paths.rpt"
