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
# With SYNTH_UNIT_DIR, the unit types of SYNTH_UNITS are black boxes, each
# bound to the netlist of its type from an earlier unit run
set units {}
set unit_dir {}
if {[info exists ::env(SYNTH_UNIT_DIR)] && $::env(SYNTH_UNIT_DIR) ne ""} {
  set unit_dir $::env(SYNTH_UNIT_DIR)
  set table [open $::env(SYNTH_UNITS)]
  foreach line [split [read $table] "\n"] {
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    lassign [split $line "\t"] name module params count match
    lappend units [list $name $module $count $match]
  }
  close $table
  foreach module [lsort -unique [lmap unit $units {lindex $unit 1}]] {
    lappend read_args --blackboxed-module $module
  }
}

yosys read_slang -F $filelist --top $top {*}$read_args {*}$param_args

# Bind each black-box instance to its type: the instances that the type's
# parameter terms select must be exactly as many as the table says, and no
# instance may stay unbound. A port whose width differs from the unit netlist
# stops the run.
foreach unit $units {
  lassign $unit name module count match
  yosys read_verilog -lib $unit_dir/$name/netlist.v
  yosys rename $module cmb_unit_$name
  set terms [list t:$module]
  if {$match ne "-"} {
    foreach term $match {
      lappend terms r:$term %i
    }
  }
  yosys select -assert-count $count {*}$terms
  yosys chtype -set cmb_unit_$name {*}$terms
}
foreach module [lsort -unique [lmap unit $units {lindex $unit 1}]] {
  yosys select -assert-none t:$module
}

# The bound cells still carry the RTL parameters, which the unit netlists
# no longer have
if {[llength $units] > 0} {
  yosys select t:cmb_unit_*
  yosys write_rtlil -selected $out/unit_cells.il
  yosys select -clear
  set file [open $out/unit_cells.il]
  set names {}
  foreach {- name} [regexp -all -inline -line {^\s*parameter\s+\\(\S+)} [read $file]] {
    lappend names $name
  }
  close $file
  yosys setparam {*}[concat {*}[lmap name [lsort -unique $names] {list -unset $name}]] t:cmb_unit_*
}
yosys logger -werror {Resizing cell port}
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

# Unit netlists in place of their boxes
foreach unit $units {
  lassign $unit name module
  yosys delete =cmb_unit_$name
  yosys read_verilog $unit_dir/$name/netlist.v
  yosys rename $module cmb_unit_$name
}
if {[llength $units] > 0} {
  yosys hierarchy -check -top $top
}

# Reports and netlist
yosys tee -q -o $out/area.rpt stat -top $top {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
if {[llength $boxes] > 0} {
  yosys write_verilog -noattr -blackboxes $out/boxes.v
}
