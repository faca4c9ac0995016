// Sequencer testbench classes
package tb_seq_pkg;

  `include "cmb_memory_map.vh"
  `include "tb_seq_model.svh"
  `include "tb_seq_env.svh"

endpackage
