# Clock pin placement

# Bring clk_i in at the middle of the bottom edge. The tree root sits near
# the middle of the die, and a pin at a corner adds about half the die width
# of buffered wire to every clock path.
set die [ord::get_die_area]
set middle [expr {([lindex $die 0] + [lindex $die 2]) / 2.0}]
set_io_pin_constraint -pin_names clk_i \
  -region [format "bottom:%.1f-%.1f" [expr {$middle - 5.0}] [expr {$middle + 5.0}]]
