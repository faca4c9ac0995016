// Lint waivers for Verilator -Wall
// Every waiver names its rule and file and has its reason on the line above.

`verilator_config

// The group leaves open the shadow outputs that feed the diagnosis capture,
// which is not built yet
lint_off -rule PINCONNECTEMPTY -file "*/top/cmb_ram_group.v"
