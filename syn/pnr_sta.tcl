# Signoff figures of one routed unit at both corners, run through the flow's run target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Extracted parasitics written by the final step
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "pnr_sta: $spef is missing"
}
read_spef $spef

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Logic cells and their area, fill, tap and decap cells left out
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]] } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in { POWER GROUND } } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}

set summary [open $::env(REPORTS_DIR)/cbp_pnr_summary.txt w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "cells $cells"
puts $summary "area [format %.2f $area]"
foreach corner $::env(CORNERS) {
  puts $summary "setup $corner [format %.1f [sta::worst_slack -corner $corner -max]]"
  puts $summary "hold $corner [format %.1f [sta::worst_slack -corner $corner -min]]"
}
puts $summary "unrouted $unrouted"
puts $summary "end"
close $summary

# Worst paths of both kinds at both corners
set paths [open $::env(REPORTS_DIR)/cbp_pnr_paths.txt w]
close $paths
foreach corner $::env(CORNERS) {
  foreach kind { max min } {
    report_checks -path_delay $kind -corner $corner -group_path_count 5 -endpoint_path_count 1 \
      -fields {fanout cap slew} -digits 1 >> $::env(REPORTS_DIR)/cbp_pnr_paths.txt
  }
}
