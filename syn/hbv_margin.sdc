# Synthesis trades all spare time for area at a fixed clock, so a unit built at the full period shows
# only a few picoseconds of slack whatever its real margin. Unit and whole-chip synthesis read this
# file in place of hbv_unit.sdc: it adds the margin to the clock uncertainty, and the slack is
# reported with the margin added back, against the full period. Layout does not read it.
source [file join [file dirname [info script]] hbv_unit.sdc]

set synthesis_margin 150
set_clock_uncertainty [expr {$clock_uncertainty + $synthesis_margin}] [get_clocks clk]
