# Timing constraints of a unit in the OpenROAD flow, in ASAP7 units (ps)

set clk_period 2222
set tck_period 20000

# Port delays as a fraction of the period of the port's clock, with the
# earliest arrival or requirement at the clock edge
set io_max_fraction 0.3
set io_min_delay 0

# Ports timed to TCK: the TAP pins and the TCK side of cmb_tap_regif
set tck_port_patterns {tdi tms trst_n tdo tdo_en tck_* tap_* reg_access_* status_snapshot*}

# The reset inputs fan out to every flop and stay untimed until placement has
# buffered them. reset_delays.tcl gives them the same delays before CTS.
set reset_port_patterns {*rst_n por_n trst_n}

proc port_matches {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

create_clock -name clk -period $clk_period [get_ports -quiet clk]

# TCK and clk meet in the TAP crossing. As in cmb.sdc, every path between
# the clocks is bounded to one clk period of data path and has no hold check,
# so that the command, answer and snapshot buses settle within the
# synchronizer latency of their request or acknowledge.
if {[llength [get_ports -quiet tck]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck]
  if {[llength [get_ports -quiet clk]] > 0} {
    foreach {from to} {clk tck tck clk} {
      set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $clk_period
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# Data ports by clock
set clk_inputs {}
set tck_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "tck" || [port_matches $name $reset_port_patterns]} {
    continue
  }
  if {[port_matches $name $tck_port_patterns]} {
    lappend tck_inputs $port
  } else {
    lappend clk_inputs $port
  }
}
set clk_outputs {}
set tck_outputs {}
foreach port [all_outputs] {
  if {[port_matches [get_full_name $port] $tck_port_patterns]} {
    lappend tck_outputs $port
  } else {
    lappend clk_outputs $port
  }
}

# Port delays
foreach {clock period inputs outputs} [list \
    clk $clk_period $clk_inputs $clk_outputs \
    tck $tck_period $tck_inputs $tck_outputs] {
  set max_delay [expr {$io_max_fraction * $period}]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max $max_delay $inputs
    set_input_delay -clock $clock -min $io_min_delay $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max $max_delay $outputs
    set_output_delay -clock $clock -min $io_min_delay $outputs
  }
}
