# Summary of the routed block for pnr/check_reports.py

set summary_path $::env(REPORTS_DIR)/6_summary.rpt
set summary [open $summary_path w]

# Timing per corner
puts $summary "section timing"
foreach corner $::env(CORNERS) {
  puts $summary [format "corner %s setup_ws %.3f setup_tns %.3f hold_ws %.3f hold_tns %.3f" \
    $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}
puts $summary "end"

# Worst paths per corner
# The depth counts the cell outputs behind the start point.
puts $summary "section paths"
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                        -group_path_count 5 -endpoint_path_count 1] {
      set depth 0
      foreach point [lrange [get_property $path_end points] 1 end] {
        set pin [get_property $point pin]
        if {[string match */* [get_full_name $pin]] && [get_property $pin direction] eq "output"} {
          incr depth
        }
      }
      puts $summary [format "path %s %s slack %.3f depth %d from %s to %s" $corner $kind \
        [get_property $path_end slack] $depth \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}
puts $summary "end"

# Routing
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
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
puts $summary "section routing"
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted"
puts $summary "end"

# Design
set block [ord::get_db_block]
set std_area 0.0
set macro_area 0.0
set cells 0
set macros 0
set dbu [expr {double([$block getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] / $dbu * [$master getHeight] / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isCore] && ![$master isFiller] && ![string match *fill* [$master getName]] \
      && ![string match *decap* [$master getName]]} {
    incr cells
    set std_area [expr {$std_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] / $dbu * [$core dy] / $dbu}]
set die [$block getDieArea]
puts $summary "section design"
puts $summary [format "die_um %.1f %.1f" [expr {[$die dx] / $dbu}] [expr {[$die dy] / $dbu}]]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "cell_area_um2 %.0f" $std_area]
puts $summary [format "macro_area_um2 %.0f" $macro_area]
puts $summary [format "core_area_um2 %.0f" $core_area]
puts $summary [format "utilization_pct %.1f" \
  [expr {100.0 * $std_area / ($core_area - $macro_area)}]]
puts $summary "end"
close $summary
puts "final_summary: wrote $summary_path"
