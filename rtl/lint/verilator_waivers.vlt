// Lint waivers for Verilator -Wall
// Every waiver names its rule and file and has its reason on the line above.

`verilator_config
