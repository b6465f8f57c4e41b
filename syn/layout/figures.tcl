# Figures of the routed block for the layout check, one name and value a line.
# It runs after the final extraction, so slacks are those of the routed wires.
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set figures_file [open $::env(REPORTS_DIR)/6_figures.txt w]

# CELLS
# Taps, fillers and decaps have no signal pin and are not counted.
set cells 0
set macros 0
set logic_masters [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[$master isBlock]} {
    incr macros
    continue
  }
  if {![dict exists $logic_masters $name]} {
    set has_signal 0
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] in {SIGNAL CLOCK}} {
        set has_signal 1
      }
    }
    dict set logic_masters $name $has_signal
  }
  if {[dict get $logic_masters $name]} {
    incr cells
  }
}
puts $figures_file "cells $cells"
puts $figures_file "macros $macros"

# Hold repair names each buffer that it adds hold followed by a number, and
# later repairs keep the name when they size or move it.
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
}
puts $figures_file "hold_buffers $hold_buffers"

set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $figures_file [format "core_area_um2 %.1f" $core_area]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts $figures_file "unrouted_nets $unrouted"

# TIMING
foreach clock [all_clocks] {
  puts $figures_file "clock_period_ps [get_full_name $clock] [get_property $clock period]"
}
foreach corner $::env(CORNER_MODES) {
  puts $figures_file [format "setup_wns_ps %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $figures_file [format "hold_wns_ps %s %.1f" $corner [worst_slack -min -corner $corner]]
  report_checks -path_delay max -corner $corner -group_path_count 5 -fields {slew cap fanout} \
    > $::env(REPORTS_DIR)/6_paths_max_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    > $::env(REPORTS_DIR)/6_paths_min_$corner.rpt
}
close $figures_file
