`verilator_config

// Keep every cell a module of its own. Inlining the 579,251 cells of the
// whole-block netlist ran its build past 10 GB.
no_inline -module "*_ASAP7_75t_R"
