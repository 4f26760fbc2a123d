# runs after the final report, with the routed parasitics loaded; times are
# in ps

set out [open $::env(REPORTS_DIR)/signoff.txt w]

# setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {kind limit} {setup -max hold -min} {
    set worst [format %.2f [worst_slack $limit -corner $corner]]
    set total [format %.2f [total_negative_slack $limit -corner $corner]]
    puts $out "slack $corner $kind worst $worst total $total"
  }
}

# routing
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets signal $signal_nets unrouted $unrouted"

# size
set cells 0
set area 0.0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $out "cells standard $cells macros $macros area [format %.1f $area]"

close $out

# failing paths, worst first, one line per end point
set out [open $::env(REPORTS_DIR)/signoff_paths.txt w]
foreach corner $::env(CORNERS) {
  foreach {kind limit} {setup max hold min} {
    foreach path_end [find_timing_paths -path_delay $limit -corner $corner \
                        -group_path_count 200 -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
      set start [get_full_name [get_property $path_end startpoint]]
      set end [get_full_name [get_property $path_end endpoint]]
      set slack [format %.2f [get_property $path_end slack]]
      puts $out "$corner $kind $slack $start $end"
    }
  }
}
close $out
