==========================
Corsham-MBIST architecture
==========================

Corsham-MBIST tests, diagnoses and repairs the 64 SRAMs and the two NOR-flash
banks of the zonal SoC. The SRAMs form four groups of 16, and each group has
one RAM sequencer that broadcasts operations to its 16 collars. A single flash
controller serves both banks. The scheduler starts these five controllers
within a power budget. A tester reaches the block through the 1149.1 TAP and
the safety processor through APB, and both land in one register space in the
test clock domain. Cycle counts, bit fields and reset values live in the
*Corsham-MBIST interface specification*, which wins wherever this page
differs.

Block diagram
-------------

.. code-block:: text

     tck tms tdi trst_n                                  APB4 (psel ...)
           |                                                   |
   +-------v---------+                                         |
   | cmb_tap         |                                         |
   | cmb_tap_regif   |                                         |
   +-------+---------+                                         |
  .........|..... request/acknowledge, status snapshot ........|... TCK | clk
   +-------v-----------+                             +---------v-------+
   | cmb_tap_regif_clk |                             | cmb_apb_slave   |
   +-------+-----------+                             +---------+-------+
           +----------------------+    +-----------------------+
                                  |    |
                           +------v----v-----+
                           | cmb_reg_arbiter |
                           +--------+--------+
                                    | register port, one window per block
        +-----------------+---------+---------+--------------------+
        | 0x0000          | 0x1000 * (g + 1)  | 0x5000             | 0x6000
  +-----v---------+       |                   |                    |
  | cmb_scheduler |       |                   |                    |
  +-----+---------+       |                   |                    |
        | start, abort, done, fail, demand    |                    |
        +------------+----|-----------+       |                    |
                     |    |           |       |                    |
  +------------------v----v-----+  +--v-------v-----+  +-----------v-----+
  | cmb_ram_group (x4)          |  | cmb_flash_bist |  | cmb_repair_ctrl |
  |                             |  +--+---------+---+  +--+----------+---+
  |  cmb_ram_sequencer          |     |         |        |          |
  |    cmb_addr_gen             |  +--v----+ +--v----+   |     fuse_req,
  |    cmb_diag_capture         |  | flash | | flash |   |     fuse_sdo,
  |    cmb_ring_master          |  | collar| | collar|   |     fuse_sdi
  |      |        ^      |  ^   |  +--+----+ +--+----+   |
  |   test bus  fail   ring |   |     |         |        |
  |      |     return    |  |   |   bank 0    bank 1     |
  |  +---v--------+------v--+-+ |                        |
  |  | cmb_ram_collar (x16)   | |                        |
  |  +---+--------------------+ |                        |
  |      | collars 0 to 7 of    |                        |
  |      | groups 0 to 2        |                        |
  |  +---v--------------------+ |      repair chain      |
  |  | cmb_redundancy_analyzer| |     (24 registers)     |
  |  | cmb_repair_register    |--------------------------+
  |  +---+--------------------+ |
  +------|----------------------+
         v
     mem_repair, and mem_* from the collars

The ring runs from the master through collars 0 to 15 and back. The repair
chain threads through all 24 repair registers before it returns to the repair
controller.

Units
-----

=========================== ===== ============================================
Module                      Count Job
=========================== ===== ============================================
``cmb_tap``                 1     TAP controller, IR, IDCODE, BYPASS, STATUS
``cmb_tap_regif``           1     REG_ACCESS and the TCK side of the crossing
``cmb_tap_regif_clk``       1     ``clk`` side of the crossing
``cmb_apb_slave``           1     APB4 transfers onto the register bus
``cmb_reg_arbiter``         1     TAP or APB, window decode, timeout
``cmb_scheduler``           1     global window, demand, launch, summary
``cmb_ram_group``           4     a sequencer, 16 collars, fail return OR
``cmb_ram_sequencer``       4     program store, passes, issue, credits
``cmb_addr_gen``            4     bank, row and column order, validity flags
``cmb_ring_master``         4     one collar register access at a time
``cmb_diag_capture``        4     datalog, drop and resume, syndromes
``cmb_ram_collar``          64    test mux, compare, CRC
``cmb_compare_desc``        11    compare descriptor line of one memory type
``cmb_addr_scramble``       75    physical to logical address
``cmb_data_gen``            75    background, mask and expected data
``cmb_ring_node``           64    SELECT, BYPASS and the collar registers
``cmb_redundancy_analyzer`` 24    must-repair, fault list, final allocation
``cmb_analyzer_encode``     24    count and lowest four of the failing bits
``cmb_analyzer_alloc``      24    cover check and pick of the final allocation
``cmb_repair_register``     24    soft repair on ``mem_repair``, chain stage
``cmb_repair_ctrl``         1     repair window, APPLY, CLEAR, fuse transfers
``cmb_flash_bist``          1     flash steps, pulses, verify, busy, log
``cmb_flash_collar``        2     bank port registers, functional bypass
``cmb_sync_2ff``                  level synchronizer
``cmb_reset_sync``                reset synchronizer
``cmb_rf_1r1w``             4     datalog register file
``cmb_top``                 1     the whole block at its final ports
=========================== ===== ============================================

The address generator and ring master sit inside the sequencer, and the
scrambler, data generator and ring node inside each collar. Each group has one
``cmb_compare_desc`` for each of its memory types (three in groups 0, 1 and 3,
two in group 2), with its own scrambler and data generator. The diagnosis
capture holds one more ``cmb_addr_scramble`` for each memory type of its group.

Every memory dimension, bus offset and repair index comes from the constant
functions in ``rtl/include/cmb_memory_map.vh``. The RTL and the testbench both
read that file, so nobody retypes the inventory.

The only synchronizers are ``cmb_sync_2ff`` and ``cmb_reset_sync``, and the
only storage array is ``cmb_rf_1r1w``. There are no clock gates. Each datalog
buffer is sized to stay in flops after synthesis, and the microcode store,
syndrome table, fault lists and flash log are plain flops.

The operation path
------------------

A RAM test is a stream of operations from the sequencer's issue register to
every active collar of the group, one per cycle and with no handshake. A
collar captures the operation in its input register, which drives the macro
pins, compares the read data and returns a fail flag with the failing bits.
The group ORs these into the sequencer's fail return register.

================ ================================ =======================
Stage            Register                         Held in
================ ================================ =======================
issue            operation and its indices        ``cmb_ram_sequencer``
capture          input register, macro pins       ``cmb_ram_collar``
macro            I input and O output stages      SRAM macro
compare          fail flag and failing bits       ``cmb_ram_collar``
fail return      OR over the group's collars      ``cmb_ram_sequencer``
datalog push     record into the buffer           ``cmb_diag_capture``
================ ================================ =======================

The cycle of each stage counted from issue depends on I + O and is given in
the specification (sections *Test pipeline and issue schedule* and
*Records*).

The test bus carries coordinates and never data. Per cycle it holds the
physical bank, row and column, read or write, the compare and masked flags,
the element's background, the data polarity and the element, operation and
repeat indices. Each collar turns the coordinate into its own logical address
with ``cmb_addr_scramble`` and computes the write data from the background
through the same table with ``cmb_data_gen``. Both are wiring and an XOR level
in front of the input register, so the macro is still driven from flops. For
the compare only the short descriptor is delayed, and the expected word is
rebuilt at the compare stage. We do this to avoid carrying a 144-bit word down
the alignment pipeline. Every collar of one memory type in a group takes the
same operation in the same cycle, so the group holds one descriptor line per
type (``cmb_compare_desc``) and hands its expected word, address and indices
to those collars. Each collar keeps only a valid bit for each stage and reads
the shared outputs when its own compare is valid.

Every operation takes the same path, so a write and a later read of one
address stay in order with no check. The sequencer prepares the next element
and the last-address flags a cycle early and issues across address, element
and repeat boundaries without a gap. Only a pause leaves the bus idle, and
each pause cycle still counts as a slot.

Passes
~~~~~~

A run is made of passes, and the test cycle restarts at 0 in each. In a
parallel run each memory type of the group is one pass, in which every enabled
collar of that type takes every operation at the type's own shape. In a
sequential run each collar is its own pass. A full parallel run of group 0
therefore takes three passes (A, B and C) and a sequential run sixteen.

We run one type at a time because the types of a group have different shapes.
Counted over a box that fits every type of group 0, type A would idle on every
row above its own 512 and each element would take nearly twice as long.
Counted at A's shape, half of B's rows would never be touched. A complement
element would also pair different addresses on different types and could skip
whole banks while every collar reported pass. One type per pass gives every
collar exactly its own address sequence, and it also means the fail return OR
only ever combines results of one issue cycle.

A program with a diagnosis element always runs sequentially, because the group
has one datalog and one syndrome table and a record names one collar.

Before a pass the sequencer checks the program against each collar's shape
(column-fast order on a memory with column mux 1 is one case that cannot run).
A collar that fails the check is skipped and reads invalid rather than pass or
fail. The check works from a program summary that is updated as elements are
written, so it is a few gates per collar and never a scan of the store.

The register block takes the register port's inputs straight into flops and
decodes the access in the next cycle, from those copies. Layout constrains
every input with a minimum delay of 0, so hold repair buffers the inputs, and
ahead of the decode those buffers took the writes' setup margin. The answer
therefore comes two cycles after the request.

An element write then reaches the store through a write stage of its own, so
the store holds it from the third cycle after the request. Decoding straight
into the enables of the 1,792 store flops left too little setup margin after
routing. A read of the same element decoded in the cycle after the write is
answered from the write stage. The read count of ``PROG_SUMMARY`` and
``SEQ_STATUS.truncated`` take the last adder stage in the read path, so the
whole summary is current from the fourth cycle after the request. That is the
earliest cycle in which the arbiter can bring the next access to the window,
and the block decodes that access one cycle later still.

Transparent passes
~~~~~~~~~~~~~~~~~~

In a transparent run the pass control runs every pass twice with the same
collars, first with ``pass_predict`` high and then as the test pass. Both go
through the select state, so the test pass starts like any other pass, in the
cycle of the prediction pass's ``pass_end``. Only the test pass's
``pass_end`` sets ``DONE_MAP``.

The issue stage keeps its slot position and its one-slot lookahead, and
``cmb_seq_element`` rewrites each element's descriptor as the element is
loaded. For a prediction pass it packs the element's reads to the front and
keeps their operation indices beside them, so the read-only element steps
like an ordinary one. For a test pass it leaves the operations alone and
works out the gap before the first write ``j``, ``max(0, 3 + I + O - j)``
empty slots. The issue stage spends those slots in a gap state between
operation ``j - 1`` and ``j``, and after the last element it spends one slot
in a check state that raises ``tb_sigcheck``. Ordinary runs never enter either state, so their
schedule is unchanged.

The polarity rules of the program check are kept like the rest of the
summary. Each user element reduces to whether it has operations, the
polarity its first read expects, the polarity its last write leaves and
whether its own operations keep the rules. A tree of 31 nodes then joins
neighbours, stepping over elements without operations, and its root must
start and end at 0. The result is registered once, so ``PROG_SUMMARY`` holds
it as early as the read count. March C- passes by construction and the
diagnosis sequence never does, so neither needs the tree.

The search elements of a user program are checked against the TCAM array's
polarity in the same way, by ``cmb_seq_search_forms``. Each element reduces
to whether it writes, the polarity its last write leaves and whether it
keeps the search rules from an array polarity of 0 and of 1, and the root of
the tree is read from polarity 0. The tree is evaluated only in the cycle
after the store or the program length changed, and its result is
registered. The default programs keep the rules by construction.

Group size
~~~~~~~~~~

The sequencer, the ring master and ``cmb_ram_group`` take the group's collar
count as the ``COLLARS`` parameter, 16 by default. A smaller group holds the
first collars of its row in the inventory, and one collar is a dedicated
collar. The count sets the width of every per-collar vector, the number of
collars in the validity check and the pass selection, and the length of the
select scan (two bits a collar). Register fields, the record's collar field
and ``seq_collar_enable`` keep their widths, with the bits of missing collars
at 0. The product builds 16-collar groups, and group 2 with 18 collars, its two TCAMs last. The unit build
``seq_dedicated`` runs a sequencer of group 0 with a single type A collar, and
its tests in ``dv/tests.txt`` run March C-, the diagnosis program and every
ring register on it.

Transparent runs
~~~~~~~~~~~~~~~~

A transparent run lets the safety processor test a memory in the car and find
every word as it left it, without reloading anything. It is a bit of
``RUN_CFG`` and works with March C- (whose initializing write element is then
skipped) and with the user program. A data value of 0 now means the word as
found and 1 its complement, so the collar has to learn each word before it
can write it.

Every collar holds a base register at its own width. The first operation at
an address in an element must be a read, and when its data reaches the
compare stage the collar loads the read word XOR the read's polarity into the
base, on the same edge as the compare register. Later writes at that address
write the base XOR their polarity, and later reads expect it. A read right
behind the first read compares in the first cycle the base holds the new word,
so it reads the base register directly and we need no bypass.

A write, however, needs the base in front of the input register, which is
``D = 3 + I + O`` cycles after the first read issued. The sequencer therefore
leaves ``max(0, D - j)`` empty slots before the element's first write (at
index ``j``) at every address, 5 on type A for an (r0,w1) element. We could
fill the hole by reading the next addresses ahead, but then a neighbour's read
would sit between this address's read and write and mask the coupling faults
the element is meant to sensitize. So a transparent element with a write
misses the ``k x N + 6`` figure by design, while every ordinary element still
meets it.

The compare alone cannot see a word that was already wrong when its element
first read it, because that read defines the expected value. We catch those
with a signature. Each pass runs twice over the same collars. The prediction
pass issues only the reads, with no compare, and feeds each read word XOR its
polarity into the collar's CRC. At its end the collar moves the signature into
a PREDICTION register and restarts it. The test pass then runs the real
program and feeds every read word as it is, so a good memory produces the same
word sequence. One extra slot at the end of the test pass carries a signature
check down the fail path, and each collar reports a mismatch in that slot's
compare register with a STATUS bit of its own.

The signature is a CRC-32 over the whole word in one cycle, with no fold, so
any error of up to three bits in one word changes it for good. The ordinary
SIGNATURE uses the same CRC now.

A program that does not bring every word back would quietly corrupt the
memory, so the sequencer checks it first. The program summary tracks the
polarity that writes leave in program order and refuses a program in which an
element starts with a write, a read expects anything but the current
polarity, a repeated element does not come back to its entry polarity, the
end polarity is 1, or a masked operation or a diagnosis element appears. The
check is a tree over per-element entry and exit polarities, kept up to date as
elements are written. A refused program writes nothing, and every enabled
collar reads invalid.

A transparent run never logs, never feeds the analysers and never applies
repair, because a spare swapped in would lose the contents. An abort leaves
the words of the collar in test partly complemented, and its STATUS
``altered`` bit stays set to say so. A reset in mid-run clears the status
along with everything else, and software sees the reset itself.

ECC runs
~~~~~~~~

Types A, B and D hold SECDED codewords, 64 data and 8 check bits of a
(72,64) Hsiao code in every 72-bit slice, two slices on type A. The SoC's
encoder and decoder sit on the functional side of the collar, so an ordinary
run drives the stored bits raw. That remains the default and the
manufacturing test, because it reaches every cell with the physical
backgrounds. An ECC run (``RUN_CFG.ecc``) instead writes and expects
codewords and tells software what the decoder would have made of each
failing read.

ECC is a setting of the whole run. If one element wrote raw and the next read
through the code, a fault-free memory would fail: raw all ones carries check
bits 8'hFF, and the code gives all-ones data 8'h00. For the same reason a
masked operation makes an ECC run invalid for every collar, and types C, E, F
and G, which hold no codewords, are invalid in it.

On the write path the collar takes each slice's 64 data bits from the
background and replaces the check-bit positions with the encoder's output in
front of the input register. That is one XOR tree of up to 27 inputs per
check bit and no new stage. For reads we could encode the regenerated
expected word in the compare cycle, but on type D the array access already
sits in that cycle. So the compare line encodes the expected check bits one
stage earlier from the descriptor it already holds and carries 8 bits per
slice into the compare stage, which only substitutes them.

The expected word is a codeword, so the decoder's outcome follows from the
error vector ``e`` alone. A slice with no error bit is clean, one error bit is
corrected, and two or more fail (three may mis-correct in the SoC, and we
still call them failing). The compare stage adds a two-or-more reduction per
slice beside the any-bit reduction it already had. The fail line keeps its
meaning of any error bit, because the datalog and its credits are built on
it: a corrected read in a diagnosis element still makes a record and keeps
its credit until the record is popped. A second line, ``fail_uncorrectable``,
returns beside it and decides the outcome of the run, and a read with the
fail line high and that line low sets a corrected bit in the sequencer's and
the collar's status. Both lines come from the compare register, so the fail
return keeps its cycle and an ECC element keeps ``k x N + 6``.

One stage after the compare register the collar computes the syndrome of
each slice of the registered ``e``, off the compare path, and one stage later
updates its ECC register in the ring: saturating counts of corrected and
failing reads and the first event's slice, syndrome, class and logical
address. The analysers and the records see ``e`` exactly as in a raw run.

A transparent ECC run has a twist. The first read of an address has no
expected word, and in the elements that read the complement its syndrome
would always be 8'hFF. So only the first reads of the first element with
reads are graded, in the test pass, and their syndrome is taken from the
base, which is the word as found. A syndrome of zero is clean, one equal to a
column of the matrix is a correctable latent error, and any other is an
uncorrectable one. Latent errors count in the ECC register with a flag of
their own and do not fail the run, because they live in the contents and not
in the memory, and the base stays the raw word so the contents are still
left exactly as found.

Ternary CAM
~~~~~~~~~~~

The network group identifies streams with two TCAMs of type H, collars 16
and 17 of group 2, so that group has 18 collars and the block serves 66 RAM
instances. An entry holds a 32-bit value, a 32-bit care word and a valid bit,
65 bits in all, and the macro has a search port beside its read/write port.
A search returns hit, multi-hit and the lowest matching entry at the read
latency (I = 1, O = 1). Everything sized by the inventory grew with it: the
packed buses, the weights (68 with the flash banks), the power demand, the
select scan and every collar index field, which is now 5 bits wide. Group 2's
widest word stays 72, so its test bus and fail return keep their width, but
type H's issue-to-push latency of 7 is now the deepest of the group and the
datalog holds 17 records.

Ordinary elements see an entry as a 65-bit word without a bit mask, so March
C-, the diagnosis sequence, user programs, transparent runs, records and
signatures work on the TCAM as on any SRAM and test its cells with every
physical background. The scrambling table maps entry ``i`` to physical row
``i``, because the priority encoder works in row order, and puts the value
and care cells of a key bit side by side. It has no inverted cells. If
inversion depended on the row, one background would give the entries
different value words and the expected index of a search would be wrong.

Searches come from search elements (``ELEM_CFG.search``). In such an element
a write stores an exact entry (value ``V`` from the data generator, care all
ones, valid 1), a masked write stores a don't-care entry with
``USER_MASK[31:0]`` as its care word, a read searches for ``V`` and expects a
hit at the current entry, and a masked read searches with a walking key (bit
``i mod 32`` of ``V`` inverted) and expects a miss. A hit search right after a
don't-care write searches ``V ^ ~USER_MASK[31:0]``, which differs from the
entry only on its don't-care bits. The collar builds the key and the entry
word in front of its input register, and the compare line carries the
expected outcome word (hit, multi-hit, entry) with ``compare_search``, so
the collar compares the macro's outcome in place of the read data and feeds
it to the signature. From there on a search is a read: fail line, maps,
EXEC_STATUS, DIAGNOSIS, records, March syndromes and credits see no
difference, and a search element keeps ``k x N + 6``.

The expected index is only right when every entry below the current one
misses. The sequencer cannot see the array, so the program summary tracks its
polarity through every element with a write, in program order, and admits a
hit-searching element on type H only in two forms. The up form searches the
old polarity before writing the new one, so the entries below have already
been rewritten. The down form writes the new polarity first and then searches
it, so the entries below still hold the old one. Both need linear order, one
repeat and a background that gives every entry the same value word (solid,
column stripe or user). The later-match bit of ``ELEM_CFG`` says that the
entries above also match, so multi-hit is expected at every entry but 255.
A search element makes the test invalid on every other type, an ordinary
masked operation and an ECC run are invalid on type H, and a transparent run
refuses a program with a search element, because its exact writes replace the
contents. Masked operations of search elements need no bit mask, so the
summary keeps them apart from those of ordinary elements.

Program 3, the TCAM sequence, runs March C- over the 65-bit word, then
searches invalid entries with walking keys (valid bit and match lines stuck
at match), don't-care entries (care cells), exact arrays of both polarities
with walking keys (every comparator stuck at match, eight times per bit), every
entry's full match up and down at both polarities (match lines and
comparators stuck at mismatch, every index bit at 0 and 1, multi-hit set),
and finally each entry as the only match (multi-hit clear).

Clocking and resets
-------------------

=========== ========== ======================= ================================
Domain      Clock      Reset                   Contains
=========== ========== ======================= ================================
test clock  ``clk``    ``rst_n``, ``por_n``    everything except the TAP side
TCK         ``tck``    ``trst_n``              ``cmb_tap``, ``cmb_tap_regif``
=========== ========== ======================= ================================

The APB slave runs on ``clk``, so the one crossing is between
``cmb_tap_regif`` and ``cmb_tap_regif_clk``. A four-phase level handshake
carries the register access, and a second one brings over a snapshot of
``SCHED_STATUS`` taken in one ``clk`` cycle. Only single-bit levels pass
through ``cmb_sync_2ff``. The command, result and snapshot sit in registers
that hold still while the other side may sample them. The handshake rules were
settled with the Murphi model in ``model/regaccess.m`` before the RTL, and the
specification lists what it found. The rule that matters most is that a reset
on one side alone can neither replay an access nor invent one. For that reason
``rst_n`` leaves the acknowledge and the request synchronizers alone, and
they reset on ``por_n`` only. The result and snapshot registers have no reset
at all. Each is written before the other side can read it, and a result
whose error bit is set shows zero data on the TCK side.

Each reset input goes through ``cmb_reset_sync`` (asynchronous assertion,
synchronous release), and every flop behind it resets synchronously. ``rst_n``
is the warm reset of the ``clk`` domain. It returns every controller, collar,
ring, log and the scheduler to idle and puts every macro back on its
functional port. ``por_n`` does all of that and also clears the repair
registers, the repair controller and the loaded flag. Soft repair therefore
survives a warm reset under functional traffic. The TAP state machine and
instruction register are the one exception to synchronous reset. 1149.1 needs
``trst_n`` to force Test-Logic-Reset without TCK running, so those flops are
reset and released by ``trst_n`` itself, without the synchronizer, and the
controller follows TMS from the first TCK after the release.

A synchronized reset still falls between clock edges, so it must not decide
a load of state that it does not clear, or one landing could reach only some
of its flops. The warm reset synchronizer therefore also gives a retimed
copy, one flop behind its first stage, which falls one edge later and rises
at the same edge. The APB slave, the arbiter, the ``clk`` side of the
crossing, the repair controller and the analysers reset on it, and it gates
the RESOURCE load and the apply at the end of a run into the repair
registers. On the TCK side a TAP reset reaches the handshake only through
the flops it clears, never as a term of the request or the command load.

Flow control
------------

Backpressure exists in only a few places, and each follows one rule.

================= ============================================================
Where             Rule
================= ============================================================
Register bus      One access in the whole space at a time. The TAP wins a tie
                  and a waiting master goes next. Every access ends in done
                  or error, and a silent window is timed out.
TAP access        A scan whose capture showed busy issues nothing, and
                  software scans it again.
Test bus          One operation a cycle with no handshake. The only hold is
                  the datalog credit, taken between two addresses.
Fail return       Fixed latency per memory type, no handshake.
Datalog           At most one push a cycle. The stall policy holds issue on
                  credits, and the drop policy never holds. Reads have no
                  side effect, and a record leaves only on a pop write.
Analyser          One failing word a cycle, no hold.
Collar ring       One access per group at a time. During a run an enabled
                  collar takes only captures and SELECT updates.
Flash port        One command at a time, never while the bank may be busy.
Repair chain      One transfer at a time, refused while the scheduler runs.
================= ============================================================

Software and running hardware meet only through locked registers. A
controller's program and configuration, the budget and the weights can be
written only while the scheduler is idle, so the demand registered at start
stays true until the run ends.

The scheduler is a short pipeline of its own. It samples ``COLLAR_EN``, the
sequential flags and the flash bank enables in a flop every cycle, so the
cycle after the start write sums the weights from flops rather than from the
sequencers' outputs. The next cycle registers the demands and drops any
controller over the budget, and launch decisions start in the cycle after
that, one a cycle. The controllers' ``ctrl_done``, ``ctrl_fail`` and
``ctrl_error`` are also taken through a flop, and a controller keeps its
demand charged through the cycle after its done. That keeps the five-way
finish sum off the path from another unit, at the cost of one cycle before a
waiting controller can use the freed demand. The first controller starts four
cycles after the start write and a waiting one three cycles after the done
that made room for it (specification, *Launch timing*).

A flash bank that timed out stays in test until it sees busy low, which can be
long after its run has ended. The scheduler takes ``fl_test`` through a flop
and charges such a held bank's weight to the headroom like a running
controller, up to the decision in the cycle after its release. The flash
controller's own demand covers the banks held at its start, so its fit and its
launch leave them out. The amounts that the flash controller's fit, launch and
end move are registered a cycle ahead, so the fit compare and the headroom
adder keep their depth. A BUDGET or weight write between runs that would put a
held bank over the budget is refused.

Diagnosis
---------

Logging runs are sequential, so one collar is active. In a diagnosis element
every failing compare-enabled read makes one datalog record. The collar
returns only the fail flag and failing bits, and the sequencer's shadow
pipeline supplies the test cycle, the indices and the physical coordinate,
aligned to the active collar's latency. ``cmb_diag_capture`` maps that
coordinate to the logical address with its own scrambler for the collar's
type.

The buffer is a short FIFO in ``cmb_rf_1r1w``. Under the stall policy the
sequencer reserves credits for every loggable read of an address before the
first one issues, and stalls at the address boundary when there are too few.
A stall therefore never splits the back-to-back operations that sensitize a
dynamic fault, and issue picks up with exactly the operation that was next.
The depth covers the deepest latency of the group plus a full address group
with some margin, so a fault-free run never stalls.

A stall stretches the time between two addresses and can hide or expose a
retention fault. Retention work uses the drop policy, which never stalls.
After the first drop every later record of the pass is dropped too, so the
log is a clean prefix with no holes. A resume run then replays the pass from
the start and suppresses records up to the last one software holds. A replay
does not feed the analysers and cannot change the repair state, and a status
flag tells software when the repair state has changed since the original
pass.

The same logging runs fill an eight-entry March syndrome table keyed by collar
and logical address. Independently of logging, each collar's own registers
(reached over the ring) hold its first failure, per-element fail flags and a
CRC signature of the words read.

Repair
------

Types A, B and D are repairable, which gives the 24 instances in groups 0 to 2.
Each has its own analyser fed from the collar's compare register, so analysis
works in parallel runs too. An analyser has two stages. The first reads no
analyser state and registers the row, a saturated count of failing I/Os and the
lowest four I/O indices. The second stage applies the must-repair rules against
an eight-entry fault list in one cycle. We split it this way so that one
failing word a cycle fits the 450 MHz clock. After the pass a final allocation
tries the orders of the spares still free.

The lowest four failing I/Os come from a binary tree over the failing bits.
Each node takes the lowest four of its lower half and fills the rest from its
upper half, so the count of failing bits in the lower half selects the merge,
and every level adds one bit to the indices. A type A word of 144 bits needs
eight levels. For example, when bits 3, 9 and 70 fail, the node over bits 0
to 127 takes bits 3 and 9 from its lower half and bit 70 from its upper half.
Only the root clears the indices beyond its count. The tree is its own module,
``cmb_analyzer_encode``, which holds no state.

The walk of the final allocation keeps its state in the analyser. Its cover
check and the pick of the next list entry are combinational and sit in
``cmb_analyzer_alloc``, which holds no state either.

The result is held pending and reaches the repair register only on APPLY or
apply-at-end (which has no effect in a logging run). Loading it on its own
would put a later resume replay on different spares from the original pass. The
repair register drives the macro's repair port, and the next analysis starts
from the spares already applied, so a rerun adds to them.

For the repair chain each repair register carries a 42-bit shadow stage.
``cmb_repair_ctrl`` shifts the chain out to the fuse controller on STORE and
in on LOAD, and a LOAD updates all 24 registers in one cycle only when the
header and CRC check out. Because the chain moves the shadow stages and not
the registers, the repair ports stay steady under functional traffic.

The chain enters repair register 23 at bit 41 and leaves from register 0 at
bit 0, running through groups 2, 1 and 0 in that order. The first data bit of
a frame therefore lands in register 0 bit 0 after 1008 shifts, and a STORE
sends register 0 first. Group 3 has no repairable memory and is off the chain.
The chain strobes and the chain input leave flops in the controller, because
they fan out to every repair register in three groups.

Flash
-----

``cmb_flash_bist`` runs a program of up to 16 steps (erase, program, read,
pause, loop and end) on one or both banks. Each bank has its own engine, so in
a parallel run the banks proceed independently. A flash collar registers
every signal once on the way out and once on the way in. Busy reaches the
controller late, so the controller treats it as high for a fixed window after
every command and pulse edge. This is what guarantees that no command meets a
busy bank. Pulse widths, waits, pauses and the busy timeout are 24-bit cycle
counts, and a pulse is high for exactly its count. An abort cuts a pulse on
the next cycle, and the bank is released once busy falls, under the same
timeout. The first four failures are logged in full and later ones are
counted.

Each engine decides in every cycle what its bank port does two cycles later,
because the decision passes the engine's own output register and then the
collar's. Busy comes back through the collar's input register, so a sample
taken at the bank in cycle j is acted on at the port in cycle j + 3. After a
PROGRAM or ERASE_SECTOR command or a pulse fall the engine ignores busy for
four cycles, then waits for a low sample with the timeout counter running. One
25-bit down counter per engine serves the pulse, the read wait, the pause and
the timeout in turn, since a bank only ever waits for one of them. The read
data is compared in the cycle it leaves the collar, and the same cycle decides
the next command, which is what lets a verify retry follow its read by exactly
three cycles.

A blank-check read is an ordinary read with all ones as its expected word. The
engine issues it in the cycle where it would otherwise issue the word's
PROGRAM, and the read's compare cycle then issues the PROGRAM in the usual way,
so the blank check costs one read and no new state besides a flag that tells
the read which word to expect.

``ctrl_done``, ``ctrl_fail`` and ``ctrl_error`` leave flops. The controller
knows a bank's release two cycles ahead, because the release passes the
engine's output register and the collar's, so done can be computed a cycle
early and registered with no change in its cycle. A timeout is different. It
is decided on the last busy sample, which only reaches the engine through the
collar's input register, so done after a timeout rises one cycle after the
timeout itself.

In a series run we start bank 1's engine in the cycle in which bank 0's engine
releases, so ``fl_test[1]`` rises in the cycle in which ``fl_test[0]`` falls.
That start is made two cycles before bank 1 is in test at the port, and an
abort can still arrive in between. If the controller sees an abort in the
cycle right after the start, the engine is sent back to idle and its test
output is masked for that one cycle, so the collar never registers it. Bank 1
then counts as finished at once with a clear status, and done follows bank
0's release. An abort one cycle later finds bank 1 in test and aborts it like
any running bank. For example, with bank 0 released at 132, an abort at 131
ends the run at 132 with no activity on bank 1, and an abort at 132 releases
bank 1 at 135. The mask is the only combinational path from ``ctrl_abort`` to
a collar. A bank 1 that is still held after a timeout in an earlier run is taken
back into its hold, with its test output kept high, because it may only let
go after a low busy sample. Only a release inside a segment that the run
started counts towards done.

====================== =====================================================
Module                 Job
====================== =====================================================
``cmb_flash_bist``     run start and end, series hand-over, abort and
                       timeout spread, result
``cmb_flash_engine``   one per bank: steps, loops, timers, bank commands
``cmb_flash_regs``     flash window, program check, counts and failure log
``cmb_flash_collar``   one per bank: output and input registers, functional
                       mux
====================== =====================================================
