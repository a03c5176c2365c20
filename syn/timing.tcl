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

# Read a routed database with its parasitics, or a synthesized netlist. Resets are not buffered
# before placement, so only data pins are timed there.
set routed [info exists ::env(ODB_FILE)]
if {$routed} {
  read_db $::env(ODB_FILE)
  read_sdc $sdc
  foreach corner {WC BC} {
    read_spef -corner $corner $::env(SPEF_FILE)
  }
  set_propagated_clock [all_clocks]
} else {
  read_verilog $netlist
  link_design $top
  read_sdc $sdc
  set sta_recovery_removal_checks_enabled 0
}

# Count the logic cells and the signal nets without wires of a routed database
if {$routed} {
  set block [ord::get_db_block]
  set cells 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master getType] eq "CORE" && ![string match -nocase *decap* [$master getName]]} {
      incr cells
    }
  }
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts "cells $cells"
  puts "unrouted nets $unrouted"

  # Report the core area and the share of it that cells and macros take, fill cells left out
  set microns [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / ($microns * $microns)}]
  set used 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller]} {
      continue
    }
    set used [expr {$used + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
  }
  puts [format "core area %.1f um2" $core_area]
  puts [format "utilization %.1f %%" [expr {100.0 * $used / $core_area}]]
}

# List the clocks that clock a flop here, so a root with blackboxed endpoints skips their clocks
set clocks {}
foreach clock [all_clocks] {
  if {[llength [all_registers -clock $clock]] > 0} {
    lappend clocks [get_name $clock]
  }
}

# Find the worst in-domain slack among paths
proc worst_slack {paths} {
  set worst ""
  foreach path $paths {
    if {[$path is_path_delay]} {
      continue
    }
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return [expr {$worst eq "" ? "-" : [format "%.1f" $worst]}]
}

# Find the worst in-domain slack into a clock group, over every path and between flops only
proc worst_in_domain {pattern corner delay} {
  set clocks [get_clocks -quiet $pattern]
  if {[llength $clocks] == 0} {
    return [list none none]
  }
  set all [worst_slack [find_timing_paths -path_delay $delay -corner $corner -to $clocks \
                          -group_path_count 50 -endpoint_path_count 1]]
  set captures [all_registers -data_pins -clock $clocks]
  if {[llength $captures] == 0} {
    return [list $all -]
  }
  set internal [worst_slack [find_timing_paths -path_delay $delay -corner $corner \
                               -from [all_registers -clock_pins] -to $captures \
                               -group_path_count 50 -endpoint_path_count 1]]
  return [list $all $internal]
}

# Print the worst slack per clock group and corner
set groups [list net_clk tp_clk tck core_clk_*]
puts [format "%-12s %-6s %-6s %14s %14s" clock corner check "slack (ps)" "flop to flop"]
foreach group $groups {
  if {[llength [get_clocks -quiet $group]] == 0} {
    continue
  }
  foreach corner {WC BC} {
    foreach {check delay} {setup max hold min} {
      lassign [worst_in_domain $group $corner $delay] all internal
      puts [format "%-12s %-6s %-6s %14s %14s" $group $corner $check $all $internal]
    }
  }
}

# Check every crossing between two clocks: each must carry a maximum delay, none may be timed
# as a synchronous path
foreach corner {WC BC} {
  set constrained 0
  set worst ""
  set unexpected {}
  foreach launch $clocks {
    foreach capture $clocks {
      if {$launch eq $capture} {
        continue
      }
      foreach path [find_timing_paths -path_delay max -corner $corner -from [get_clocks $launch] \
                      -to [get_clocks $capture] -group_path_count 1000000 -endpoint_path_count 1] {
        if {![$path is_path_delay]} {
          lappend unexpected "$launch -> $capture at [get_full_name [get_property $path endpoint]]"
          continue
        }
        incr constrained
        set slack [get_property $path slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
    }
  }
  set worst [expr {$worst eq "" ? "-" : [format "%.1f" $worst]}]
  puts [format "crossings %s: %d constrained endpoints, worst max-delay slack %s ps, %d timed as synchronous" \
          $corner $constrained $worst [llength $unexpected]]
  foreach line [lrange $unexpected 0 9] {
    puts "  unconstrained crossing $line"
  }
}

# Compare the shortest clock-to-port delay of the network outputs with the launch that the
# constraints assume at the neighbours' network inputs
set shortest ""
set shortest_port ""
if {[info exists net_launch_min] && [llength [get_clocks -quiet net_clk]] > 0} {
  foreach path [find_timing_paths -path_delay min -corner BC \
                  -from [all_registers -clock net_clk -clock_pins] -to [all_outputs] \
                  -group_path_count 100000 -endpoint_path_count 1] {
    if {[get_name [get_property $path endpoint_clock]] ne "net_clk"} {
      continue
    }
    set points [get_property $path points]
    set delay [expr {[get_property [lindex $points end] arrival] \
                       - [get_property [lindex $points 0] arrival]}]
    if {$shortest eq "" || $delay < $shortest} {
      set shortest $delay
      set shortest_port [get_full_name [get_property $path endpoint]]
    }
  }
}
if {$shortest eq ""} {
  puts "network launch BC: no network output"
} else {
  puts [format "network launch BC: shortest %.1f ps at %s, assumed %.1f ps" $shortest \
          $shortest_port $net_launch_min]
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
