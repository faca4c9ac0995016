# Reset port delays, added before CTS once placement has buffered the resets.
# They follow the rule of cmb_pnr.sdc and reach every later stage through the
# SDC that CTS writes.

set io_max_fraction 0.3
set io_min_delay 0

foreach port [all_inputs] {
  set name [get_full_name $port]
  if {![string match *rst_n $name] && $name ne "por_n" && $name ne "trst_n"} {
    continue
  }
  if {$name eq "trst_n" || [string match tck_* $name]} {
    set clock tck
  } else {
    set clock clk
  }
  if {[llength [get_clocks -quiet $clock]] == 0} {
    error "reset port $name has no clock $clock"
  }
  set period [get_property [get_clocks $clock] period]
  set_input_delay -clock $clock -max [expr {$io_max_fraction * $period}] $port
  set_input_delay -clock $clock -min $io_min_delay $port
  puts "reset port $name: input delay on $clock"
}

source [file join [file dirname [info script]] repair_limits.tcl]
