# Opens, dead ends and loops in the routed metal, by the router's own check
read_db $::env(RESULTS_DIR)/6_final.odb
set faults [check_wiring]
set handle [open $::env(REPORTS_DIR)/6_wiring.txt w]
puts $handle "wiring_faults $faults"
close $handle
