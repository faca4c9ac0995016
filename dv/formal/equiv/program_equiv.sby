# Equivalence of the program store at GROUP=2 COLLARS=18 with its version
# before the search element form check moved into cmb_seq_search_forms
# (commit 182caf6). Run by hand, outside CI and make formal, from the
# repository root:
#
#   rm -rf build/equiv && mkdir -p build/equiv/gold && cp -r rtl build/equiv/gate
#   git archive 182caf6 rtl | tar -x -C build/equiv/gold --strip-components=1
#   cp dv/formal/equiv/program_equiv.sby build/equiv/
#   (cd build/equiv && sby -f program_equiv.sby)
#
# slang flattens the new module into cmb_seq_program, so we rename its three
# registers to their old names, and both copies then expose every register
# (all of them end in _reg) as an output. The miter compares every output
# port and every register. As in collar_equiv.sby, each compare is assumed
# in the first step and asserted in the next, so from any state the two
# copies agree on they agree on every output and on the next state, for
# every input, reset included.

[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang --top cmb_seq_program -G GROUP=2 -G COLLARS=18 -I gold/include gold/seq/cmb_seq_program.v
prep -top cmb_seq_program
flatten
memory_map
expose -dff w:*_reg
rename -top gold
design -stash gold
read_slang --top cmb_seq_program -G GROUP=2 -G COLLARS=18 -I gate/include gate/seq/cmb_seq_search_forms.v gate/seq/cmb_seq_program.v
prep -top cmb_seq_program
flatten
memory_map
cd cmb_seq_program
rename u_search_forms.forms_pending_reg forms_pending_reg
rename u_search_forms.forms_length_reg forms_length_reg
rename u_search_forms.user_search_ok_reg user_search_ok_reg
cd
expose -dff w:*_reg
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
chformal -assert -remove
techmap -max_iter 1 -map compare_map.v t:$eqx

[files]
gold
gate

[file compare_map.v]
// Every compare of the miter is assumed in the first step, asserted after
(* techmap_celltype = "$eqx" *)
module compare_map (
    A,
    B,
    Y
);
  parameter A_SIGNED = 0;
  parameter B_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter B_WIDTH = 1;
  parameter Y_WIDTH = 1;
  input [A_WIDTH-1:0] A;
  input [B_WIDTH-1:0] B;
  output [Y_WIDTH-1:0] Y;
  wire start;

  assign Y = A === B;
  \$initstate first_step (.Y(start));
  \$assume start_equal (
      .A (Y[0]),
      .EN(start)
  );
  \$assert stay_equal (
      .A (Y[0]),
      .EN(!start)
  );
endmodule
