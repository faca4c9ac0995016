# Static timing of the synthesized netlist at the ASAP7 slow corner

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set path_count 20

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design -no_black_boxes $top
read_sdc [file join [file dirname [info script]] cmb.sdc]

# Reports
check_setup -verbose > $out/check_setup.rpt
report_checks -path_delay max -group_path_count $path_count -sort_by_slack \
  -fields {slew cap fanout} -digits 1 > $out/paths_setup.rpt
report_checks -path_delay min -group_path_count $path_count -sort_by_slack \
  -fields {slew cap fanout} -digits 1 > $out/paths_hold.rpt

# Worst slack of one clock's path group, or "none" without a path
proc worst_slack {clock delay} {
  set paths [find_timing_paths -path_group $clock -path_delay $delay -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format "%.1f ps" [get_property [lindex $paths 0] slack]]
}

# Cell count and area from the synthesis report
set area_file [open $out/area.rpt]
set area_text [read $area_file]
close $area_file
if {![regexp {(\d+)\s+([0-9.]+)\s+cells\n} $area_text -> cell_count cell_area]} {
  error "no cell count in $out/area.rpt"
}

set summary [open $out/summary.txt w]
puts $summary [format "%s: %d cells, area %.1f um2" $top $cell_count $cell_area]
foreach clock [all_clocks] {
  set name [get_name $clock]
  puts $summary [format "%s: clock %s period %.0f ps, setup slack %s, hold slack %s" \
    $top $name [get_property $clock period] \
    [worst_slack $name max] [worst_slack $name min]]
}
close $summary
