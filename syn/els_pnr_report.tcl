source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/els_figures.txt w]

# AREA
# Utilization counts standard cells and macros, not fill, taps or end caps
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
puts $out "die_um [format %.1f [expr {double([$die dx]) / $dbu}]] [format %.1f [expr {double([$die dy]) / $dbu}]]"
puts $out "core_area_um2 [format %.1f $core_area]"
puts $out "cells $cells"
puts $out "cell_area_um2 [format %.1f $cell_area]"
puts $out "macros $macros"
puts $out "macro_area_um2 [format %.1f $macro_area]"
puts $out "utilization_pct [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]"

# TIMING
# Worst setup and hold slack of each corner on the extracted parasitics, and the
# worst path of each path group (clk for data pins, asynchronous for resets)
set paths $::env(REPORTS_DIR)/els_paths.rpt
file delete $paths
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts $out "${corner}_${check}_slack_ps [format %.1f [worst_slack -$delay -corner $corner]]"
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      set slack [format %.1f [get_property $path slack]]
      puts $out "${corner}_${check}_path $slack $start -> $end"
    }
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format full_clock_expanded >> $paths
  }
}

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
close $out
