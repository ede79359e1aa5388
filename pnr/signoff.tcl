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
puts $out [format "cells %d" $cells]
puts $out [format "area %.1f" $area]
close $out
