==============
Implementation
==============

We take the block to gates with Yosys and OpenSTA at the ASAP7 slow corner
(``make synth``), and lay out every unit type at its largest parameter set
with the stock OpenROAD flow for ASAP7 (``make pnr``). The whole block has
about 742,000 cells, far more than the machine can place and route in one
run, so the layout goes unit by unit. Both flows use the test clock at
2.222 ns (450 MHz) and TCK at 20 ns (50 MHz).

Synthesis of the whole block
----------------------------

``make synth`` builds cmb_top bottom-up. Every row of ``syn/units.tsv`` is
synthesized once, alone and flattened, three Yosys runs at a time. The glue
of cmb_top and of the four RAM groups is then read with every unit module as
a black box, and each black box is bound to the netlist of its row. The fifth
column of ``syn/units.tsv`` names the instance parameters that pick out a
row's instances (``W=144 MEM_TYPE=0`` for the type A collars, for example).
The run stops when a row does not select exactly its instance count, when a
box is left unbound, or when a port width differs from the unit netlist.
OpenSTA then links the whole hierarchical netlist with ``syn/cmb.sdc``.

Collars of one row share one netlist. ``COLLAR`` only selects the memory
type, and ``GROUP`` only the type and the group's widths, which are equal for
groups 0 and 1. We checked this by elaborating each of the 64 collars alone
and comparing them without attributes and parameter names: they fall into
exactly the eight classes of the collar rows. The sequencers, diagnosis
captures and compare lines of groups 0 and 1 are identical in the same way.

Before placement every synchronized reset has one unbuffered driver, which in
the whole block carries 406 pins and alone costs 1.3 ns. ``syn/cmb.sdc``
therefore starts each synchronized reset at its synchronizer's output at 30%
of the clock period, the same rule that ``syn/pnr/reset_delays.tcl`` applies
to the reset ports of a unit once placement has buffered them, and the
retimed warm reset gets the same treatment. Without it the worst clk slack
before placement was -1,211 ps, all of it on the reset net. The other timing
exception is the TAP crossing. Every path between TCK and ``clk`` is bounded
to one ``clk`` period of data path without clock latency, and has no hold
check. Its buses hold still while the other side samples them only if they
settle within the synchronizer latency of their request or acknowledge,
which is at least two ``clk`` periods.

The figures are at the ASAP7 slow corner (SS, 0.63 V, 100 C) with ideal
clocks and every port of cmb_top at 30% of its clock's period.

=========================== =========================================================
Figure                      ``make synth``
=========================== =========================================================
Cells                       775,985
Flops                       90,995
Area                        105,534.4 µm²
Worst setup slack, clk      +349.4 ps (the scheduler's charged flash banks
                            into its headroom, 39 cells)
Worst setup slack, TCK      +3,866.1 ps (``tdo_en`` to its port)
TAP crossing                +1,571.2 ps from ``clk`` to TCK and +1,969.9 ps
                            from TCK to ``clk`` under the one-period bound
Worst hold slack            -17.4 ps, from ports with a minimum delay of 0 straight
                            into a flop, which hold repair fixes at placement
Run time                    11 minutes in all with two unit syntheses at
                            a time, beside two layout runs and a test run
=========================== =========================================================

These figures are of commit fd9c11e, with the retimed warm reset, the
held flash banks and the run end that waits only for the run's own walks.
The tables of paths between units and of unit cells below are of the
release 1.2 run (commit d48c17e). In the new run the worst path between units
has +535.0 ps, from the retimed warm reset through the register path into
the group 2 sequencer's program store.

Every clk path holds more than the 222 ps (10% of the period) that we keep as
margin for placement and routing. The scheduler held only +73.6 ps alone
before its configuration inputs and the controllers' ends were taken through
flops, and held +622 ps in the release 1.2 run. The worst path between each
pair of units in that run:

============================================== ============ ===== ==========================================================
Path between units                             Slack        Cells Worst path
============================================== ============ ===== ==========================================================
Collars into the analysers                     +825.7 ps    30    group 2 collar 7 failing bits to its analyser's encode stage
Sequencer into the analysers                   +1,111.5 ps  26    ``pass_end`` to the sequencer's background register
Analysers into the repair registers            +944.3 ps    16    warm reset to the analyser's pending result
Analysis results into the repair controller    +1,687.8 ps  12    analyser result to the repair controller's read data
Repair chain into the repair controller        +1,848.9 ps  8     repair register chain output to the CRC
Repair controller to the repair registers      +1,639.2 ps  8     chain update to a repair register
Flash controller to its collars                +1,982.6 ps  4     ``ctrl_abort`` to the collar's pulse register
Flash collars to the controller                +1,000.9 ps  20    collar read data to the fail counter
Flash controller into the scheduler            +2,050.1 ps  3     ``ctrl_done`` into the scheduler's abort logic
Groups 0, 1, 2 and 3 into the scheduler        +1,259.3 ps  10    warm reset to the scheduler's abort logic
Collar enables into the scheduler              +1,834.3 ps  9     sequencer configuration to the scheduler's enable register
Scheduler to the controllers                   +946.1 ps    25    ``ctrl_abort`` into the sequencer's test cycle
Fail return OR, collars to the sequencer       +1,853.5 ps  6     collar 7 failing bits to the issue stage
Expected word of a compare line to its collars +1,095.1 ps  25    type A line's descriptor into collar 0's ring node
Test bus, sequencer to the collars             +1,196.4 ps  16    issue background into a type B collar's encoded write data
Ring, master through the collars and back      +1,142.8 ps  18    ring register into collar 4's ECC register image
Warm reset into the units                      +582.7 ps    27    reset to a sequencer's background register
TCK, TAP to the crossing                       +19,575.2 ps 9     instruction register to the pending address
============================================== ============ ===== ==========================================================

Cells of each unit type, from the same run (every row of ``syn/units.tsv``
synthesized once):

======================== ========= ======== ======= ==========
Unit                     Instances Cells    Flops   Area (µm²)
======================== ========= ======== ======= ==========
Collar, type A           8         10,481   1,035   1,464.2
Collar, type B           8         6,307    679     879.9
Collar, type C           16        3,029    348     423.9
Collar, type D           8         6,263    682     877.8
Collar, type E, group 2  8         4,734    536     667.9
Collar, type F           4         7,341    712     1,018.6
Collar, type E, group 3  4         4,790    536     671.9
Collar, type G           8         3,222    380     450.2
Compare lines, all 11    11        12,860   1,331   1,721.9
Analyser, type A         8         6,712    358     780.2
Analyser, type B         8         4,909    325     577.6
Analyser, type D         8         4,999    338     596.6
Repair register, A/B/D   8 each    521/470/ 85/81/  73.2/68.4/
                                   491      83      70.7
Sequencer, groups 0, 1   2         28,135   4,079   3,880.5
Sequencer, group 2       1         26,193   3,647   3,583.5
Sequencer, group 3       1         28,053   4,155   3,898.8
Diagnosis capture, 0, 1  2         20,033   4,492   3,059.3
Diagnosis capture, 2     1         12,277   2,757   1,878.6
Diagnosis capture, 3     1         19,636   4,492   3,042.5
Syndrome table           4         4,217    853     646.6
Repair controller        1         4,751    242     534.3
Flash BIST               1         19,066   2,713   2,640.5
Flash collar             2         507      151     85.6
Scheduler                1         8,917    959     1,176.0
Register arbiter         1         679      104     99.1
TAP                      1         274      58      44.3
TAP register interface   1         1,486    383     240.2
APB slave                1         423      87      61.3
======================== ========= ======== ======= ==========

Every table of this section comes from one run on the RTL of commit
d48c17e, which added ECC runs. Against the run on commit c7eb35e (transparent
runs) that it replaces, the type A collar grew by 20% and the type B and D
collars by about 22%. Each now holds the write encoder, a two-or-more
reduction per slice beside the compare, the syndrome stage and its ECC
register. The compare lines of types A, B and D encode the expected check
bits one stage early, which takes them to 12,860 cells in all. Types C, E, F
and G build none of this, and their collars and lines are the same size as
before, within the noise of synthesis. The unchanged units also moved by
up to 0.8% between runs.
``make synth-units`` runs the same unit syntheses with a timing run of each
unit alone, every port at 30% of its clock's period, and
``make synth-unit-<row>`` runs one of them. Alone, with ECC, the type A
collar keeps +649.7 ps of setup slack (``compare_polarity`` into the ring
node's pass flag), the type D collar +716.8 ps (``ring_reg`` into
``resource_write``), the type A compare line +701.0 ps (``user_mask``
into ``compare_expected``), the type D compare line +702.3 ps, and the group 0
sequencer +377.4 ps (``ctrl_abort`` into the test cycle counter). Before the
collar evaluated its idle logic only when used, the collars of types A and D
kept +627.1 ps and +681.0 ps, both on ``ring_reg`` into ``ring_so``, the
worst path of every collar type then. The shift stage now loads through one
enable, which takes most of the loads off the register select, and where
the timing run still lists that path it has +717 ps or more. Of the eight
collar types, only type F lost
slack, +638.7 ps to +631.8 ps, on the compare of ``compare_first`` into the
ring node's first-failure fields, whose logic did not change. The collars
grew by at most 1.1% in cells and the compare lines by at most 1.8%. Without
ECC, on commit c7eb35e, the figures were +615.4 ps for the type A collar,
+761.1 ps for its compare line and +459.5 ps for the group 0 sequencer.

Place and route by unit
-----------------------

``make pnr PNR_UNIT=<unit>`` takes one row of ``syn/units.tsv`` through the
stock OpenROAD flow for ASAP7, from synthesis with the slang front end to a
routed layout, and ``make pnr`` alone runs every row of
``syn/pnr/units.tsv``. That list holds each unit module once, at its largest
parameter set: the type A collar, compare line, analyser and repair
register, the group 0 sequencer and diagnosis capture, and every other unit.
Every unit shares ``syn/pnr/config.mk``, which gets the top module,
parameters and core utilization from the Makefile, and the constraints in
``syn/pnr/cmb_pnr.sdc``. Every port except the clocks has a maximum delay of
30% of its clock's period and a minimum delay of 0. The reset inputs fan out
to every flop, so we time them only from CTS on, once placement has buffered
them (``syn/pnr/reset_delays.tcl``). Timing is optimized at the slow corner
(WC) and checked at the slow and the fast (BC) corner with the parasitics
extracted from the routed layout.

The minimum delay of 0 on every input means that each input path into a flop
needs hold buffers against the clock tree's insertion delay. In a small unit
that is more than the resizer's default limit of 20% of the cells, so
``syn/pnr/repair_limits.tcl`` lets it add up to one buffer per cell, and hold
is repaired with a margin of 10 ps (``HOLD_SLACK_MARGIN``), because the
first APB slave layout came out of routing at -1.0 ps hold at BC without it.

A unit passes when every net is routed, the router leaves no DRC violation,
every port carries both delays and no setup or hold slack is negative at
either corner. Each flow run is limited to 16 GB of address space, and the
results go to ``build/pnr/<unit>``. Cells count every cell of the routed
unit except fillers, taps and end caps, so they include the clock tree, the
hold buffers and the tie cells. Utilization is that cell area over the core
area. The RTL column names the last commit that changed ``rtl/`` before the
run. Wall time and memory were measured on a shared machine at a load
average of 10 to 37.

====================== ====== ===== ======== === ========= ======== ========= ======== ======= ====== ======= ======
Unit                   Cells  Util. Unrouted DRC Setup WC  Hold WC  Setup BC  Hold BC  Wall    Memory RTL     Result
====================== ====== ===== ======== === ========= ======== ========= ======== ======= ====== ======= ======
``reg_arbiter``        1,446  63.2% 0        0   +945.3    +28.1    +1,292.3  +14.2    9 min   1.3 GB e4a1484 pass
``tap_regif``          1,913  48.5% 0        0   +1,246.5  +41.4    +1,405.0  +16.7    11 min  1.7 GB e4a1484 pass
``tap``                359    45.3% 0        0   +3,740.7  +23.3    +3,881.7  +16.0    6 min   1.2 GB 3d5886a pass
``apb_slave``          805    62.4% 0        0   +1,252.5  +27.7    +1,414.1  +9.9     9 min   2.4 GB e4a1484 pass
``scheduler``          12,628 42.3% 0        0   +70.5     +97.6    +817.8    +29.9    56 min  4.4 GB 0d22b87 pass
``collar_g0_a``        16,687 52.8% 0        0   +447.3    +64.4    +703.4    +32.2    75 min  4.9 GB e4a1484 pass
``compare_desc_g0_a``  3,129  46.5% 0        0   +647.1    +41.6    +777.0    +16.6    7 min   1.8 GB 8a4fc91 pass
``analyzer_a``         7,653  40.7% 0        0   +525.9    +58.9    +773.6    +20.6    18 min  3.0 GB 2971602 pass
``repair_register_a``  678    45.0% 0        0   +709.1    +27.9    +809.4    +11.5    5 min   1.2 GB 3d5886a pass
``flash_collar``       1,809  88.7% 0        0   +788.5    +27.1    +843.0    +14.8    9 min   4.1 GB 3d5886a pass
``diag_capture_g0``    26,825 45.0% 0        0   +36.6     +101.9   +494.2    +50.2    112 min 8.2 GB 3d5886a pass
``diag_syndrome``      5,193  41.5% 0        0   +901.1    +65.5    +1,275.3  +25.2    40 min  2.5 GB 3d5886a pass
``repair_ctrl``        9,122  19.8% 0        0   +985.4    +51.0    +1,321.1  +13.0    38 min  4.0 GB e4a1484 pass
``flash_bist``         22,995 42.5% 0        0   +370.3    +96.3    +707.6    +45.4    55 min  7.5 GB 4f7c193 pass
``sequencer_g0``       43,486 32.4% 0        0   +96.7     +62.1    +530.6    +32.1    190 min 15 GB  fd9c11e pass
``collar_g2_h``        7,034  48.7% 0        0   +615.8    +57.5    +761.4    +19.8    33 min  2.6 GB e4a1484 pass
``sequencer_g2``       39,518 31.6% 0        0   +27.9     +53.8    +489.7    +24.0    121 min 15 GB  fd9c11e pass
====================== ====== ===== ======== === ========= ======== ========= ======== ======= ====== ======= ======

The retimed warm reset, the TAP reset that reaches the crossing only through
flops it clears, and the scheduler's charge for held flash banks changed the
access units, the collars' ring node, the repair controller's reset and the
scheduler. These were laid out again on that RTL (e4a1484 and 0d22b87), the
type A and type H collars standing for every collar type, two or three flows
at a time beside simulation runs at a load average of 7 to 10. The TAP
register interface was laid out with the bound of one ``clk`` period on every
path between the clocks (``syn/pnr/cmb_pnr.sdc``), and its worst crossing path
keeps +2,000.1 ps at WC (``access_req_reg`` into the request synchronizer) and
+2,006.4 ps from the status hold register into the snapshot. The scheduler's
worst WC path is now the new one from the weight of flash bank 1 through the
released bank's credit into ``headroom_reg``, at +70.5 ps. The repair
controller's RTL changed only in a comment, since its reset port now takes the
retimed reset in cmb_top, and it came out with the same figures as before.
Each of these routed netlists left reset with every control output known in
``make gate``, and the scheduler's passed ``sched_unit`` and
``sched_abort_early`` as well. The two sequencers, whose run end now waits
only for the walks of the run's own passes, were then laid out on fd9c11e,
one after the other, beside the gate-level top rows and test runs, and the
group 0 sequencer also beside a CI run pinned to two other cores. The group
2 sequencer's worst WC path now runs from the input port
``analysis_busy[1]`` to the output port ``ctrl_busy``, combinational
through the unit, so it has only part of the period between the two port
delays. It keeps +27.9 ps, against +153.7 ps on d4a1a7c. The group 0
sequencer's runs from the input port ``rst_n`` into the register offset, at
+96.7 ps against +113.0 ps on 79ba35c. The group 2 sequencer ran with four
threads. The group 0 sequencer's first flow, also with four threads,
stopped in detailed routing at the flow's 16 GB address-space limit
(``PNR_MEMORY``) at 15.3 GB resident. We resumed it from global routing
(``PNR_KEEP=1``) with three threads and ``PNR_MEMORY=18500000000``, and it
peaked at 15.4 GB. Its wall time adds the 82 minutes of the stopped flow
and the 108 of the resumed one. Both routed netlists left reset with every
control output known in ``make gate``.

Slacks are in ps. The RTL column names the last commit that had changed
``rtl/`` when the unit was laid out. The type H collar alone keeps +765.4
ps of setup slack before placement and its compare line +748.3 ps, the 18-collar
group 2 sequencer +441.6 ps (30,297 cells) after the split, group 2's
diagnosis capture with 17 records +406.4 ps and the scheduler with 68
weights +554.7 ps, all from ``make synth-units`` rows run one at a time. The type A collar and its compare line
were laid out again on the RTL that evaluates the collar's idle logic only
when it is used (8a4fc91), one after the other on two cores at a load
average of 6 to 11, and the scheduler on its new ``ID`` constant (9032418).
On the RTL with ECC runs (79ba35c) the collar had +459.3 ps of setup slack
at WC and its compare line +654.5 ps. Both routed netlists of 8a4fc91 left
reset with every control output known in ``make gate``.
The type A analyser was laid out again on the RTL that evaluates its idle
logic only when it has work (2971602), with two cores at a load average of
6 to 8; on 806348f it had +289.1 ps of setup slack at WC in 67 minutes.
The flash BIST was laid out on the release RTL (4f7c193), whose flash
units have not changed since. Every other row is of an older commit, whose
unit RTL is unchanged since. The wall times ran from 5 minutes on an idle
machine to two hours on one loaded one and a half to two times over its
cores. The TAP has no clk port, so its figures are those of TCK, and its
smallest hold slack is the removal check of ``trst_n`` at the state
register, which resets asynchronously. The compare line has data outputs
only, so its reset check (``dv/gate/unknown_outputs.tsv``) has nothing to
check. Every routed netlist of the table passed the reset check of ``make
gate``, and the scheduler's netlist passed ``sched_unit`` and
``sched_abort_early`` as well.

The repair controller has 2,668 ports, and at 40% utilization the die
perimeter could not place them, so ``syn/pnr/units.tsv`` gives it 15%. The
group 2 sequencer now has the least setup margin (see above), and the
diagnosis capture the next least. The capture's worst path runs from the
input port ``shadow_cycle`` through the record compare to the output port
``credit_return``, which is combinational inside the unit and so has only
40% of the period between the two port delays, and hold repair added about
460 ps of buffers on the input.

The group 0 sequencer needed five layouts. The first two missed setup on
the register port, where hold repair put eleven buffers (433 ps) on
``s_reg_wdata`` ahead of the decode, and the second estimated -47.6 ps at
WC after global routing into ``u_regs.collar_enable``. Every register-port
input now goes straight into a flop ahead of the decode, and the window
answers one cycle later (see the specification). ``make
synth-unit-sequencer_g0 SYNTH_UNIT_STA=1`` gives these figures before
placement:

=============================== ===================================== =====================================
Figure                          Second layout's RTL                   Input flops (commit b1794d0)
=============================== ===================================== =====================================
Cells                           24,803                                24,500
Flops                           3,983                                 4,029
Worst setup slack, clk          +324.4 ps (``ctrl_abort`` into the    +379.1 ps (same path, 22 cells)
                                test cycle)
Register port into the stage    +804.6 ps (``s_reg_addr`` into        none among the 20 worst paths
                                ``store_index_reg``)
=============================== ===================================== =====================================

The third layout, of commit b1794d0 at 40% utilization, estimated +62.4 ps
of setup at WC after global routing, but its detailed routing needed more
than the 10 GB that ``make pnr`` then allowed, and a second try with 15 GB
left 13,297 violations after its first iteration. ``make pnr`` now allows
16 GB (``PNR_MEMORY``), and ``syn/pnr/units.tsv`` lays the sequencer out at
30%. The fourth layout, of commit 7fcb678, routed every net with no DRC
violation in 113 minutes and 13.3 GB, but missed setup at WC by 16.7 ps
from ``rst_n`` into the program store. The reset port went through about
380 ps of input and hold buffers and then a buffer tree to the store's
1,792 flops. The store now clears from a reset flop of its own, one cycle behind
``rst_n``, and the fifth layout passed with +254.3 ps, whose worst path ran
from ``ctrl_abort`` into the issue stage. The sixth layout, of the RTL with transparent runs, passed with +64.6 ps at
WC, from the ``analysis_busy`` input through the register lock into a pause
register. The seventh (the table's row), of the RTL with ECC runs, passes
with +113.0 ps at WC, from the ``analysis_busy`` input to the ``ctrl_busy``
output.
The new collar's worst WC path runs from ``run_transparent`` into the
EXEC_STATUS element fail flags, with +418.6 ps.

Gate-level checks
-----------------

The gate-level checks run the netlists in simulation, without timing,
because Icarus and Verilator skip the cell models' specify blocks.
``make gate GATE_UNIT=<unit>`` takes the routed netlist of a unit (or the
synthesized one with ``GATE_STAGE=1_2_yosys``, or the whole-block netlist of
``make synth`` with ``GATE_UNIT=cmb_top``) into Icarus with the ASAP7 cell
models. ``dv/gate/gate_tb.py`` writes its testbench from the netlist's own
port list: every flop starts unknown, every input is held at 0 and every
reset low for two cycles of the slowest clock, and every output bit must be
known at the end of reset and in the idle cycles after it. A few data outputs
may stay unknown while their valid output is low, and
``dv/gate/unknown_outputs.tsv`` lists them with that output. The scheduler's
unit test then runs on its netlist as well. The results are in
``doc/verification.rst`` under "Gate-level checks".

Top-level tests on unit netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole-block netlist did not build in Verilator, so ``make gate-top`` runs
the top-level testbench with the netlists of a few unit types in place of
their RTL and the rest of the block as RTL. Each row of ``dv/gate/tests.txt``
is one such build. It gives the build's name, the tests of ``dv/tests.txt``
it runs (separated by commas, where ``test:+plusarg`` adds a plusarg) and the
unit types of ``syn/units.tsv`` that become gates. For example,
``make gate-top GATE_BUILD=access`` runs ``sched_admit_all`` over APB and
``marchc_c_tap`` through the TAP, with the TAP, its register interface, the
arbiter, the APB slave and the scheduler as netlists. Without ``GATE_BUILD``
every row runs, one build after another, and
``make gate-top GATE_TYPES="tap scheduler" TESTS=marchc_c_tap`` makes a build
of its own.

The netlists are those of ``make synth-unit-<name>``, which ``make synth``
also binds into the whole block, and a missing one is synthesized first.
``dv/gate/gate_top.py`` renames the module of each netlist to
``cmb_unit_<name>`` and copies the RTL of each affected module under the name
``<module>_rtl``. In the module's place it writes a module with the same
parameters and ports that instantiates the netlist when the instance
parameters match the type's terms in the fifth column of ``syn/units.tsv``
(the same terms that ``syn/synth.tcl`` binds by), and the RTL copy
otherwise. So ``GATE_TYPES=collar_g0_a`` turns the eight type A collars into
gates, and the other 56 collars stay RTL. Every netlist instance prints a
``GATE_UNIT`` line at time 0. A build fails unless each of its test logs
shows exactly the instance count of the fourth column for every chosen type
and no instance of any other type. Nothing under ``rtl/`` changes.

The tests check the block against the reference model exactly as they do in
RTL simulation, with the same seeds, and their time limits are 20 times
those of ``dv/tests.txt``. The bound checkers are left out of the build
(``top_units`` in ``dv/builds.txt``), because their target modules are
replaced. The combinational cells run the PDK's typical-corner models
without timing, the flops run the models of ``dv/gate/asap7_seq.v`` (see
below), and every flop starts at a random value. ``dv/gate/cells.vlt``
inlines every cell into its unit netlist, and the C++ is compiled at
``-O0``. Each process of a build and its tests is limited to 8 GB of
address space, and we built with two compile jobs, one build at a time.

The table gives the builds of the current RTL (commit fd9c11e, with the
retimed warm reset, the held flash banks and the run end that waits only for
the run's own walks), each run with ``make gate-top GATE_BUILD=<row>
GATE_TOP_JOBS=1`` in a clone of main whose unit netlists were synthesized
for the run, one row at a time and seed 1. The access row also runs
``sched_held_bank``, so the scheduler's held-bank charge runs as a netlist,
and groups23 runs ``release_restart_in_walk``, whose faults sit in group 2
collar 0, so the group 2 sequencer's run end does. Cells count the cell
instances of the chosen types' netlists in the block. Build time is the
wall time of the Verilator build and its C++ compile, processor is the
processor time of that build, and memory is the largest resident size of
any process of the build and its tests. Run is the wall time of each test.
The machine was shared with the two sequencer layouts and a CI run pinned
to two other cores, at a load average of 5 to 7.

============ ============================================ ======= ======= ================================= ====== ========== ========= ====== ========
Build        Types                                        Cells   RTL     Test                              Result Build time Processor Memory Run
============ ============================================ ======= ======= ================================= ====== ========== ========= ====== ========
access       tap, tap_regif, reg_arbiter, apb_slave,      11,928  fd9c11e ``sched_admit_all``               pass   968 s      966 s     1.8 GB 96.9 s
             scheduler
access                                                                    ``marchc_c_tap``                  pass                               71.6 s
access                                                                    ``sched_held_bank``               pass                               3.8 s
flash_repair flash_bist, flash_collar, repair_ctrl,       36,695  fd9c11e ``flash_top_example_program``     pass   766 s      763 s     2.2 GB 1.2 s
             repair_register_a, repair_register_b,
             repair_register_d
flash_repair                                                              ``repair_autoload_fused``         pass                               57.3 s
collars_g0   collar_g0_a, collar_g0_b, collar_g0_c        184,440 fd9c11e ``fault_free_marchc``             pass   1,282 s    1,276 s   4.1 GB 963.4 s
collars_g0                                                                ``transparent_marchc_sequential`` pass                               1,701.5 s
collars_g0                                                                ``ecc_type_a_slices``             pass                               523.5 s
collars_g23  collar_g2_d, collar_g2_e, collar_g3_f,       164,720 fd9c11e ``fault_free_marchc``             pass   1,078 s    1,075 s   3.8 GB 552.9 s
             collar_g3_e, collar_g3_g
collars_g23                                                               ``ecc_single_bit``                pass                               484.3 s
group0       sequencer_g0, diag_capture_g0,               222,682 fd9c11e ``parallel_group0_faults``        pass   1,351 s    1,345 s   4.0 GB 692.4 s
             diag_syndrome, compare_desc_g0_a,
             compare_desc_g0_b, compare_desc_g0_c,
             analyzer_a, analyzer_b
group0                                                                    ``transparent_programs``          pass                               572.1 s
group0                                                                    ``ecc_group0_sequential``         pass                               249.6 s
groups23     sequencer_g2, sequencer_g3, diag_capture_g2, 140,863 fd9c11e ``faults_diagnosis_log``          pass   1,057 s    1,055 s   3.3 GB 310.8 s
             diag_capture_g3, compare_desc_g2_d,
             compare_desc_g2_e, compare_desc_g3_f,
             compare_desc_g3_e, compare_desc_g3_g,
             analyzer_d
groups23                                                                  ``repair_maps_d``                 pass                               334.5 s
groups23                                                                  ``release_restart_in_walk``       pass                               63.4 s
============ ============================================ ======= ======= ================================= ====== ========== ========= ====== ========

Every test in the table passed, and every test log showed the expected
number of netlist instances of each chosen type. Between them the six
builds put every unit type of ``syn/units.tsv`` into a top-level test as a
netlist except the type H collar and its compare line, which no row holds
yet. On the RTL with ECC runs (commit d48c17e) the collars_g0 row held
182,768 cell instances, group0 214,284, collars_g23 162,276 and groups23
130,899, and the builds took about half the wall time they took here on a
less loaded machine. The Yosys check before flattening warns of conflicting
drivers on the local variables of the ECC functions in the type A, B and D
collars, and the check after flattening finds nothing, and the netlists
hold no latch.

The collars_g0 build runs ``transparent_marchc_sequential`` beside
``fault_free_marchc``. It makes a transparent March C- run on collars of
every group one after another (types A, B and C in groups 0 and 1) and
checks each collar's prediction register and the contents of every memory
afterwards. The transparent datapath and the CRC signature of all three
group 0 collar types therefore run as netlists. The test took 1,701.5 s on
fd9c11e (1,266 s on d48c17e, on a less loaded machine), and is the longest
of ``make gate-top``. In the group0 build,
``transparent_programs`` has the sequencers' netlists refuse six programs
that break the transparent program check, with no operation at the pins,
and then run a valid user program on one collar of group 0 and one of
group 1. ``parallel_group0_faults`` measured exactly 10 x N cycles at the
pins for each parallel pass on types A, B and C, as it does on the RTL.

Each of these rows runs one ECC test as well, chosen for its short run.
In the collars_g0 build, ``ecc_type_a_slices`` makes an ECC run on type A
collar 0 with one stuck cell in each 72-bit slice of one word. The collar's
netlist must correct both, count three corrected reads in its ECC register,
capture the first event with slice 0 and syndrome 8'h85, and pass. In the
group0 build, ``ecc_group0_sequential`` makes a sequential ECC run on group
0 with a type A, a type B and two type C collars enabled. The sequencer's
netlist skips the type C collars as invalid and runs one pass on type A and
one on type B, whose compare lines are netlists as well. The two tests took
357 s and 212 s. On the RTL, ``dv/tests.txt`` gives 13 s to 62 s for the
stuck-cell ECC tests and 26 s and 28 s for the two group 0 ones. In the
collars_g23 build, ``ecc_single_bit`` makes two ECC runs with a stuck data
bit on type B collar 4 of group 0 (RTL in this build) and a stuck check bit
on type D collar 1 of group 2, whose netlist must correct five reads and
capture syndrome 8'h08, and it took 432 s. The
whole-block netlist of d48c17e also passed the reset check of ``make gate
GATE_UNIT=cmb_top`` (see ``doc/verification.rst``), and so did the one of fd9c11e.

In the access build, ``sched_admit_all`` checks the scheduler's admissions,
start cycles and power budget against the reference model for a parallel
and a series run over APB, and ``marchc_c_tap`` reads the IDCODE and makes
every register access of a March C- run through the TAP. We first ran
``sched_admit_all`` with ``+tap`` as well. It failed only on its count of
``SCHED_CTRL`` writes at the APB pins, which is zero when the writes go
through the TAP, so every scheduler test needs APB and the TAP path is
covered by ``marchc_c_tap`` instead.

Build size
^^^^^^^^^^

The first builds kept every cell a module of its own, as the whole-block
build had needed. Verilator then gave every cell instance a C++ sub-object
and functions of its own. One build of all eight collar types (199,932 cell
instances, netlists of commit 3d5886a) was still in Verilator's front end
after 44 minutes, and the kernel killed it at 6.1 GB resident when the
shared machine ran out of memory. The ``collars_g0`` half wrote 807 C++
files (453 MB), and at Verilator's default ``-Os`` its compile had built 5
of them after 51 minutes.

``dv/gate/cells.vlt`` now inlines every cell into its unit netlist, and
``top_units`` compiles its C++ at ``-O0``. With both, ``collars_g0`` writes
257 files (180 MB) and builds in 399 s. The access build took 15 minutes
before, 714 s with the cells inlined at ``-Os``, and 291 s at ``-O0``.
Its tests paid for that, taking about 85 s at ``-O0`` against 24 s at
``-Os`` and 26 s on the RTL build of ``make test``. In the access build
the slowdown therefore comes from the unoptimized testbench and reference
models, not from the netlists. The other tests ran 4 to 8 times longer
than on the RTL build (``fault_free_marchc`` took 333 s and 403 s against
62 s), which is well inside their time limits.

Flop models
^^^^^^^^^^^

The flops of the PDK's cell models are sequential UDPs, and Verilator 5.052
turns the edge lines of a UDP table into blocking assignments. A netlist
flop therefore takes its new value in the middle of the clock edge, and a
flop or RTL process that the scheduler evaluates after it on the same edge
reads the new value. In a small Verilator testbench with a chain of two
``DFFHQx4_ASAP7_75t_R`` cells, for example, both flops took the input on
the same edge. The order is the scheduler's choice and differs between
builds. The first flash_repair build, on the RTL of commit 7c8020f, failed
``repair_autoload_fused`` because the repair controller's netlist never
completed a fuse transfer, while the same netlist matched its RTL in Icarus
and passed the repair unit tests in Verilator one at a time.

We traced the failure in a build with repair_ctrl as the only netlist, the
PDK's flops and the RTL of commit 3d5886a, with the controller's RTL placed
beside the netlist on the same inputs. The netlist's outputs equalled the
RTL's at every falling clock edge, but the testbench saw ``fuse_req`` rise
on the same edge that set it. ``sched_por_autoload`` counted that rise 2
cycles after the ``por_n`` rise instead of 3, and in
``repair_autoload_fused`` the LOAD ended with header and CRC errors
(``REPAIR_STATUS`` 0x10C instead of 0x102 at cycle 1,144, seed 1).

``dv/gate/top_units.f`` therefore takes the flops from
``dv/gate/asap7_seq.v``, which models each ASAP7 flop with a nonblocking
assignment, and keeps the PDK's models of the combinational cells. The
Icarus checks of ``make gate`` still use the PDK models.

With these models the access and flash_repair builds passed their tests
with seed 1 on the netlists of commit 3d5886a (15 and 24 minutes to build,
at 1.3 and 1.9 GB). On that flash_repair binary, ``sched_por_autoload`` and
``repair_fuse_transfer``, which had failed with the repair controller's
netlist in the same way, passed as well. We also built the repair unit
testbench on the repair_ctrl netlist of commit 3d5886a with each set of flop
models, outside ``make``. With the new models all eight tests and
``+test=all`` passed with seed 1, and with the PDK's ``+test=refusals``
failed. On the RTL of commit 7c8020f with the PDK's flops, the access build
had passed both its tests and the flash_repair build had passed
``flash_top_example_program``.
