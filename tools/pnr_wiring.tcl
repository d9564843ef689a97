# Opens, dead ends, rings and joints of the final wiring, by the router's own
# check, added to the sign-off figures of the unit.
set faults [check_wiring]
set figures [open $::env(REPORTS_DIR)/signoff.txt a]
puts $figures "wiring_faults $faults"
close $figures
