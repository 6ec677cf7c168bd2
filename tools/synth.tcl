if {[llength $argv] < 4} {
  puts stderr "usage: gatesyn synth.tcl TOP FILELIST SDC OUTDIR \[THREADS \[DEFINE..\]\]"
  exit 2
}
lassign $argv top flist sdc out threads
set defines [lrange $argv 5 end]
if {$threads eq ""} {
  set threads 2
}
file mkdir $out

# LIBRARIES
# RVT at SS, the flow's slow corner. The macro library comes last because the
# first library sets the time unit (ps) and the macro's is ns.
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/fakeregfile_128x64.lib]

# Same exclusions as the flow; the clock gate wrapper places its ICG by name
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_liberty -dont_use $dont_use $libs
read_lef [list \
  $platform/lef/asap7_tech_1x_201209.lef \
  $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $platform/lef/fakeregfile_128x64.lef]

# SOURCES
# The file list holds +incdir+ lines and files, both relative to the list
set list_dir [file dirname [file normalize $flist]]
set includes {}
set files {}
set handle [open $flist r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} {
        lappend includes [file join $list_dir $dir]
      }
    }
  } else {
    lappend files [file join $list_dir $line]
  }
}
close $handle

set rtl_options [list -top $top -define ELS_ASAP7_CELLS=1]
foreach name $defines {
  lappend rtl_options -define $name
}
foreach dir $includes {
  lappend rtl_options -include $dir
}
read_rtl {*}$rtl_options $files

# SETTINGS
set_reset_inputs rst_n
set_design_rules -same_polarity -no_loops
set_thread_count $threads
# The flow refuses arrays past 4,096 bits, which go to the register-file macro.
# The flop build of the 1 KB buffers needs the limit raised.
if {"ELS_RAM_MACRO" in $defines} {
  set_memory_limit 4096
} else {
  set_memory_limit 8192
}

read_sdc $sdc
synthesize -stages $out/stages

# RESULTS
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_worst_slack -max > $out/wns.rpt
report_tns > $out/tns.rpt
report_checks -path_count 20 > $out/paths.rpt
report_checks -path_count 200 -format end > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types -max_slew -max_capacitance -violators > $out/drv.rpt

set registers [all_registers -cells]
if {[llength $registers] > 0} {
  report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_count 20 \
    > $out/reg2reg.rpt
} else {
  set handle [open $out/reg2reg.rpt w]
  close $handle
}

# SUMMARY
# Start, end and number of cells of the first path of a report_checks file
proc worst_path {report} {
  set handle [open $report r]
  set start ""
  set end ""
  set slack ""
  set depth 0
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> name value]} {
      if {$end ne ""} {
        break
      }
      set end $name
      set slack $value
    } elseif {[regexp {^Startpoint ([^ ,]+)} $line -> name]} {
      set start $name
    } elseif {[string match "* -> *" $line]} {
      incr depth
    }
  }
  close $handle
  return [list $start $end $slack $depth]
}

set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
}

set handle [open $out/summary.txt w]
puts $handle "top $top"
puts $handle "cells [llength [get_cells *]]"
puts $handle "registers [llength $registers]"
puts $handle "macros [llength [get_cells -filter is_macro==true *]]"
puts $handle "area_um2 [format %.1f $area]"
puts $handle "worst_slack_ps [format %.1f [worst_slack -max]]"
puts $handle "tns_ps [format %.1f [total_negative_slack -max]]"
lassign [worst_path $out/paths.rpt] start end slack depth
puts $handle "worst_path $start -> $end slack $slack cells $depth"
lassign [worst_path $out/reg2reg.rpt] start end slack depth
puts $handle "worst_reg2reg $start -> $end slack $slack cells $depth"
close $handle
