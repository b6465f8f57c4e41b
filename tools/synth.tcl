lassign $argv top file_list out_dir stages_dir
if {$out_dir eq ""} {
  error "usage: gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR ?STAGES_DIR?"
}
file mkdir $out_dir

set sdc_file syn/bfh.sdc
set threads [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]

# LIBRARIES
# The cell libraries go first because the first file sets the time unit (ps).
# The macros' own files are in ns.
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro_lib [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  read_liberty $macro_lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# SOURCES
# A file list holds one source a line, +incdir+, +define+ and nested -f.
proc read_file_list {path} {
  set sources {}
  set options {}
  set handle [open $path]
  set lines [split [read $handle] "\n"]
  close $handle
  foreach line $lines {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
        foreach dir [split [string trimright $dirs +] +] {
          lappend options -include $dir
        }
      } elseif {[regexp {^\+define\+(.*)$} $word -> names]} {
        foreach name [split [string trimright $names +] +] {
          lappend options -define $name
        }
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[info exists nested]} {
        unset nested
        lassign [read_file_list $word] nested_sources nested_options
        lappend sources {*}$nested_sources
        lappend options {*}$nested_options
      } else {
        lappend sources $word
      }
    }
  }
  return [list $sources $options]
}

lassign [read_file_list $file_list] sources options
read_rtl -top $top -define BFH_RAM_MACROS {*}$options {*}$sources

# SETTINGS
# Registers keep the polarity of the RTL, so that the equivalence check can
# pair them.
set_design_rules -same_polarity
set_thread_count $threads

# A net to this many register or macro data pins gets its buffer tree here,
# not in layout, so the static report does not time it unbuffered behind a
# gate of the smallest drive. Placement removes and rebuilds these trees.
set_layout_estimate -figures {pin_trees 8}

# Under the SDC's clock gatesyn trades all spare time for area (FLOW-041), so
# a unit with room is built just fast enough and its slack swings with each
# edit of the RTL. The period is freed instead, at a fixed price of 1 % of
# area for 1 % of period, so the netlist is the RTL's own fast form whatever
# the clock, and the reports time it at the SDC's clock (-as_given). The
# SDC's variable clock_period holds the period, and the port delays, which do
# not follow it, stay fixed times.
set_free_period -variable clock_period
set tradeoff 1
read_sdc $sdc_file

# The stage files let the equivalence checker pair a layout's netlist with the
# RTL.
if {$stages_dir eq ""} {
  synthesize -tradeoff $tradeoff
} else {
  file delete -force $stages_dir
  synthesize -tradeoff $tradeoff -stages $stages_dir
}
write_netlist $out_dir/netlist.v

# REPORTS
# Two views of timing. The estimate is gatesyn's own model of the layout, with
# wires, clock tree and the buffers that layout adds, and gives the period that
# the netlist reaches. The static report times the netlist as written at the
# SDC's clock, with ideal clocks and without repair.
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 50 -as_given > $out_dir/timing.txt
report_checks -path_count 1000000 -format end -as_given > $out_dir/endpoints.txt

# SUMMARY
proc read_lines {path} {
  set handle [open $path]
  set lines [split [read $handle] "\n"]
  close $handle
  return $lines
}

# A register name without its bit index and cell tag
proc register_of {pin} {
  regsub {\[[0-9]+\]\$.*$} $pin {} name
  regsub {\$.*$} $name {} name
  return $name
}

# Static paths, one for each pair of start and end register: slack, logic
# depth (cells between start and end) and the two ends
proc static_paths {timing_file count} {
  set rows {}
  set seen [dict create]
  foreach line [read_lines $timing_file] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> to slack]} {
      set depth 0
    } elseif {[regexp {^Startpoint (\S+),} $line -> from]} {
      # A register start adds its own clock to output arc
      set depth [expr {[string match */* $from] ? -1 : 0}]
    } elseif {[string match {* -> *} $line]} {
      incr depth
    } elseif {[regexp -nocase {slack \((met|violated)\)} $line]} {
      set key "[register_of $from] [register_of $to]"
      if {![dict exists $seen $key] && [llength $rows] < $count} {
        dict set seen $key 1
        lappend rows [format "%9.1f %5d  %s -> %s" $slack $depth $from $to]
      }
    }
  }
  return $rows
}

# Estimated paths, worst first
proc estimate_paths {estimate_file} {
  set rows {}
  foreach line [read_lines $estimate_file] {
    if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> from to slack]} {
      set depth 0
      set open 1
    } elseif {[info exists open] && [regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9]+\s+(\S+)} $line -> cell]} {
      if {![regexp {^(DFF|fake)} $cell] && ![string match *drives* $line]} {
        incr depth
      }
    } elseif {[info exists open] && [string trim $line] eq ""} {
      unset open
      lappend rows [list $slack [format "%9.1f %5d  %s -> %s" $slack $depth $from $to]]
    }
  }
  if {[info exists open]} {
    lappend rows [list $slack [format "%9.1f %5d  %s -> %s" $slack $depth $from $to]]
  }
  set sorted {}
  foreach row [lsort -real -index 0 $rows] {
    lappend sorted [lindex $row 1]
  }
  return $sorted
}

# The worst endpoint of each instance, named by the path down to its second
# u_ level (u_core.u_seq, u_core.g_crypto.g_line[0].u_aes)
proc instance_worst {endpoints_file} {
  set worst [dict create]
  foreach line [read_lines $endpoints_file] {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> to slack from]} {
      continue
    }
    set instance {}
    set levels 0
    set prefix {}
    foreach part [split $to .] {
      if {$prefix ne ""} {
        append prefix .
      }
      append prefix $part
      if {[string match u_* $part]} {
        incr levels
        set instance $prefix
        if {$levels == 2} {
          break
        }
      }
    }
    if {$instance eq ""} {
      set instance (top)
    }
    if {![dict exists $worst $instance]} {
      dict set worst $instance [format "%-36s %9.1f  %s -> %s" $instance $slack $from $to]
    }
  }
  return [dict values $worst]
}

set static_wns [worst_slack -max -as_given]
set static_tns [total_negative_slack -max -as_given]
set failing 0
foreach line [read_lines $out_dir/endpoints.txt] {
  if {[regexp {slack -} $line]} {
    incr failing
  }
}
set estimated [estimate_paths $out_dir/estimate.txt]
if {[llength $estimated] == 0} {
  error "no timed path in the estimate"
}

# The estimate's figure is the clock period less the period that the netlist
# reaches, which is its worst slack at the clock because the port delays are
# fixed times.
set estimate_period 0
foreach line [read_lines $out_dir/estimate.txt] {
  if {[regexp {^Module \S+: period ([0-9.]+)} $line -> period]} {
    set estimate_period [expr {max($estimate_period, $period)}]
  }
}
if {$estimate_period == 0} {
  error "no period in the estimate"
}
set clock_period 0
foreach clock [all_clocks] {
  set clock_period [expr {max($clock_period, [get_property $clock period])}]
}
set estimate_wns [expr {$clock_period - $estimate_period}]

set cells [get_cells *]
set macros 0
foreach cell $cells {
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
foreach line [read_lines $out_dir/results.txt] {
  regexp {^registers (\S+)} $line -> registers
  regexp {^area (\S+)} $line -> area
}

set verdict [expr {($static_wns < 0 || $estimate_wns < 0) ? "NEGATIVE SLACK" : "met"}]
set summary [open $out_dir/summary.txt w]
puts $summary [format "%-16s %s: estimate %.1f ps (period %.1f ps), static %.1f ps (TNS %.1f ps,\
  %d endpoints), %d cells, %d registers, %d macros, area %.0f um2" $top $verdict $estimate_wns \
  $estimate_period $static_wns $static_tns $failing [llength $cells] $registers $macros $area]
puts $summary "\n    slack depth  worst paths by the layout estimate, at its own period"
foreach row $estimated {
  puts $summary $row
}
puts $summary "\n    slack depth  worst static paths, one for each pair of registers"
foreach row [static_paths $out_dir/timing.txt 10] {
  puts $summary $row
}
set instances [instance_worst $out_dir/endpoints.txt]
if {[llength $instances] > 1} {
  puts $summary "\ninstance                                 slack  worst static endpoint"
  foreach row $instances {
    puts $summary $row
  }
}
close $summary
