# Equivalence of the RAM collar modules with their versions before the
# rewrite that evaluates idle logic only when it is used (commit cfcf2be).
# Run by hand, outside CI and make formal, from the repository root:
#
#   rm -rf build/equiv && mkdir -p build/equiv/gold && cp -r rtl build/equiv/gate
#   git archive cfcf2be rtl | tar -x -C build/equiv/gold --strip-components=1
#   cp dv/formal/equiv/collar_equiv.sby build/equiv/
#   (cd build/equiv && sby -f -j 2 collar_equiv.sby)
#
# Each task elaborates one module at one parameter set of cmb_top twice, from
# gold/ and gate/, and exposes every register as an output (expose -dff), so
# the miter compares every output port and every register. Both copies
# start from one free state, which includes every reset state and every
# value of the registers without a reset, and every input is free in every
# cycle. Each compare is assumed in the first step and asserted in the next
# (the techmap below), so the proof is a 1-induction: from any state the two
# copies agree on, they agree on every output and on the next state, for
# every input. That holds at every depth from reset. The collar tasks
# include the ring node, data generator, scrambler, CRC and ECC register
# of each type; the compare-line, ring-node and data-generator tasks take
# those modules alone with their own ports free.

[tasks]
collar_g0_a
collar_g0_b
collar_g0_c
collar_g2_d
collar_g2_e
collar_g3_f
collar_g3_e
collar_g3_g
desc_g0_a
desc_g0_b
desc_g0_c
desc_g2_d
desc_g2_e
desc_g3_f
desc_g3_e
desc_g3_g
ring_a
ring_b
ring_c
ring_d
ring_e
ring_f
ring_g
gen_a
gen_b
gen_c
gen_d
gen_e
gen_f
gen_g

[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
collar_g0_a: read_slang --top cmb_ram_collar -G GROUP=0 -G COLLAR=0 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
collar_g0_b: read_slang --top cmb_ram_collar -G GROUP=0 -G COLLAR=4 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
collar_g0_c: read_slang --top cmb_ram_collar -G GROUP=0 -G COLLAR=8 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
collar_g2_d: read_slang --top cmb_ram_collar -G GROUP=2 -G COLLAR=0 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
collar_g2_e: read_slang --top cmb_ram_collar -G GROUP=2 -G COLLAR=8 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
collar_g3_f: read_slang --top cmb_ram_collar -G GROUP=3 -G COLLAR=0 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
collar_g3_e: read_slang --top cmb_ram_collar -G GROUP=3 -G COLLAR=4 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
collar_g3_g: read_slang --top cmb_ram_collar -G GROUP=3 -G COLLAR=8 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
desc_g0_a: read_slang --top cmb_compare_desc -G GROUP=0 -G MEM_TYPE=0 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
desc_g0_b: read_slang --top cmb_compare_desc -G GROUP=0 -G MEM_TYPE=1 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
desc_g0_c: read_slang --top cmb_compare_desc -G GROUP=0 -G MEM_TYPE=2 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
desc_g2_d: read_slang --top cmb_compare_desc -G GROUP=2 -G MEM_TYPE=3 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
desc_g2_e: read_slang --top cmb_compare_desc -G GROUP=2 -G MEM_TYPE=4 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
desc_g3_f: read_slang --top cmb_compare_desc -G GROUP=3 -G MEM_TYPE=5 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
desc_g3_e: read_slang --top cmb_compare_desc -G GROUP=3 -G MEM_TYPE=4 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
desc_g3_g: read_slang --top cmb_compare_desc -G GROUP=3 -G MEM_TYPE=6 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
ring_a: read_slang --top cmb_ring_node -G MEM_TYPE=0 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
ring_b: read_slang --top cmb_ring_node -G MEM_TYPE=1 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
ring_c: read_slang --top cmb_ring_node -G MEM_TYPE=2 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
ring_d: read_slang --top cmb_ring_node -G MEM_TYPE=3 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
ring_e: read_slang --top cmb_ring_node -G MEM_TYPE=4 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
ring_f: read_slang --top cmb_ring_node -G MEM_TYPE=5 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
ring_g: read_slang --top cmb_ring_node -G MEM_TYPE=6 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
gen_a: read_slang --top cmb_data_gen -G MEM_TYPE=0 -G WIDTH=144 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
gen_b: read_slang --top cmb_data_gen -G MEM_TYPE=1 -G WIDTH=144 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
gen_c: read_slang --top cmb_data_gen -G MEM_TYPE=2 -G WIDTH=144 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
gen_d: read_slang --top cmb_data_gen -G MEM_TYPE=3 -G WIDTH=72 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
gen_e: read_slang --top cmb_data_gen -G MEM_TYPE=4 -G WIDTH=72 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
gen_f: read_slang --top cmb_data_gen -G MEM_TYPE=5 -G WIDTH=128 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
gen_g: read_slang --top cmb_data_gen -G MEM_TYPE=6 -G WIDTH=128 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v
prep
flatten
memory_map
expose -dff
rename -top gold
design -stash gold
collar_g0_a: read_slang --top cmb_ram_collar -G GROUP=0 -G COLLAR=0 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
collar_g0_b: read_slang --top cmb_ram_collar -G GROUP=0 -G COLLAR=4 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
collar_g0_c: read_slang --top cmb_ram_collar -G GROUP=0 -G COLLAR=8 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
collar_g2_d: read_slang --top cmb_ram_collar -G GROUP=2 -G COLLAR=0 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
collar_g2_e: read_slang --top cmb_ram_collar -G GROUP=2 -G COLLAR=8 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
collar_g3_f: read_slang --top cmb_ram_collar -G GROUP=3 -G COLLAR=0 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
collar_g3_e: read_slang --top cmb_ram_collar -G GROUP=3 -G COLLAR=4 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
collar_g3_g: read_slang --top cmb_ram_collar -G GROUP=3 -G COLLAR=8 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
desc_g0_a: read_slang --top cmb_compare_desc -G GROUP=0 -G MEM_TYPE=0 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
desc_g0_b: read_slang --top cmb_compare_desc -G GROUP=0 -G MEM_TYPE=1 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
desc_g0_c: read_slang --top cmb_compare_desc -G GROUP=0 -G MEM_TYPE=2 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
desc_g2_d: read_slang --top cmb_compare_desc -G GROUP=2 -G MEM_TYPE=3 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
desc_g2_e: read_slang --top cmb_compare_desc -G GROUP=2 -G MEM_TYPE=4 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
desc_g3_f: read_slang --top cmb_compare_desc -G GROUP=3 -G MEM_TYPE=5 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
desc_g3_e: read_slang --top cmb_compare_desc -G GROUP=3 -G MEM_TYPE=4 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
desc_g3_g: read_slang --top cmb_compare_desc -G GROUP=3 -G MEM_TYPE=6 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
ring_a: read_slang --top cmb_ring_node -G MEM_TYPE=0 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
ring_b: read_slang --top cmb_ring_node -G MEM_TYPE=1 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
ring_c: read_slang --top cmb_ring_node -G MEM_TYPE=2 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
ring_d: read_slang --top cmb_ring_node -G MEM_TYPE=3 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
ring_e: read_slang --top cmb_ring_node -G MEM_TYPE=4 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
ring_f: read_slang --top cmb_ring_node -G MEM_TYPE=5 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
ring_g: read_slang --top cmb_ring_node -G MEM_TYPE=6 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
gen_a: read_slang --top cmb_data_gen -G MEM_TYPE=0 -G WIDTH=144 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
gen_b: read_slang --top cmb_data_gen -G MEM_TYPE=1 -G WIDTH=144 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
gen_c: read_slang --top cmb_data_gen -G MEM_TYPE=2 -G WIDTH=144 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
gen_d: read_slang --top cmb_data_gen -G MEM_TYPE=3 -G WIDTH=72 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
gen_e: read_slang --top cmb_data_gen -G MEM_TYPE=4 -G WIDTH=72 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
gen_f: read_slang --top cmb_data_gen -G MEM_TYPE=5 -G WIDTH=128 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
gen_g: read_slang --top cmb_data_gen -G MEM_TYPE=6 -G WIDTH=128 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v
prep
flatten
memory_map
expose -dff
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
