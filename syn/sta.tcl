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
if {![regexp {(\d+)\s+\S+\s+cells\n} $area_text -> cell_count]
    || ![regexp {Chip area for module \S+: ([0-9.]+)} $area_text -> cell_area]} {
  error "no cell count in $out/area.rpt"
}

# Flops and latches. Yosys prints large areas in E notation.
set flop_count 0
foreach {line count} [regexp -all -inline -line {^\s*(\d+)\s+[0-9.Ee+]+\s+(?:DFF|DHL|DLL|ASYNC_DFF)\S*_ASAP7\S*$} $area_text] {
  incr flop_count $count
}

set summary [open $out/summary.txt w]
puts $summary [format "%s: %d cells, %d flops, area %.1f um2" $top $cell_count $flop_count $cell_area]
foreach clock [all_clocks] {
  set name [get_name $clock]
  puts $summary [format "%s: clock %s period %.0f ps, setup slack %s, hold slack %s" \
    $top $name [get_property $clock period] \
    [worst_slack $name max] [worst_slack $name min]]
}

# Register or port of a pin, without cell suffix and bit indices
proc register_name {pin} {
  regsub {_[A-Z]+[A-Za-z0-9]*_ASAP7_75t_R.*} [get_full_name $pin] {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Three worst registers or ports of each clock, one path each. The cell count
# includes the launching flop.
foreach clock [all_clocks] {
  set name [get_name $clock]
  set seen {}
  foreach path [find_timing_paths -path_group $name -path_delay max -group_path_count 1000] {
    set end [register_name [get_property $path endpoint]]
    if {$end in $seen} {
      continue
    }
    lappend seen $end
    set cells 0
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      if {[string first / [get_full_name $pin]] >= 0 && [get_property $pin direction] eq "output"} {
        incr cells
      }
    }
    puts $summary [format "  %s %.1f ps, %d cells: %s -> %s" $name [get_property $path slack] \
      $cells [register_name [get_property $path startpoint]] $end]
    if {[llength $seen] == 3} {
      break
    }
  }
}
close $summary
