# Timing constraints for cmb_top and its units, in ASAP7 units (ps)

set clk_period 2222
set tck_period 20000

# Port delays as a fraction of the period of the port's clock
set io_max_fraction 0.3
set io_min_delay 0

# Ports timed to TCK: the TAP pins and the TCK side of cmb_tap_regif
set tck_port_patterns {tdi tms trst_n tdo tdo_en tck_* tap_* reg_access_* status_snapshot*}

proc is_tck_port {name} {
  foreach pattern $::tck_port_patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

create_clock -name clk -period $clk_period [get_ports clk]

# TCK and clk meet in the TAP crossing, through its synchronizer wrappers and
# through the command, answer and snapshot registers. Those buses hold still
# while the other side samples them only if they settle within the
# synchronizer latency of their request or acknowledge, which is at least two
# clk periods. So every path between the clocks is bounded to one clk period
# of data path, without clock latency, and has no hold check, because the
# edges of the two clocks have no fixed relation.
if {[llength [get_ports -quiet tck]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck]
  foreach {from to} {clk tck tck clk} {
    set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $clk_period
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

# Split the data ports by clock
set clk_inputs {}
set tck_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "tck"} {
    continue
  }
  if {[is_tck_port $name]} {
    lappend tck_inputs $port
  } else {
    lappend clk_inputs $port
  }
}
set clk_outputs {}
set tck_outputs {}
foreach port [all_outputs] {
  if {[is_tck_port [get_full_name $port]]} {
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

# The synchronized resets reach every unit of cmb_top, and placement buffers
# them. Until then they start at the synchronizer's output at 30% of the
# period, as the reset ports of a unit do in syn/pnr/reset_delays.tcl, in place
# of one unbuffered gate driving the whole block. OpenSTA counts the buffers
# right behind that point as part of the tree, at no delay. The retimed copy
# of the warm reset fans out to the register path and the repair landings in
# the same way and is treated the same. A copy that synthesis has removed is
# skipped.
foreach {sync clock period} [list u_clk_reset clk $clk_period u_por_reset clk $clk_period \
    u_tck_reset tck $tck_period u_tck_por_reset tck $tck_period] {
  if {[llength [get_cells -quiet $sync]] == 0} {
    continue
  }
  foreach net {rst_out_n retimed_rst_n} {
    set output {}
    foreach pin [get_pins -of_objects [get_cells $sync/*] -filter "direction==output"] {
      if {[get_full_name [get_nets -of_objects $pin]] eq "$sync/$net"} {
        lappend output $pin
      }
    }
    if {$net eq "retimed_rst_n" && [llength $output] == 0} {
      continue
    }
    if {[llength $output] != 1} {
      error "reset synchronizer $sync: expected one driver of $net, found [llength $output]"
    }
    set_disable_timing [get_cells -of_objects $output]
    set_input_delay -clock $clock -max [expr {$io_max_fraction * $period}] $output
    set_input_delay -clock $clock -min $io_min_delay $output
  }
}
