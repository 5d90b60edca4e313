# Worst slack of a finished layout at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Time the extracted wires, never estimated ones
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  puts "pnr_corners: no parasitics in $spef"
  exit 1
}
read_spef $spef

# Write one line per corner to the report and the log
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
  puts [format "pnr_corners: %s setup %.1f ps, hold %.1f ps" $corner $setup $hold]
}
close $report
