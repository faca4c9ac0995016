# m72: the compare line's grade output of a type without codewords
#
# cmb_ram_group feeds a line's compare_grade only to the collars of its own
# type, and a collar of type C, E, F or G never reads it. The proof joins one
# compare line to one collar of each such type, with every other port free,
# exposes every register and shows by 1-induction that both copies stay
# equal from one free state. Every compare of the miter is assumed in the
# first step and asserted in every later one.

[tasks]
type_c
type_e
type_f
type_g

[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
type_c: read_slang --top proof_line -G GROUP=0 -G COLLAR=8 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v proof_line.sv
type_e: read_slang --top proof_line -G GROUP=2 -G COLLAR=8 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v proof_line.sv
type_f: read_slang --top proof_line -G GROUP=3 -G COLLAR=0 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v proof_line.sv
type_g: read_slang --top proof_line -G GROUP=3 -G COLLAR=15 -I gold/include gold/collar/cmb_addr_scramble.v gold/collar/cmb_data_gen.v gold/collar/cmb_signature_crc.v gold/collar/cmb_ecc_register.v gold/collar/cmb_ring_node.v gold/collar/cmb_compare_desc.v gold/collar/cmb_ram_collar.v proof_line.sv
prep -top proof_line
flatten
memory_map
expose -dff
rename proof_line gold
design -stash gold
type_c: read_slang --top proof_line -G GROUP=0 -G COLLAR=8 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v proof_line.sv
type_e: read_slang --top proof_line -G GROUP=2 -G COLLAR=8 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v proof_line.sv
type_f: read_slang --top proof_line -G GROUP=3 -G COLLAR=0 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v proof_line.sv
type_g: read_slang --top proof_line -G GROUP=3 -G COLLAR=15 -I gate/include gate/collar/cmb_addr_scramble.v gate/collar/cmb_data_gen.v gate/collar/cmb_signature_crc.v gate/collar/cmb_ecc_register.v gate/collar/cmb_ring_node.v gate/collar/cmb_compare_desc.v gate/collar/cmb_ram_collar.v proof_line.sv
prep -top proof_line
flatten
memory_map
expose -dff
rename proof_line gate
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

[file proof_line.sv]
// One compare line and one collar of its type, as cmb_ram_group joins them
module proof_line (
    clk,
    rst_n,
    retimed_rst_n,
    tb_valid,
    tb_write,
    tb_compare,
    tb_masked,
    tb_bank,
    tb_row,
    tb_col,
    tb_background,
    tb_polarity,
    tb_element,
    tb_operation,
    tb_repeat,
    tb_first,
    tb_grade,
    tb_sigcheck,
    type_test,
    run_start,
    collar_test,
    collar_invalid,
    collar_active,
    run_transparent,
    run_ecc,
    pass_predict,
    pass_end,
    user_bg_a,
    user_bg_b,
    user_mask,
    fail_flag,
    fail_bits,
    fail_uncorrectable,
    ring_cmd,
    ring_reg,
    ring_si,
    ring_so,
    func_me,
    func_we,
    func_addr,
    func_waddr,
    func_wdata,
    func_bmask,
    mem_me,
    mem_we,
    mem_addr,
    mem_waddr,
    mem_wdata,
    mem_bmask,
    mem_rdata,
    mem_test,
    repair_bundle,
    repair_state,
    resource_write,
    resource_data,
    tb_search,
    tb_dont_care,
    tb_later,
    func_search,
    func_key,
    mem_search,
    mem_key,
    mem_hit,
    mem_multi_hit,
    mem_index
);

  parameter integer GROUP = 0;
  parameter integer COLLAR = 0;

  `include "cmb_memory_map.vh"

  localparam integer W = cmb_group_width(GROUP);
  localparam integer MEM_TYPE = cmb_collar_type(GROUP, COLLAR);
  localparam integer AW = cmb_type_addr_bits(MEM_TYPE);
  localparam integer DW = cmb_type_width(MEM_TYPE);

  input clk;
  input rst_n;
  input retimed_rst_n;
  input tb_valid;
  input tb_write;
  input tb_compare;
  input tb_masked;
  input [CMB_BANK_W-1:0] tb_bank;
  input [CMB_ROW_W-1:0] tb_row;
  input [CMB_COL_W-1:0] tb_col;
  input [2:0] tb_background;
  input tb_polarity;
  input [4:0] tb_element;
  input [2:0] tb_operation;
  input [3:0] tb_repeat;
  input tb_first;
  input tb_grade;
  input tb_sigcheck;
  input type_test;
  input run_start;
  input collar_test;
  input collar_invalid;
  input collar_active;
  input run_transparent;
  input run_ecc;
  input pass_predict;
  input pass_end;
  input [W-1:0] user_bg_a;
  input [W-1:0] user_bg_b;
  input [W-1:0] user_mask;
  output fail_flag;
  output [W-1:0] fail_bits;
  output fail_uncorrectable;
  input [1:0] ring_cmd;
  input [2:0] ring_reg;
  input ring_si;
  output ring_so;
  input func_me;
  input func_we;
  input [AW-1:0] func_addr;
  input [AW-1:0] func_waddr;
  input [DW-1:0] func_wdata;
  input [DW-1:0] func_bmask;
  output mem_me;
  output mem_we;
  output [AW-1:0] mem_addr;
  output [AW-1:0] mem_waddr;
  output [DW-1:0] mem_wdata;
  output [DW-1:0] mem_bmask;
  input [DW-1:0] mem_rdata;
  output mem_test;
  input [CMB_REPAIR_W-1:0] repair_bundle;
  input [1:0] repair_state;
  output resource_write;
  output [CMB_REPAIR_W-1:0] resource_data;
  input tb_search;
  input tb_dont_care;
  input tb_later;
  input func_search;
  input [CMB_KEY_W-1:0] func_key;
  output mem_search;
  output [CMB_KEY_W-1:0] mem_key;
  input mem_hit;
  input mem_multi_hit;
  input [CMB_INDEX_W-1:0] mem_index;

  wire [DW-1:0] compare_expected;
  wire [AW-1:0] compare_address;
  wire [4:0] compare_element;
  wire [2:0] compare_operation;
  wire [3:0] compare_repeat;
  wire compare_polarity;
  wire compare_first;
  wire compare_grade;
  wire compare_enabled;
  wire compare_search;

  cmb_compare_desc #(
      .GROUP   (GROUP),
      .MEM_TYPE(MEM_TYPE)
  ) u_compare_desc (.*);

  cmb_ram_collar #(
      .GROUP (GROUP),
      .COLLAR(COLLAR)
  ) u_collar (.*);

endmodule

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
