# Synthesis onto the ASAP7 RVT cells at the slow corner

set top $::env(SYNTH_TOP)
set filelist $::env(SYNTH_F)
set out $::env(SYNTH_OUT)
set libs $::env(SYNTH_LIBS)

# Top-level parameter overrides, for example "GROUP=3 COLLAR=0"
set param_args {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach param $::env(SYNTH_PARAMS) {
    lappend param_args -G $param
  }
}

# Keep the hierarchy unless SYNTH_FLATTEN is 1. slang then writes one module
# per instance, so a unit is optimized and mapped alone and no flat netlist
# of the whole block is ever built.
set flatten [expr {[info exists ::env(SYNTH_FLATTEN)] && $::env(SYNTH_FLATTEN) eq "1"}]
if {$flatten} {
  set read_args {}
  set synth_args {-flatten}
} else {
  set read_args {--keep-hierarchy}
  set synth_args {}
}

# Target for abc in ps, the 450 MHz test clock
set clk_period 2222

# Cells the ASAP7 platform keeps out of synthesis
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# Read
foreach lib $libs {
  yosys read_liberty -lib $lib
}
yosys read_slang -F $filelist --top $top {*}$read_args {*}$param_args
yosys hierarchy -check -top $top

# Modules left out of a reduced run (Yosys patterns) become empty boxes
file delete -force $out/boxes.v
set boxes {}
if {[info exists ::env(SYNTH_BLACKBOX)]} {
  set boxes $::env(SYNTH_BLACKBOX)
}
if {[llength $boxes] > 0} {
  yosys blackbox {*}$boxes
  yosys hierarchy -top $top
}

# Generic synthesis
yosys synth -top $top {*}$synth_args

# Map to cells
yosys dfflibmap {*}$lib_args {*}$dont_use_args
yosys opt_clean

# abc buffers high-fanout nets only when given a driver and a load, which
# are the platform's own ABC_DRIVER_CELL and ABC_LOAD_IN_FF (fF)
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -D $clk_period -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
yosys setundef -zero
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y

# Cells named after the nets they drive, so timing paths point back to the RTL
yosys autoname

# Anything left unmapped
yosys select -assert-none t:\$*

# Reports and netlist
yosys tee -q -o $out/area.rpt stat -top $top {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
if {[llength $boxes] > 0} {
  yosys write_verilog -noattr -blackboxes $out/boxes.v
}
