# Routing and timing figures of the finished block, one line each, for the layout summary
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $signoff_file w]

# ROUTING
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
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

# TIMING BY CORNER
foreach corner $::env(CORNERS) {
  puts $out [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# CELLS AND AREA
# Fillers and taps are left out.
set cells 0
set area 0.0
set block [ord::get_db_block]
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
  set worst [lindex $path_ends 0]
  foreach path_end $path_ends {
    if {[$path_end slack] < [$worst slack]} {
      set worst $path_end
    }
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
