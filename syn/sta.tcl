# Slow-corner timing of the synthesized netlist
set out $::env(SYNTH_OUT)
set top [expr {[info exists ::env(SYNTH_TOP)] ? $::env(SYNTH_TOP) : {shn_top}}]

# Read the standard cells first, so their units apply to the constraints
foreach lib [concat $::env(SYNTH_STD_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc syn/constraint.sdc

# Time data pins only. The reset net is not buffered before placement, so
# its recovery checks mean nothing here.
set sta_recovery_removal_checks_enabled 0

# Report the worst paths
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
report_checks -path_delay min -digits 1
report_tns
puts "worst setup slack [format %.1f [sta::worst_slack -max]]"
puts "worst hold slack [format %.1f [sta::worst_slack -min]]"
