`verilator_config

// Coverage counts only the Verilog of rtl/, so every SystemVerilog file is off.
// A pattern on dv/ would also catch the RTL that unit file lists reach through
// dv/unit. Cover properties are user points, which coverage_off leaves alone.
coverage_off -file "*.sv"
coverage_off -file "*.svh"
