`verilator_config

// Inline every cell into its unit netlist. A cell kept as a module of its
// own costs one C++ object and one function per instance, which left a
// 100,000-cell build with 807 files that took hours to compile.
inline -module "*_ASAP7_75t_R"
