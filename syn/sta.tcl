# Slow-corner static timing of the synthesized netlist, run through the flow's run target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC

# The reset net has no buffer tree before placement, so its single unbuffered net to every flop
# would swamp the report. Paths from rst_n are timed after placement, once the net is buffered.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
set path_count 10
set summary_file $::env(REPORTS_DIR)/cbp_sta_summary.txt
set detail_file $::env(REPORTS_DIR)/cbp_sta_paths.txt

# Machine-readable summary for syn/report.py
set summary [open $summary_file w]
puts $summary "corner $corner"
puts $summary "worst_slack [format %.1f [sta::worst_slack -corner $corner -max]]"
puts $summary "total_negative_slack [format %.1f [sta::total_negative_slack -corner $corner -max]]"
set path_ends [find_timing_paths -path_delay max -corner $corner \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  puts $summary "path [format %.1f $slack] $start $end"
}
puts $summary "end"
close $summary

# Full reports of the same paths
report_checks -path_delay max -corner $corner -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} -digits 1 > $detail_file
