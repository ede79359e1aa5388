# Routing and timing figures of the finished block, one line each, for the layout summary
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $signoff_file w]

set block [ord::get_db_block]

# ROUTING
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    incr unrouted_nets
  }
}
puts $out "nets $signal_nets"
puts $out "unrouted $unrouted_nets"

# CONSTRAINTS
# Every clock with its period, and the constraint check: every input but the clock has a minimum
# and a maximum delay, and every register and output is timed.
foreach clock [all_clocks] {
  puts $out [format "clock %s period %.1f" [get_name $clock] [get_property $clock period]]
}
puts $out "constraints complete [check_setup -verbose]"

# TIMING BY CORNER
# Setup and hold cover the data checks only. Recovery and removal are reported on their own below.
proc async_check {path_end} {
  return [expr {[$path_end check_role] in {recovery removal}}]
}

proc worst_data_slack {corner min_max} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1 \
                      -endpoint_path_count 1] {
    if {[async_check $path_end]} {
      continue
    }
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  puts $out [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_data_slack $corner max] [worst_data_slack $corner min]]
}

# RESET PINS
# Every asynchronous set or reset pin that is not tied off needs a recovery and a removal check at
# each corner, and the summary compares the two counts. The tree delay runs from the reset port to
# the pin, the latest over the recovery paths and the earliest over the removal paths.
set tied_nets {}
foreach inst [$block getInsts] {
  if {[string match TIE* [[$inst getMaster] getName]]} {
    foreach iterm [$inst getITerms] {
      if {[$iterm isOutputSignal] && [$iterm getNet] != "NULL"} {
        dict set tied_nets [[$iterm getNet] getName] 1
      }
    }
  }
}
set reset_pins 0
foreach inst [$block getInsts] {
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getName] ni {RESETN SETN} || [$iterm getNet] == "NULL"} {
      continue
    }
    set net [$iterm getNet]
    if {![dict exists $tied_nets [$net getName]] && [$net getSigType] ni {POWER GROUND}} {
      incr reset_pins
    }
  }
}
puts $out "reset pins $reset_pins"

proc reset_checks {corner min_max count} {
  set ends 0
  set worst ""
  set tree ""
  foreach path_end [find_timing_paths -path_group asynchronous -path_delay $min_max \
                      -corner $corner -group_path_count $count -endpoint_path_count 1] {
    if {![async_check $path_end]} {
      continue
    }
    incr ends
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    set path [$path_end path]
    set delay [sta::time_sta_ui [expr {[$path arrival] - [[$path start_path] arrival]}]]
    if {$tree eq "" || ($min_max eq "max" && $delay > $tree) || ($min_max eq "min" && $delay < $tree)} {
      set tree $delay
    }
  }
  if {$ends == 0} {
    return "none"
  }
  return [format "%.1f pins %d tree %.1f" $worst $ends $tree]
}

set path_count [expr {2 * $reset_pins + 1}]
foreach corner $::env(CORNERS) {
  puts $out "corner $corner recovery [reset_checks $corner max $path_count]"
  puts $out "corner $corner removal [reset_checks $corner min $path_count]"
}

# The worst recovery and removal path of each corner in full, for reading
set reset_file $::env(REPORTS_DIR)/6_reset.rpt
file delete $reset_file
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -path_group asynchronous -path_delay $min_max -corner $corner \
      -format full_clock_expanded -fields {slew cap fanout} >> $reset_file
  }
}

# CELLS AND AREA
# Fillers and taps are left out.
set cells 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![string match CORE* [$master getType]] || [$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
puts $out [format "cells %d" $cells]
puts $out [format "area %.1f" $area]
puts $out [format "core %.1f" [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]
close $out

# WORST SETUP PATHS
# Ten endpoints a corner, one path each, over every path group, worst first. A path starts at the
# clock pin of its launching register, or at a port.
proc path_start {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  foreach pin $pins {
    if {[get_property $pin is_register_clock]} {
      return [get_full_name $pin]
    }
  }
  return [get_full_name [lindex $pins 0]]
}

set paths_file $::env(REPORTS_DIR)/6_paths.rpt
set out [open $paths_file w]
foreach corner $::env(CORNERS) {
  set ends {}
  foreach path_end [find_timing_paths -path_delay max -corner $corner -group_path_count 10 \
                      -endpoint_path_count 1 -sort_by_slack] {
    if {[async_check $path_end]} {
      continue
    }
    lappend ends [list [sta::time_sta_ui [$path_end slack]] [path_start $path_end] \
                    [get_full_name [$path_end pin]]]
  }
  set ends [lrange [lsort -real -index 0 $ends] 0 9]
  foreach path $ends {
    lassign $path slack start end
    puts $out [format "path %s %.1f %s %s" $corner $slack $start $end]
  }
}
close $out

# STAGE REPORT
# The worst setup path at the slow corner into each stage group that the layout config's stage
# script names (the synthesis stage table), one line each
proc worst_stage_path {name args} {
  set path_ends [find_timing_paths {*}$args -path_delay max -corner WC -group_path_count 1 \
                   -endpoint_path_count 1 -sort_by_slack]
  if {[llength $path_ends] == 0} {
    puts $::stage_out [format "%-28s no timed path" $name]
    return
  }
  set worst ""
  foreach path_end $path_ends {
    if {![async_check $path_end] && ($worst eq "" || [$path_end slack] < [$worst slack])} {
      set worst $path_end
    }
  }
  if {$worst eq ""} {
    puts $::stage_out [format "%-28s no timed path" $name]
    return
  }
  puts $::stage_out [format "%-28s %8.1f  %s -> %s" $name [sta::time_sta_ui [$worst slack]] \
                       [path_start $worst] [get_full_name [$worst pin]]]
}

proc stage_report {name pattern} {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    puts $::stage_out [format "%-28s no registers match %s" $name $pattern]
    return
  }
  worst_stage_path $name -to $cells
}

proc path_report {name from to} {
  set starts [get_cells -quiet $from]
  set ends [get_cells -quiet $to]
  if {[llength $starts] == 0 || [llength $ends] == 0} {
    puts $::stage_out [format "%-28s no registers match %s or %s" $name $from $to]
    return
  }
  worst_stage_path $name -from $starts -to $ends
}

if {[info exists ::env(STAGE_REPORT_TCL)] && $::env(STAGE_REPORT_TCL) ne ""} {
  set ::stage_out [open $::env(REPORTS_DIR)/6_stages.rpt w]
  source $::env(STAGE_REPORT_TCL)
  close $::stage_out
}
