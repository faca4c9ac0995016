`verilator_config

// One class per memory type, shared by every instance of that type. Inlined,
// these modules are copied into each of their 64 or 24 instances, which makes
// up about two fifths of the C++ of the top build.
no_inline -module "cmb_ring_node"
no_inline -module "cmb_redundancy_analyzer"
no_inline -module "cmb_repair_register"
no_inline -module "cmb_data_gen"
no_inline -module "cmb_addr_scramble"

// Coverage counts only the Verilog of rtl/, so every SystemVerilog file is off.
// A pattern on dv/ would also catch the RTL that unit file lists reach through
// dv/unit. Cover properties are user points, which coverage_off leaves alone.
coverage_off -file "*.sv"
coverage_off -file "*.svh"
