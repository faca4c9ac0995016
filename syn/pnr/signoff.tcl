# Figures and checks of the routed unit, run at the end of the final report
# with the extracted parasitics already read

set summary_file $::env(REPORTS_DIR)/pnr_summary.txt
set summary [open $summary_file w]

# Cells without fillers, taps and other physical-only cells
set block [ord::get_db_block]
set cell_count 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap]} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary [format "cells %d" $cell_count]
puts $summary [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Nets with pins left without a routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

# Router DRC count from the detailed route report
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  puts $summary "drc missing"
} else {
  set drc_handle [open $drc_file]
  set drc_text [read $drc_handle]
  close $drc_handle
  puts $summary "drc [regexp -all -line {^\s*violation type:} $drc_text]"
}

# Every input except the clocks and every output must carry a min and a max
# delay for both edges. write_sdc lists them, one command per delay, and
# names an edge only when the two differ.
set sdc_copy $::env(REPORTS_DIR)/pnr_signoff.sdc
write_sdc -no_timestamp $sdc_copy
set sdc_handle [open $sdc_copy]
set sdc_text [read $sdc_handle]
close $sdc_handle
set delayed [dict create]
foreach line [split $sdc_text \n] {
  if {![regexp {^set_(input|output)_delay .*-(min|max)\M} $line -> direction edge]} {
    continue
  }
  if {![regexp {\[get_ports \{([^\}]*)\}\]} $line -> ports]
      && ![regexp {\[get_ports ([^\[\] ]+)\]} $line -> ports]} {
    continue
  }
  set transitions {}
  foreach transition {rise fall} {
    if {[regexp -- "-$transition\\M" $line]} {
      lappend transitions $transition
    }
  }
  if {$transitions eq {}} {
    set transitions {rise fall}
  }
  foreach port $ports {
    foreach transition $transitions {
      dict set delayed $direction,$edge,$transition,$port 1
    }
  }
}
set missing {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "tck"} {
    continue
  }
  foreach edge {min max} {
    foreach transition {rise fall} {
      if {![dict exists $delayed input,$edge,$transition,$name]} {
        lappend missing "$name $edge $transition"
      }
    }
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  foreach edge {min max} {
    foreach transition {rise fall} {
      if {![dict exists $delayed output,$edge,$transition,$name]} {
        lappend missing "$name $edge $transition"
      }
    }
  }
}
puts $summary "ports_without_delay [llength $missing]"
foreach item $missing {
  puts $summary "  $item"
}

# Drivers whose extracted network misses some of their loads, as an open would
set annotation [sta::redirect_string_begin]
report_parasitic_annotation
set annotation [sta::redirect_string_end]
if {[regexp {Found (\d+) partially unannotated drivers} $annotation -> partial]} {
  puts $summary "partially_annotated_drivers $partial"
} else {
  puts $summary "partially_annotated_drivers missing"
}

# Worst setup and hold slack of each corner over every path group, and the
# path behind it. The slack is printed to 0.001 ps so that a miss under
# 0.05 ps does not round to zero.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack -group_path_count 10]
    if {[llength $paths] == 0} {
      puts $summary "${check}_$corner none"
      continue
    }
    # Names first, as the slack query drops the paths found
    set path [lindex $paths 0]
    set startpoint [get_full_name [get_property $path startpoint]]
    set endpoint [get_full_name [get_property $path endpoint]]
    set worst [sta::worst_slack -corner $corner -$delay]
    puts $summary [format "%s_%s %.3f %s -> %s" $check $corner $worst $startpoint $endpoint]
  }
}

# Worst path under the TAP crossing's bound, in units with both clocks
if {[llength [get_clocks -quiet clk]] > 0 && [llength [get_clocks -quiet tck]] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {from to} {clk tck tck clk} {
      set paths [find_timing_paths -corner $corner -from [get_clocks $from] -to [get_clocks $to] \
        -path_delay max -group_path_count 1]
      if {[llength $paths] == 0} {
        puts $summary "crossing_${from}_${to}_$corner none"
        continue
      }
      set path [lindex $paths 0]
      puts $summary [format "crossing_%s_%s_%s %.3f %s -> %s" $from $to $corner \
        [get_property $path slack] [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}
close $summary

foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 5 -sort_by_slack \
    -fields {slew cap fanout} -digits 1 > $::env(REPORTS_DIR)/pnr_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 -sort_by_slack \
    -fields {slew cap fanout} -digits 1 > $::env(REPORTS_DIR)/pnr_hold_$corner.rpt
}
