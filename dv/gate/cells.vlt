`verilator_config

// Inline every cell into its unit netlist. A cell kept as a module of its
// own gets a C++ sub-object and functions for every instance, and a build of
// 100,000 cells then wrote 807 C++ files that compiled far too slowly.
inline -module "*_ASAP7_75t_R"
