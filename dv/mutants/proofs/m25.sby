# m25: the March C- table's default arm, on the whole sequencer of group 0
#
# The fetch port shows the arm only for an element index past 5 with the
# March C- program selected, and the issue stage never fetches one. Three
# tasks make the proof, and every one must pass.
#
# scheduler: cmb_scheduler raises ctrl_start only while cfg_locked is set.
# cmb_top wires both straight to every sequencer, and the other two tasks
# assume it.
#
# invariant: on the clean sequencer from reset, the issue stage is idle
# unless the pass control is in setup or run, and outside idle a selected
# March C- program leaves the slot map above element 5 clear. A prefetch
# happens only in select, setup or run, and takes the lowest slot, so its
# index stays below 6. RUN_CFG cannot change while the run is busy or the
# scheduler holds cfg_locked, so the slot map is never a cycle stale there.
#
# equal: both copies expose every register as an output, and each compare of
# the miter is assumed in the first step and asserted in every later one, so
# the copies start from one free state and must stay equal (1-induction). The
# invariant is assumed of the clean copy only, because assuming it of the
# mutated copy would hide a state in which that copy breaks it. Group 0 is
# enough because GROUP sets only the fail bit width and the collar tables,
# and neither reaches the March C- table or the fetch path.

[tasks]
scheduler
invariant
equal

[options]
mode prove
depth 1

[engines]
scheduler: smtbmc boolector
invariant: smtbmc boolector
equal: smtbmc bitwuzla

[script]
scheduler:
read_slang --top cmb_scheduler -I gold/include gold/sched/cmb_scheduler.v proof_scheduler.sv
prep -top cmb_scheduler
flatten
memory_map
chformal -lower
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w cmb_scheduler
--

invariant:
read_slang --top cmb_ram_sequencer -G GROUP=0 -I gold/include gold/seq/cmb_addr_gen.v gold/seq/cmb_ring_master.v gold/seq/cmb_seq_pass.v gold/seq/cmb_seq_search_forms.v gold/seq/cmb_seq_program.v gold/seq/cmb_seq_element.v gold/seq/cmb_seq_issue.v gold/seq/cmb_seq_regs.v gold/seq/cmb_ram_sequencer.v proof_sequencer.sv
prep -top cmb_ram_sequencer
flatten
memory_map
chformal -lower
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w cmb_ram_sequencer
--

equal:
read_slang --top cmb_ram_sequencer -G GROUP=0 -I gold/include gold/seq/cmb_addr_gen.v gold/seq/cmb_ring_master.v gold/seq/cmb_seq_pass.v gold/seq/cmb_seq_search_forms.v gold/seq/cmb_seq_program.v gold/seq/cmb_seq_element.v gold/seq/cmb_seq_issue.v gold/seq/cmb_seq_regs.v gold/seq/cmb_ram_sequencer.v proof_sequencer.sv
prep -top cmb_ram_sequencer
flatten
memory_map
chformal -lower
chformal -assert -assert2assume
expose -dff
rename cmb_ram_sequencer gold
design -stash gold
read_slang --top cmb_ram_sequencer -G GROUP=0 -I gate/include gate/seq/cmb_addr_gen.v gate/seq/cmb_ring_master.v gate/seq/cmb_seq_pass.v gate/seq/cmb_seq_search_forms.v gate/seq/cmb_seq_program.v gate/seq/cmb_seq_element.v gate/seq/cmb_seq_issue.v gate/seq/cmb_seq_regs.v gate/seq/cmb_ram_sequencer.v proof_sequencer.sv
prep -top cmb_ram_sequencer
flatten
memory_map
chformal -lower
chformal -assert -remove
expose -dff
rename cmb_ram_sequencer gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# One check per compared port, which lets the solver substitute equal state
chformal -assert -remove
techmap -max_iter 1 -map compare_map.v t:$eqx
--

[files]
gold
gate

[file proof_sequencer.sv]
module proof_sequencer_check (
    input ctrl_start,
    input cfg_locked,
    input [1:0] program_select,
    input [31:0] slot_map,
    input [2:0] pass_state,
    input [2:0] issue_state
);
  localparam [1:0] PROGRAM_MARCH = 2'd0;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] G_IDLE = 3'd0;

  always @* begin
    assume (!ctrl_start || cfg_locked);
    assert (issue_state == G_IDLE || pass_state == ST_SETUP || pass_state == ST_RUN);
    assert (program_select != PROGRAM_MARCH || pass_state == ST_IDLE || slot_map[31:6] == 26'd0);
  end
endmodule

bind cmb_ram_sequencer proof_sequencer_check u_proof_check (
    .ctrl_start    (ctrl_start),
    .cfg_locked    (cfg_locked),
    .program_select(program_select),
    .slot_map      (slot_map),
    .pass_state    (u_pass.state_reg),
    .issue_state   (u_issue.state_reg)
);

[file proof_scheduler.sv]
module proof_scheduler_check (
    input [4:0] ctrl_start,
    input cfg_locked
);
  always @* assert (ctrl_start == 5'd0 || cfg_locked);
endmodule

bind cmb_scheduler proof_scheduler_check u_proof_check (.*);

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
