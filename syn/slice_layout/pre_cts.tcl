# Hooks before clock tree synthesis

set shn_layout_dir [file dirname [file normalize [info script]]]
source [file join $shn_layout_dir hold_repair.tcl]
source [file join $shn_layout_dir .. port_reference.tcl]
