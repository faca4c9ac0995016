# m95: the pass control's table of collars with an analyser starts all ones
#
# The table only masks the collars whose walks hold the run's end, and
# cmb_ram_group ties the busy line of every collar without an analyser low,
# so the extra bits of walk_collars_reg are never read. The proof joins the
# pass control to busy lines tied as the group ties them, for every group at
# the collar count that cmb_top gives it, and shows by 1-induction that both
# copies keep every other register and every output equal, and
# walk_collars_reg equal on the collars with an analyser. Both copies start
# from one free state in that relation.

[tasks]
group0
group1
group2
group3

[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
group0: read_slang --top proof_pass -G GROUP=0 -G COLLARS=16 -I gold/include gold/seq/cmb_seq_pass.v proof_pass.sv
group1: read_slang --top proof_pass -G GROUP=1 -G COLLARS=16 -I gold/include gold/seq/cmb_seq_pass.v proof_pass.sv
group2: read_slang --top proof_pass -G GROUP=2 -G COLLARS=18 -I gold/include gold/seq/cmb_seq_pass.v proof_pass.sv
group3: read_slang --top proof_pass -G GROUP=3 -G COLLARS=16 -I gold/include gold/seq/cmb_seq_pass.v proof_pass.sv
prep -top proof_pass
flatten
memory_map
expose -dff w:* w:*walk_collars_reg %d
expose w:*live_walks
rename proof_pass gold
design -stash gold
group0: read_slang --top proof_pass -G GROUP=0 -G COLLARS=16 -I gate/include gate/seq/cmb_seq_pass.v proof_pass.sv
group1: read_slang --top proof_pass -G GROUP=1 -G COLLARS=16 -I gate/include gate/seq/cmb_seq_pass.v proof_pass.sv
group2: read_slang --top proof_pass -G GROUP=2 -G COLLARS=18 -I gate/include gate/seq/cmb_seq_pass.v proof_pass.sv
group3: read_slang --top proof_pass -G GROUP=3 -G COLLARS=16 -I gate/include gate/seq/cmb_seq_pass.v proof_pass.sv
prep -top proof_pass
flatten
memory_map
expose -dff w:* w:*walk_collars_reg %d
expose w:*live_walks
rename proof_pass gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
techmap -max_iter 1 -map start_map.v t:$assert

[files]
gold
gate

[file proof_pass.sv]
// The pass control with its busy lines tied as cmb_ram_group ties them
module proof_pass #(
    parameter integer GROUP = 0,
    parameter integer COLLARS = 16
) (
    input clk,
    input rst_n,
    input ctrl_start,
    input ctrl_abort,
    output ctrl_busy,
    output ctrl_done,
    output ctrl_fail,
    output ctrl_error,
    output seq_sequential,
    output [(GROUP == 2 ? 18 : 16)-1:0] seq_collar_enable,
    input [COLLARS-1:0] collar_enable,
    input [COLLARS-1:0] collar_valid,
    input sequential_mode,
    input transparent_mode,
    input ecc_mode,
    input [4:0] run_options,
    input [4:0] resume_collar,
    input diagnosis,
    input [COLLARS-1:0] walk_busy,
    input slots_done,
    input fail_flag,
    input fail_uncorrectable,
    input [COLLARS-1:0] collar_uncorrectable,
    output pass_prime,
    output pass_setup,
    output issue_stop,
    output [2:0] pass_type,
    output [4:0] pass_collar,
    output [2:0] pass_latency,
    output [1:0] pass_bank_bits,
    output [3:0] pass_row_bits,
    output [1:0] pass_col_bits,
    output run_start,
    output [COLLARS-1:0] collar_test,
    output [COLLARS-1:0] collar_invalid,
    output [COLLARS-1:0] collar_active,
    output pass_end,
    output run_logging,
    output run_drop,
    output run_bitmap,
    output run_resume,
    output run_analysis,
    output run_apply_end,
    output run_transparent,
    output run_ecc,
    output pass_predict,
    output status_done,
    output status_fail,
    output status_corrected,
    output status_aborted,
    output status_invalid,
    output [COLLARS-1:0] done_map,
    output [COLLARS-1:0] fail_map,
    output [COLLARS-1:0] invalid_map
);

  `include "cmb_memory_map.vh"

  wire [COLLARS-1:0] analysis_busy;

  for (genvar collar = 0; collar < COLLARS; collar++) begin : g_busy
    if (cmb_type_repairable(cmb_collar_type(GROUP, collar)) != 0) begin : g_analyser
      assign analysis_busy[collar] = walk_busy[collar];
    end else begin : g_none
      assign analysis_busy[collar] = 1'b0;
    end
  end

  cmb_seq_pass #(
      .GROUP  (GROUP),
      .COLLARS(COLLARS)
  ) u_pass (.*);

endmodule

// The walk set on the collars with an analyser, from the clean table
module proof_view #(
    parameter integer GROUP = 0,
    parameter integer COLLARS = 16
) (
    input [COLLARS-1:0] walk_collars_reg
);

  `include "cmb_memory_map.vh"

  logic [COLLARS-1:0] analysers;

  always_comb begin
    for (int collar = 0; collar < COLLARS; collar++)
      analysers[collar] = cmb_type_repairable(cmb_collar_type(GROUP, collar)) != 0;
  end

  (* keep *) wire [COLLARS-1:0] live_walks = walk_collars_reg & analysers;
endmodule

bind cmb_seq_pass proof_view #(
    .GROUP  (GROUP),
    .COLLARS(COLLARS)
) u_proof_view (.*);

[file start_map.v]
// The miter's check becomes an assumption in the first step
(* techmap_celltype = "$assert" *)
module start_map (
    A,
    EN
);
  input A;
  input EN;
  wire start;

  \$initstate first_step (.Y(start));
  \$assume start_equal (
      .A (A),
      .EN(EN & start)
  );
  \$assert stay_equal (
      .A (A),
      .EN(EN & ~start)
  );
endmodule
