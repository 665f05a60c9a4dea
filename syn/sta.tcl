# Slow-corner static timing of the linked synthesized netlists in OpenSTA

source $::env(CBP_VARS)
set top $::env(CBP_TOP)
set reports $::env(CBP_REPORTS)
set corner WC
set path_count 200
set report_count 20

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(CBP_NETLISTS) {
  read_verilog $netlist
}

# A module that no netlist or library defines must stop the run, not become an empty box
link_design -no_black_boxes $top
read_sdc $::env(SDC_FILE)

# Reset tree. The flow builds the buffer tree of rst_n at placement, and the netlist has only
# the synthesis repeaters on it, without wires. We add 400 ps for the tree to the maximum input
# delay of rst_n and time every path from it, which is our estimate from the trees that placement
# built in three runs (syn/README.rst, Reset tree). The minimum delay stays the port's, because
# the tree only makes the reset later.
set reset_tree 400
set reset [get_ports -quiet rst_n]
if {[llength $reset] > 0} {
  set_input_delay -clock $port_clock -max [expr {$io_max + $reset_tree}] $reset
}

# Port paths are picked by their ports, because filters on every register pin slow the search
# down several times over. Register paths are timed last, with the port paths cut.
set inputs [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n}]]
set outputs [all_outputs]

# Cells of a path from start to end, and the units they sit in. A unit is the first two levels
# of kept hierarchy (u_vn_array/g_bank[3].u_bank). A cell flattened into the top keeps the
# instance path in its name (u_csr.count_q), and a nameless one counts as top.
proc path_cells {path_end} {
  set cells {}
  foreach pin [lreverse [[$path_end path] pins]] {
    set name [get_full_name $pin]
    set slash [string last / $name]
    if {$slash < 0} {
      continue
    }
    set cell [string range $name 0 [expr {$slash - 1}]]
    if {[lindex $cells end] ne $cell} {
      lappend cells $cell
    }
  }
  return $cells
}

proc cell_unit {cell} {
  set levels [lrange [split $cell /] 0 end-1]
  if {[llength $levels] == 0} {
    set name [lindex [split $cell .] 0]
    if {[regexp {^_[0-9]+_$} $name]} {
      return top
    }
    return $name
  }
  return [join [lrange $levels 0 1] /]
}

proc path_line {kind path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  set cells [path_cells $path_end]
  set units {}
  foreach cell $cells {
    set unit [cell_unit $cell]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return "$kind [format %.1f $slack] [llength $cells] $start $end [join $units ,]"
}

# Machine-readable summary for syn/report.py
set summary [open $reports/cbp_sta_summary.txt w]
puts $summary "corner $corner"
puts $summary "leaf_cells [sta::network_leaf_instance_count]"
puts $summary "worst_slack [format %.1f [sta::worst_slack -max]]"
puts $summary "total_negative_slack [format %.1f [sta::total_negative_slack -max]]"
puts $summary "failing_endpoints [sta::endpoint_violation_count max]"
puts $summary "worst_hold_slack [format %.1f [sta::worst_slack -min]]"
puts $summary "failing_hold_endpoints [sta::endpoint_violation_count min]"

foreach {class filter ports} [list from_inputs -from $inputs to_outputs -to $outputs \
    from_reset -from $reset] {
  foreach {delay kind} {max setup min hold} {
    set worst {}
    if {[llength $ports] > 0} {
      set worst [find_timing_paths -path_delay $delay $filter $ports \
        -group_path_count 1 -endpoint_path_count 1]
    }
    if {[llength $worst] == 0} {
      puts $summary "class $class $kind none"
    } else {
      puts $summary "class $class $kind [format %.1f [get_property [lindex $worst 0] slack]]"
    }
  }
}

set setup_ends [find_timing_paths -path_delay max \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
foreach path_end $setup_ends {
  puts $summary [path_line setup $path_end]
}
set hold_ends [find_timing_paths -path_delay min \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
foreach path_end $hold_ends {
  puts $summary [path_line hold $path_end]
}

# Worst setup and hold path from rst_n, and the full reports of the worst setup paths
close [open $reports/cbp_sta_reset.txt w]
if {[llength $reset] > 0} {
  foreach {delay kind} {max reset_setup min reset_hold} {
    foreach path_end [find_timing_paths -path_delay $delay -from $reset \
        -group_path_count 1 -endpoint_path_count 1] {
      puts $summary [path_line $kind $path_end]
    }
  }
  report_checks -path_delay max -from $reset -group_path_count $report_count \
    -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} -digits 1 \
    > $reports/cbp_sta_reset.txt
}

# Full reports of the worst setup paths
report_checks -path_delay max -group_path_count $report_count \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} -digits 1 \
  > $reports/cbp_sta_paths.txt

# Failing endpoints by the units of their start and end, with the worst path of each pair
proc pin_unit {pin} {
  set name [get_full_name $pin]
  set slash [string last / $name]
  if {$slash < 0} {
    return port
  }
  return [cell_unit [string range $name 0 [expr {$slash - 1}]]]
}

set failing [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
set counts {}
set worst_of_pair {}
foreach path_end $failing {
  set pair "[pin_unit [get_property $path_end startpoint]] [pin_unit [get_property $path_end endpoint]]"
  dict incr counts $pair
  if {![dict exists $worst_of_pair $pair]} {
    dict set worst_of_pair $pair $path_end
  }
}
set worst_ends {}
dict for {pair path_end} $worst_of_pair {
  puts $summary "failing $pair [dict get $counts $pair] [path_line setup $path_end]"
  lappend worst_ends [get_property $path_end endpoint]
}

# Every report invalidates the path ends found before it, so only endpoint pins are kept
set failing_file $reports/cbp_sta_failing.txt
close [open $failing_file w]
foreach endpoint $worst_ends {
  report_checks -path_delay max -to $endpoint -fields {fanout cap slew} -digits 1 >> $failing_file
}

# Register to register, last because it cuts every port path
if {[llength $inputs] > 0} {
  set_false_path -from [concat $inputs $reset]
}
if {[llength $outputs] > 0} {
  set_false_path -to $outputs
}
foreach {delay kind} {max setup min hold} {
  set worst [sta::worst_slack -$delay]
  puts $summary "class reg2reg $kind [expr {$worst > 1e20 ? "none" : [format %.1f $worst]}]"
}
puts $summary "end"
close $summary
