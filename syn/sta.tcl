# Static timing of the synthesized netlist at the ASAP7 slow corner

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set path_count 20

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist.v
if {[file exists $out/boxes.v]} {
  read_verilog $out/boxes.v
}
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

# Cell count and area from the synthesis report. A hierarchical report ends
# with totals over the whole hierarchy, and only those are read.
set area_file [open $out/area.rpt]
set area_text [read $area_file]
close $area_file
set hierarchy_start [string first "=== design hierarchy ===" $area_text]
if {$hierarchy_start >= 0} {
  set area_text [string range $area_text $hierarchy_start end]
}
if {![regexp {(\d+)\s+\S+\s+cells\n} $area_text -> cell_count]
    || ![regexp {Chip area for (?:top )?module \S+: ([0-9.]+)} $area_text -> cell_area]} {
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

# Paths between the two clocks, under the crossing's bound
foreach {from to} {clk tck tck clk} {
  if {[llength [get_clocks -quiet $from]] == 0 || [llength [get_clocks -quiet $to]] == 0} {
    continue
  }
  set paths [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
    -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no timed path from $from to $to"
  }
  puts $summary [format "%s: crossing %s to %s, setup slack %.1f ps" $top $from $to \
    [get_property [lindex $paths 0] slack]]
}

# Register or port of a pin, without cell suffix and bit indices
proc register_name {pin} {
  set name [string map {\\ {}} [get_full_name $pin]]
  regsub {_[A-Z]+[A-Za-z0-9]*_ASAP7_75t_R.*} $name {} name
  regsub {(\[[0-9]+\])+$} $name {} name
  return $name
}

# Unit of a register: the instance below cmb_top, or below a RAM group
proc unit_name {name} {
  set parts [split $name /]
  if {[llength $parts] < 2} {
    return top
  }
  if {[string match *u_group [lindex $parts 0]] && [llength $parts] > 2} {
    return [join [lrange $parts 0 1] /]
  }
  return [lindex $parts 0]
}

# Cells on a path, counting the launching flop
proc path_cells {path} {
  set cells 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[string first / [get_full_name $pin]] >= 0 && [get_property $pin direction] eq "output"} {
      incr cells
    }
  }
  return $cells
}

# Worst endpoints of each clock, one path each: the three worst of all, then
# the worst path between each pair of units, where the units of a group's
# collars count as one kind
set pair_count 60
foreach clock [all_clocks] {
  set name [get_name $clock]
  set seen {}
  set pairs {}
  set cross {}
  foreach path [find_timing_paths -path_group $name -path_delay max -group_path_count 200000 -endpoint_path_count 1] {
    set start [register_name [get_property $path startpoint]]
    set end [register_name [get_property $path endpoint]]
    if {$end in $seen} {
      continue
    }
    lappend seen $end
    set line [format "  %s %.1f ps, %d cells: %s -> %s" $name [get_property $path slack] \
      [path_cells $path] $start $end]
    if {[llength $seen] <= 3} {
      puts $summary $line
    }
    if {[llength [get_ports -quiet $start]] > 0 || [llength [get_ports -quiet $end]] > 0} {
      continue
    }
    set start_unit [unit_name $start]
    set end_unit [unit_name $end]
    if {$start_unit eq $end_unit} {
      continue
    }
    regsub -all {\[[0-9]+\]} "$start_unit $end_unit" {} pair
    if {$pair ni $pairs && [llength $pairs] < $pair_count} {
      lappend pairs $pair
      lappend cross $line
    }
  }
  if {[llength $cross] > 0} {
    puts $summary "  $name, worst path between each pair of units:"
    foreach line $cross {
      puts $summary "  $line"
    }
  }
}
# Worst path through each named crossing between units, where the design
# has one. Each pattern names hierarchical pins.
set crossings {
  "fail return OR" {*u_group/u_sequencer/fail_flag *u_group/u_sequencer/fail_bits*}
  "expected word to the collars" {*u_group/g_collar*.u_collar/compare_expected*}
  "test bus to the collars" {*u_group/g_collar*.u_collar/tb_*}
  "ring into the master" {*u_group/u_sequencer/ring_so}
  "ring out of the master" {*u_group/u_sequencer/ring_cmd* *u_group/u_sequencer/ring_reg* *u_group/u_sequencer/ring_si}
  "collar to collar on the ring" {*u_group/g_collar*.u_collar/ring_si}
  "controller state into the scheduler" {u_scheduler/ctrl_busy* u_scheduler/ctrl_done* u_scheduler/ctrl_fail* u_scheduler/ctrl_error*}
  "collar enables into the scheduler" {u_scheduler/seq_collar_enable* u_scheduler/seq_sequential* u_scheduler/flash_*}
  "scheduler to the controllers" {u_scheduler/ctrl_start* u_scheduler/ctrl_abort* u_scheduler/cfg_locked}
  "collars into the analysers" {*u_group/*u_analyzer/fail_flag *u_group/*u_analyzer/fail_bits* *u_group/*u_analyzer/collar_active}
  "sequencer into the analysers" {*u_group/*u_analyzer/run_start *u_group/*u_analyzer/run_analysis *u_group/*u_analyzer/shadow_* *u_group/*u_analyzer/pass_end}
  "analysers into the repair registers" {*u_group/*u_repair/pending *u_group/*u_repair/result*}
  "analysis results into the repair controller" {u_repair_ctrl/analysis_*}
  "repair chain into the repair controller" {u_repair_ctrl/chain_so}
  "repair controller to the repair registers" {u_repair_ctrl/chain_si *u_group/*u_repair/chain_capture *u_group/*u_repair/chain_shift *u_group/*u_repair/chain_update *u_group/*u_repair/clear *u_group/*u_repair/apply}
  "flash controller to its collars" {*g_flash*.u_collar/test *g_flash*.u_collar/cmd* *g_flash*.u_collar/addr* *g_flash*.u_collar/wdata* *g_flash*.u_collar/pulse}
  "flash collars to the controller" {u_flash/bank_rdata* u_flash/bank_busy*}
  "flash controller into the scheduler" {u_flash/ctrl_busy u_flash/ctrl_done u_flash/ctrl_fail u_flash/ctrl_error}
  "warm reset into the units" {u_clk_reset/rst_out_n}
  "power-on reset into the units" {u_por_reset/rst_out_n}
}
# Each RAM group into the scheduler
foreach group {0 1 2 3} {
  lappend crossings "group $group into the scheduler"
  lappend crossings [lmap pin {ctrl_busy ctrl_done ctrl_fail ctrl_error seq_collar_enable* seq_sequential} {
    string cat *g_group*$group*.u_group/ $pin
  }]
}
foreach {label patterns} $crossings {
  set pins {}
  foreach pattern $patterns {
    set pins [concat $pins [get_pins -quiet $pattern]]
  }
  if {[llength $pins] == 0} {
    puts $summary "  $label: no such pins in this netlist"
    continue
  }
  set paths [find_timing_paths -through $pins -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $summary "  $label: no timed path"
    continue
  }
  set path [lindex $paths 0]
  puts $summary [format "  %s: %.1f ps, %d cells: %s -> %s" $label [get_property $path slack] \
    [path_cells $path] [register_name [get_property $path startpoint]] \
    [register_name [get_property $path endpoint]]]
}
close $summary
