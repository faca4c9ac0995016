# m42: the analyser's trial row count reset value, for types A, B and D
#
# The count is only read during the walk, and the pass_end that starts a walk
# clears it. We prove by 1-induction that the two copies keep every other
# register and every output equal, and the count equal while walking_reg is
# set. Every register is exposed as an output so the miter compares it, and
# the count is compared through a bound view that zeroes it outside the walk.
# Both copies start from one free state in that relation, which covers the
# encode and word stage registers without a reset and any reset that follows.

[tasks]
type_a
type_b
type_d

[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
type_a: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=0 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v proof_view.sv
type_b: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=1 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v proof_view.sv
type_d: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=3 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v proof_view.sv
prep -top cmb_redundancy_analyzer
flatten
memory_map
expose -dff w:* w:trial_rows_reg %d
expose w:u_proof_view.live_trial_rows
rename cmb_redundancy_analyzer gold
design -stash gold
type_a: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=0 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v proof_view.sv
type_b: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=1 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v proof_view.sv
type_d: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=3 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v proof_view.sv
prep -top cmb_redundancy_analyzer
flatten
memory_map
expose -dff w:* w:trial_rows_reg %d
expose w:u_proof_view.live_trial_rows
rename cmb_redundancy_analyzer gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
techmap -max_iter 1 -map start_map.v t:$assert

[files]
gold
gate

[file proof_view.sv]
module proof_view (
    input walking_reg,
    input [1:0] trial_rows_reg
);
  (* keep *) wire [1:0] live_trial_rows = walking_reg ? trial_rows_reg : 2'd0;
endmodule

bind cmb_redundancy_analyzer proof_view u_proof_view (.*);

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
