# m20: the issue stage's next-element pause reset value, for every group
#
# The pause register is only read when an element is loaded, which needs
# next_found_reg, and every prefetch that sets that flag loads the pause too.
# We prove by 1-induction that the two copies keep every other register and
# every output equal, and the pause equal whenever next_found_reg is set.
# Every register is exposed as an output so the miter compares it, and the
# pause is compared through a bound view that zeroes it while it is dead.
# Both copies start from one free state in that relation, which covers the
# registers without a reset and any reset that follows. CREDIT_DEPTH stays at
# its default because no credit logic reads the pause.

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
group0: read_slang --top cmb_seq_issue -G GROUP=0 -I gold/include gold/seq/cmb_addr_gen.v gold/seq/cmb_seq_element.v gold/seq/cmb_seq_issue.v proof_view.sv
group1: read_slang --top cmb_seq_issue -G GROUP=1 -I gold/include gold/seq/cmb_addr_gen.v gold/seq/cmb_seq_element.v gold/seq/cmb_seq_issue.v proof_view.sv
group2: read_slang --top cmb_seq_issue -G GROUP=2 -I gold/include gold/seq/cmb_addr_gen.v gold/seq/cmb_seq_element.v gold/seq/cmb_seq_issue.v proof_view.sv
group3: read_slang --top cmb_seq_issue -G GROUP=3 -I gold/include gold/seq/cmb_addr_gen.v gold/seq/cmb_seq_element.v gold/seq/cmb_seq_issue.v proof_view.sv
prep -top cmb_seq_issue
flatten
memory_map
expose -dff w:* w:next_pause_reg %d
expose w:u_proof_view.live_pause
rename cmb_seq_issue gold
design -stash gold
group0: read_slang --top cmb_seq_issue -G GROUP=0 -I gate/include gate/seq/cmb_addr_gen.v gate/seq/cmb_seq_element.v gate/seq/cmb_seq_issue.v proof_view.sv
group1: read_slang --top cmb_seq_issue -G GROUP=1 -I gate/include gate/seq/cmb_addr_gen.v gate/seq/cmb_seq_element.v gate/seq/cmb_seq_issue.v proof_view.sv
group2: read_slang --top cmb_seq_issue -G GROUP=2 -I gate/include gate/seq/cmb_addr_gen.v gate/seq/cmb_seq_element.v gate/seq/cmb_seq_issue.v proof_view.sv
group3: read_slang --top cmb_seq_issue -G GROUP=3 -I gate/include gate/seq/cmb_addr_gen.v gate/seq/cmb_seq_element.v gate/seq/cmb_seq_issue.v proof_view.sv
prep -top cmb_seq_issue
flatten
memory_map
expose -dff w:* w:next_pause_reg %d
expose w:u_proof_view.live_pause
rename cmb_seq_issue gate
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
    input next_found_reg,
    input [23:0] next_pause_reg
);
  (* keep *) wire [23:0] live_pause = next_found_reg ? next_pause_reg : 24'd0;
endmodule

bind cmb_seq_issue proof_view u_proof_view (.*);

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
