# Equivalence of the redundancy analyser of commit cfcf2be (gold) with the
# one in rtl/ (gate), for types A, B and D. Run by hand from this folder, not
# in CI; the gold copy and the work folders go under build/:
#
#   mkdir -p ../../../build/formal/equiv_gold
#   git -C ../../.. archive cfcf2be rtl/include rtl/repair | tar -x -C ../../../build/formal/equiv_gold
#   sby -f --prefix ../../../build/formal/analyzer_equiv analyzer_equiv.sby
#
# Both copies are reset together in the first cycle and get the same free
# inputs after it, and analyzer_equiv_top.sv asserts from the second cycle on
# that every output and every register of the two is equal. The encode and
# word stage registers are compared through a view that zeroes them while
# their valid register is clear, because rtl/ clears or holds them then. The
# proof is by k-induction of depth 2, so it holds for runs of any length.

[tasks]
type_a
type_b
type_d

[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
type_a: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=0 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v proof_view.sv
type_b: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=1 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v proof_view.sv
type_d: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=3 -I gold/include gold/repair/cmb_analyzer_encode.v gold/repair/cmb_analyzer_alloc.v gold/repair/cmb_redundancy_analyzer.v proof_view.sv
prep -top cmb_redundancy_analyzer
flatten
memory_map
expose -dff w:* w:enc_count_reg w:enc_io_reg w:word_row_reg w:word_count_reg w:word_io_reg %u %u %u %u %d
expose w:u_proof_view.live_*
rename cmb_redundancy_analyzer gold
design -stash gold
type_a: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=0 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v proof_view.sv
type_b: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=1 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v proof_view.sv
type_d: read_slang --top cmb_redundancy_analyzer -G MEM_TYPE=3 -I gate/include gate/repair/cmb_analyzer_encode.v gate/repair/cmb_analyzer_alloc.v gate/repair/cmb_redundancy_analyzer.v proof_view.sv
prep -top cmb_redundancy_analyzer
flatten
memory_map
expose -dff w:* w:enc_count_reg w:enc_io_reg w:word_row_reg w:word_count_reg w:word_io_reg %u %u %u %u %d
expose w:u_proof_view.live_*
rename cmb_redundancy_analyzer gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
type_a: read_verilog -formal -DDW=144 analyzer_equiv_top.sv
type_b: read_verilog -formal -DDW=72 analyzer_equiv_top.sv
type_d: read_verilog -formal -DDW=72 analyzer_equiv_top.sv
hierarchy -top analyzer_equiv_top
proc
flatten

[files]
gold ../../../build/formal/equiv_gold/rtl
gate ../../../rtl
analyzer_equiv_top.sv

[file proof_view.sv]
// The encode and word stage data as far as a later stage reads it
module proof_view #(
    parameter int W = 32,
    parameter int PW = 12
) (
    input logic enc_valid_reg,
    input logic [2:0] enc_count_reg,
    input logic [W-1:0] enc_io_reg,
    input logic word_valid_reg,
    input logic [PW-1:0] word_row_reg,
    input logic [2:0] word_count_reg,
    input logic [W-1:0] word_io_reg
);
  (* keep *) wire [2:0] live_enc_count = enc_valid_reg ? enc_count_reg : 3'd0;
  (* keep *) wire [W-1:0] live_enc_io = enc_valid_reg ? enc_io_reg : '0;
  (* keep *) wire [PW-1:0] live_word_row = word_valid_reg ? word_row_reg : '0;
  (* keep *) wire [2:0] live_word_count = word_valid_reg ? word_count_reg : 3'd0;
  (* keep *) wire [W-1:0] live_word_io = word_valid_reg ? word_io_reg : '0;
endmodule

bind cmb_redundancy_analyzer proof_view #(
    .W (LOWEST * IO_W),
    .PW(PW)
) u_proof_view (
    .*
);
