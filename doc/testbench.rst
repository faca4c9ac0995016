=========
Testbench
=========

The top-level testbench ``cmb_tb_top`` places ``cmb_top`` among models of
everything it drives. The 64 SRAMs, the two TCAMs, the two flash banks and the
fuse controller are behavioural models, and the TAP and APB are driven by bus-functional models
(BFMs) whose tasks the tests call. State that the tests and the models share
lives in the package ``cmb_tb_pkg``. The test program is the module
``cmb_tb_tests``, instantiated as ``u_tests``, which picks its test from
``+test=NAME`` and ends with a ``TEST PASSED`` or ``TEST FAILED`` line and
``$finish``. The file list is ``dv/tb.f``.

Structure
---------

====================== ======================== ====================================
Instance               Module                   Role
====================== ======================== ====================================
``u_dut``              ``cmb_top``              design, every port connected by name
``g_mem[i].u_mem``     ``cmb_sram_model``       SRAM instance ``i`` (0 to 63)
``g_tcam[t].u_tcam``   ``cmb_tcam_model``       TCAM ``t`` on bus position ``64 + t``
``g_flash[b].u_flash`` ``cmb_flash_bank_model`` flash bank ``b``
``u_fuse``             ``cmb_fuse_model``       fuse controller
``u_tap``              ``cmb_tap_bfm``          TCK, TMS, TDI, TRST_N, samples TDO
``u_apb``              ``cmb_apb_bfm``          APB4 master on ``clk``
``u_power``            ``cmb_tb_power_monitor`` summed test power against the budget
``u_tests``            ``cmb_tb_tests``         test program
====================== ======================== ====================================

Every DUT port is a net of ``cmb_tb_top`` with the port's own name, so a test
reads ``cmb_tb_top.bist_done`` or ``cmb_tb_top.mem_test`` directly. The memory
models are wired to their slices of the packed buses with the offset functions
of ``rtl/include/cmb_memory_map.vh``, the same ones the RTL uses. Instances
without a write address, bit mask or repair port get a constant in its place
(all-ones for the mask).

``clk`` runs at 450 MHz (period 2222 ps) from time 0. ``cmb_tb_pkg::cycle``
counts its rising edges. It is updated with a nonblocking assignment, so every
process woken by rising edge ``k`` reads ``k``, and the memory models log that
number.

Start-up and resets
-------------------

At time 0 the top reads its plusargs, loads the fault file if one is given,
and calls ``power_on_reset()``. That task holds ``por_n``, ``rst_n`` and
``trst_n`` low for 16 cycles, releases them, waits 8 more cycles for the reset
synchronizers, clears the pin log and the functional access counts, and then
sets ``reset_done`` and triggers ``reset_done_event``. The test program waits
on ``reset_done`` before it starts. Nothing relies on initial values in the
DUT, and builds run with ``+verilator+rand+reset+2``.

================================ ==========================================================
Task                             Action
================================ ==========================================================
``power_on_reset()``             the full power-on sequence above; a test can repeat it
``warm_reset(n)``                ``rst_n`` low for ``n`` cycles, from a falling edge
``por_reset(s, n)``              ``por_n`` alone low for ``n`` cycles with ``fuse_autoload``
                                 set to ``s``, from a falling edge
``assert_rst_n()``               ``rst_n`` low at once, for resets at an arbitrary time
``release_rst_n()``              ``rst_n`` high at once
``wait_cycles(n)``               ``n`` rising edges of ``clk``
``func_write(i, a, d, m)``       one functional write of instance ``i`` through ``func_*``
``func_read(i, a, d)``           one functional read, returning the data once it is on
                                 ``mem_rdata``
``func_lookup(i, k, h, m, x)``   one functional search of TCAM position ``i`` (64 or 65)
                                 with key ``k``, returning ``func_hit``,
                                 ``func_multi_hit`` and ``func_index`` once they are valid
================================ ==========================================================

``fuse_autoload`` is a variable of the top, 0 unless a test sets it before it
calls ``power_on_reset()`` or ``por_reset()``. The ``func_*`` and ``flf_*``
inputs stay idle (all 0) except during the functional tasks and the in-field
reset tests, which drive random addresses and data on them while the block is
in reset. ``func_search`` and ``func_key`` are idle in the same way.

============================ ====================================================
Plusarg                      Meaning
============================ ====================================================
``+test=NAME``               test to run, read by the test program
``+seed=N``                  seed, passed by the runner with
                             ``+verilator+seed+N``
``+faults=PATH``             fault file loaded before reset
``+max_cycles=N``            watchdog limit in ``clk`` cycles, default 2,000,000
============================ ====================================================

When the watchdog expires the top prints ``TEST FAILED watchdog`` and calls
``$fatal``.

TAP driver
----------

``u_tap`` runs TCK at 50 MHz (period 20 ns) from time 0. The tasks change TMS
and TDI after a falling edge and take TDO at the rising edge, where it is
stable because the DUT changes it on the falling edge. A tracker follows the
TAP state from TMS, whoever drives the pins, and flags ``tdo_en`` with
``$error`` whenever it is not high exactly in Shift-IR and Shift-DR. An IR
scan checks the captured value 4'b0101 in the same way.

================================================ ==================================================
Task                                             Action
================================================ ==================================================
``trst_reset()``                                 ``trst_n`` low for two TCK periods, released while TCK is high
``tms_reset()``                                  five TCKs with TMS high
``goto_idle()``                                  shortest path to Run-Test/Idle
``idle(n)``                                      ``n`` TCKs in Run-Test/Idle
``ir_scan(ir)``                                  IR scan, ends in Run-Test/Idle
``dr_scan(len, din, dout)``                      DR scan of up to 64 bits, ends in Run-Test/Idle
``dr_scan_pair(len, d0, d1, o0, o1)``            two DR scans on the shortest path (Update-DR,
                                                 Select-DR-Scan, Capture-DR)
``dr_scan_abort(len, din, shifted)``             shifts ``shifted`` bits, then five TCKs with TMS
                                                 high
``reg_access(write, addr, wdata, rdata, error)`` one register access through REG_ACCESS
``reg_write(addr, wdata, error)``                ``reg_access`` for a write
``reg_read(addr, rdata, error)``                 ``reg_access`` for a read
``read_idcode(id)``, ``read_status(s)``          IDCODE and STATUS scans
``stop_tck()``, ``start_tck()``                  stop TCK low after the current period, restart it
``bitbang_session(cfg, ms, status, line)``       hand the pins to OpenOCD, see `OpenOCD test`_
================================================ ==================================================

``reg_access`` scans the command until a capture shows ``busy`` low, which
means that scan's Update-DR issued it. It then waits 8 TCKs in Run-Test/Idle
and polls with reads of the same address until a capture shows ``busy`` low
and ``done`` high, and returns that capture's error and data. Every poll issues
a read, because any scan whose capture shows ``busy`` low issues its own
command, and reads have no side effects. Both loops stop after 64 scans with a
``TEST FAILED`` line. A capture with ``busy`` and ``done`` both low after an
access was issued means the access was lost, which also fails.

A task called while TCK is stopped fails at once rather than hang.

APB driver
----------

``u_apb`` drives the setup phase after a rising edge and the access phase one
cycle later, then samples ``pready`` at each falling edge until it is high.
``pprot`` is random on every transfer because the slave ignores it. After
power-on reset the driver also checks that ``prdata`` is 0 outside the last
cycle of a read.

============================================== ==============================================
Task                                           Action
============================================== ==============================================
``write(addr, data, err)``                     write with ``pstrb`` 4'b1111
``read(addr, data, err)``                      read
``write_strobe(addr, data, strb, err)``        write with the given ``pstrb``
``access_only(write, addr, data, rdata, err)`` access phase with no setup phase before it
``write_pair(a0, d0, a1, d1, gap, e0, e1)``    two writes, the second set up ``gap`` cycles
                                               after the first one's access phase (0 is back
                                               to back)
============================================== ==============================================

A transfer that sees no ``pready`` within 1,000 cycles prints ``TEST FAILED``
and returns an error.

Both drivers run their work in one process of their own, and each task only
posts a request to it and waits for the answer. Calls from concurrent
processes are therefore served one at a time, in call order. We do this
because Verilator inlines a task at every call site, and tests that call the
scan tasks from many places would otherwise take many minutes to build. The
package keeps its array and fault functions in a class for the same reason.

Power monitor
-------------

``u_power`` watches the pins in windows that a test opens with
``open_weights(name, weights, budget)`` before a scheduler start and closes
with ``close()`` once the pins are quiet. ``weights`` is the 68-entry weight
table, and the older ``open(name, weights, budget)`` takes the first 66 entries
and counts the TCAMs at weight 0. In a window the monitor keeps, for every SRAM
and TCAM, the cycles of its first and last operation with ``mem_test`` high (a
search is an operation), and for every flash bank each stretch with
``fl_test`` high. These are the spans that draw
test power under the specification's budget rule. At ``close()`` it adds up
the weights of the spans that overlap at each span's first cycle, which is
where the sum can rise, and reports the largest sum and the first cycle over
the budget, if any. A bank counts by its ``fl_test`` alone, also after the
flash controller's done, and a bank that is already high when a window opens,
such as one still held after a timeout, counts from that cycle. Its stretches
stay in ``bank_rise[b]`` and ``bank_last[b]`` for the tests, which take the
release of a held bank from there. It also reports the largest sum of the weights of every
memory with ``mem_test`` or ``fl_test`` high, which is larger in any parallel
run of more than one type and is not held against the budget.

The monitor also gives the tests the first and last cycle in which each
controller showed activity at the pins (any ``mem_test`` bit of the group, or
``fl_test``), the cycle in which ``bist_done`` rose with the value of
``bist_fail`` in that cycle, whether ``bist_fail`` moved while ``bist_done`` was
high, the cycle in which ``irq`` rose, and the cycles in which ``bist_busy``
rose and fell. For a sequencer the first and last cycles are also kept for its
operations alone, so a test can tell the first memory operation from the
first ``mem_test`` cycle.

SRAM model
----------

``cmb_sram_model`` takes one parameter, the instance number, and looks up its
type, shape, pipeline stages, ports and mask in the inventory. It follows the
SRAM protocol of the interface specification. The pins are sampled at every
rising edge, the operation reaches the array ``I`` edges later, and read data
leaves ``O`` edges after that. A two-port read and write in the same cycle
read first, so a read of the written address returns the old data. Every
protocol breach (an unknown ``me`` or ``we``, an unknown or out-of-range
address while enabled, an unknown mask bit or an unknown data bit that is
written) is reported with ``$error``, which ends the test.

The cells are kept in physical order. Each entry of the array is one physical
word, indexed by ``(bank * rows + row) * mux + column``, and its bit ``i`` is
the cell on bit line ``pcol(i, column)``. A cell holds the physical value, so
an inverted cell holds the complement of the logical data. The memories start
with random contents.

The package offers the scrambling of the specification and back-door access:

=================================================== ===========================================
Function                                            Result
=================================================== ===========================================
``log_to_phys(inst, addr, bank, row, col)``         physical coordinate of a logical address
``phys_to_log(inst, bank, row, col)``               logical address of a physical word
``pcol(inst, bit, col)``                            bit line of a data bit in a column
``pcol_to_bit(inst, pcol, bit, col)``               data bit and column of a bit line
``inverted(inst, row, pcol)``                       1 if the cell stores inverted data
``mem_peek(inst, addr)``                            logical word after repair, with no fault
                                                    triggered
``mem_poke(inst, addr, data)``                      writes a word through repair, with no fault
                                                    triggered except stuck-at
``mem_fill(inst, data)``                            every word and every spare cell
``mem_fill_random(inst)``                           every word to a random value, through
                                                    ``mem_poke``
``mem_dump(inst, contents)``                        every word by logical address, as
                                                    ``mem_peek`` reads it, into a dynamic array
``mem_load(inst, contents)``                        every word from such an array, through
                                                    ``mem_poke``
``mem_compare(inst, expected, text)``               the number of words that differ from
                                                    ``expected`` outside the excluded bits,
                                                    with the first of them described in
                                                    ``text``
``mem_exclude_bits(inst, addr, bits)``              leaves bits of one word out of
                                                    ``mem_compare``
``mem_exclude_cell(inst, bank, row, pcol)``         leaves one physical cell out
``mem_exclude_faults(inst)``                        leaves out the victim cell of every fault of
                                                    the main array, and both words of an
                                                    address decoder fault
``mem_clear_exclusions()``                          empties the exclusions of every instance
``clear_pin_log()``                                 empties the pin log of every instance
=================================================== ===========================================

A transparent run should leave every word as it found it. A test dumps the
contents before the run and compares them after it, and a fault test first
excludes the cells its faults may change. Spare cells are never excluded by
``mem_exclude_faults``, because the word they belong to follows the repair.

The package ``cmb_tb_ecc_pkg`` plays the SoC's encoder on the functional side
of types A, B and D. It holds its own copy of the code table of the
specification, apart from the reference model's, so the tests compare two
encoders written separately. A transparent ECC test fills the memory with
codewords and then flips stored bits to plant latent errors.

=================================================== ===========================================
Function                                            Result
=================================================== ===========================================
``ecc_check_bits(data)``                            the 8 check bits of 64 data bits
``ecc_slice_syndrome(slice)``                       syndrome of a 72-bit slice, 0 for a codeword
``ecc_slices(inst)``                                2 for type A, 1 for B and D, 0 otherwise
``ecc_encode_word(inst, word)``                     the word with the check bits of every slice
                                                    recomputed
``mem_fill_codewords(inst)``                        a random codeword in every word, through
                                                    ``mem_poke``
``mem_flip_bits(inst, addr, bits)``                 inverts the given stored bits of one word
``mem_count_bad_words(inst)``                       the number of words with a slice that is
                                                    not a codeword
=================================================== ===========================================

Pin log
~~~~~~~

While its ``mem_test`` bit is 1, a model appends every operation seen at its
pins to ``cmb_tb_pkg::pin_log[inst]``, a queue of ``pin_op_t``. While it is 0,
the model counts the operation in ``func_reads[inst]``, ``func_writes[inst]``
or, for a TCAM search, ``func_searches[inst]`` instead. ``inst`` is the bus
position, so the TCAMs log at 64 and 65.

================= ============================================================
Field             Value
================= ============================================================
``cycle``         rising edge at which the pins were sampled
``write``         1 for a write
``addr``          logical address (the write address for a two-port write)
``wdata``         write data, zero-extended to 144 bits
``mask``          bit mask, all ones for types without one
``has_rdata``     the read data has appeared
``rdata``         read data as it appeared on ``mem_rdata``, or for a search
                  the outcome word (hit in bit 0, multi-hit in bit 1, index in
                  bits 9:2)
``rdata_cycle``   rising edge from which it was on ``mem_rdata``, which is
                  ``cycle + I + O``
``search``        1 for a TCAM search, which has ``write`` at 0
``key``           search key
================= ============================================================

A two-port cycle with both a read and a write logs the read first. A TCAM
cycle with an access and a search logs the access first.

Repair port
~~~~~~~~~~~

Repairable models decode the 42-bit bundle {``col1_io[7:0]``,
``col0_io[7:0]``, ``col_en[1:0]``, ``row1_addr[10:0]``, ``row0_addr[10:0]``,
``row_en[1:0]``}. A row address is the physical ``{bank, row}``. An enabled
spare row replaces that physical row, and an enabled spare column replaces its
data bit (I/O) in every word. Spare row 0 wins over spare row 1 on the same
row, and likewise for the columns. A column repair applies on top of a row
repair, and in a replaced row the repaired bit comes from the cell where the
spare row crosses the spare column, which is a cell of its own. Spare cells
start random, hold logical data and can be stuck (see the ``spare_`` primitives
below). The bundle is sampled at every rising edge and used by the operations
that reach the array from then on.

Fault primitives
----------------

Faults are injected by physical coordinate (bank, row and bit line), so the
tests see the effect of the scrambling exactly as silicon would. Every value in
a fault is a physical cell value, so a stuck-at-1 cell of inverted storage
reads as logical 0. The primitives follow the static and dynamic fault
classes of "An Efficient Fault Detection and Diagnosis Methodology for
Volatile and Non-Volatile Memories" (section 2.1, Testing Volatile Memories)
and the fault models of "Verification Methodologies for Memory BIST" (section
2.1, Fault in the Memories).

=========== ==================================================================
Primitive   Behaviour
=========== ==================================================================
``saf``     stuck-at: the cell always holds the value
``tf``      transition: a write cannot take the cell ``up`` (0 to 1) or
            ``down`` (1 to 0)
``cfst``    state coupling: while the aggressor holds its state, the victim is
            forced to the victim value, also over writes to it
``cfid``    idempotent coupling: a write that takes the aggressor ``up`` or
            ``down`` forces the victim to the victim value
``rdf``     read destructive: a read of the cell holding the value flips it
            and returns the flipped value
``drdf``    deceptive read destructive: a read of the cell holding the value
            returns the value and flips the cell
``dynrdf``  two-read dynamic: of two reads of the cell on consecutive array
            edges, the second flips the cell holding the value and returns the
            flipped value
``af``      address decoder: a logical address reaches another word
            ``instead`` of its own, or ``also`` reaches it (writes go to both
            words, and a read returns the AND of the two logical words)
``ret``     retention: a cell holding the value flips once the given number of
            cycles has passed since its last write; a read at cycle ``w + N``
            after a write at ``w`` sees the flip
=========== ==================================================================

Aggressors are physical neighbours in the same bank, named from the victim:
``n`` is row - 1, ``s`` is row + 1, ``w`` is bit line - 1 and ``e`` is bit line
+ 1. A forced victim does not in turn act as an aggressor. The primitives above
act on the main array only, so a repaired row or bit hides them. The spares
take stuck-at cells only, by logical value, and these show only while their
spare is in use.

The faults of instance ``i`` are held in ``cmb_tb_pkg::faults[i]`` and
``spare_faults[i]`` in the order they were added, and tests read them there.
The engine also indexes them by physical word, so an array access looks only at
the faults whose victim lies in the word it reads or writes and at the
idempotent couplings whose aggressor lies in it. Retention and state coupling
faults are checked before and after every operation on their instance, and an
address decoder fault is looked up by its address. Faults on one cell act in
the order of the queue, so the last stuck-at fault of a cell decides its value.
The index follows every fault added with ``add_fault_text()`` or a fault file
and is emptied by ``clear_faults()``. Tests must not edit the queues directly.

Fault file
~~~~~~~~~~

A fault file holds one fault a line, and ``#`` starts a comment. A line gives
the instance, the primitive and its fields. The instance is the bus position,
0 to 63 for the SRAMs and 64 and 65 for the TCAMs (instances 66 and 67 of the
weight table). Numbers are decimal, or hexadecimal with ``0x``.

==================== ======================================================
Primitive            Fields after the instance and primitive
==================== ======================================================
``saf``              bank row pcol value
``tf``               bank row pcol ``up`` | ``down``
``cfst``             bank row pcol aggressor aggressor_state victim_value
``cfid``             bank row pcol aggressor ``up`` | ``down`` victim_value
``rdf``              bank row pcol value
``drdf``             bank row pcol value
``dynrdf``           bank row pcol value
``af``               address other_address ``also`` | ``instead``
``ret``              bank row pcol value cycles
``spare_row_saf``    spare pcol value
``spare_column_saf`` spare bank row column value, for the cell of that word
``spare_cross_saf``  row_spare column_spare column value
``comparator``       entry key_bit ``match`` | ``mismatch`` (TCAM only)
``match_line``       entry ``match`` | ``mismatch`` (TCAM only)
``index_saf``        index_bit value (TCAM only)
``multi_hit_saf``    value (TCAM only)
==================== ======================================================

For example, these lines put a stuck-at-1 cell in bank 2 of instance 0 and a
state coupling fault in instance 4, whose victim is forced to 1 while the cell
east of it holds 0:

.. code-block:: text

   # group 0, collars 0 and 4
   0  saf  2 17 300 1
   4  cfst 0 1000 77 e 0 1

A file is loaded with ``+faults=PATH`` or ``cmb_tb_pkg::load_fault_file()``,
and one line with ``add_fault_text()``. ``clear_faults()`` removes them all.
A malformed line or a coordinate out of range stops the simulation with
``$fatal``. The files in ``dv/tests/cases`` place each primitive on instances
0, 4, 40 and 56 (types A, B, E and G), one primitive a file, and
``parallel_group0.flt`` holds the two stuck-at cells of a parallel run of group
0. ``tcam_search.flt`` holds search-logic faults of both TCAMs.

TCAM model
----------

``cmb_tcam_model`` takes one parameter, the bus position (64 or 65), and
models the TCAM port of the interface specification. Its read/write port
behaves as the SRAM model of a single-port macro without a bit mask, with one
input and one output stage. The search port is sampled on the same edges. A
search reaches the array one edge later and sees every write that reached the
array on an earlier edge, so a write and a search sampled together do not see
each other. The results leave one edge after that and stay on the outputs
until the next search replaces them.

========== === ===== ======================================================
Port       Dir Width Meaning
========== === ===== ======================================================
me, we     in  1     read/write port, as for a single-port SRAM
addr       in  8     entry
wdata      in  65    entry word: value 31:0, care 63:32, valid 64
rdata      out 65    read data
test       in  1     ``mem_test``, which selects the pin log
search     in  1     search enable
key        in  32    search key
hit        out 1     some entry matches
multi_hit  out 1     two or more entries match
index      out 8     lowest matching entry, 0 when none matches
========== === ===== ======================================================

The entries are kept in the package's array like any other memory, entry
``e`` on physical row ``e``. Stored-cell faults are therefore placed by bit
line through the paired interleave (value bit ``k`` on line ``2k``, care bit
``k`` on ``2k + 1``, valid on line 64). For example ``64 saf 0 50 15 0`` holds
the care cell of key bit 7 of entry 50 at 0, so that entry matches either value
of the key bit. On its array edge a search applies retention and state
coupling as an access does. It does not trigger the read faults (``rdf``,
``drdf`` and ``dynrdf``), because a search does not read through the bit
lines, and address decoder faults act on the read/write port only.

The search logic takes faults of its own, in the order they were added, so
the last fault of a comparator, match line or output bit decides.

=================== ======================================================
Primitive           Effect on every search
=================== ======================================================
``comparator``      key bit ``k`` of entry ``e`` never mismatches
                    (``match``), or mismatches whenever its care bit is 1
                    (``mismatch``)
``match_line``      entry ``e`` always matches, valid or not (``match``),
                    or never matches (``mismatch``)
``index_saf``       ``index[b]`` reads the value, also on a miss
``multi_hit_saf``   ``multi_hit`` reads the value
=================== ======================================================

``cmb_tb_pkg::tcam_search(inst, key, hit, multi_hit, index)`` returns the
outcome of a search over the present cells and faults of a TCAM, which is what
the model computes on its array edge when no retention or coupling fault is
due. The reference model predicts searches with it.

The model reports the errors of the SRAM protocol on its read/write port, and
an unknown ``search`` or an unknown key bit while ``search`` is 1, through
``protocol_error()``. A test that provokes them on purpose sets
``protocol_errors_expected``, and the errors are then counted in
``protocol_errors`` and kept in ``last_protocol_error`` without ``$error``.
Note that Verilator simulates two states, so an X driven on a pin reads as 0
or 1 and none of the unknown-value checks can fire.

Flash bank model
----------------

``cmb_flash_bank_model`` follows the bank protocol of the interface
specification. It samples its pins at every rising edge and drives ``fl_busy``
and ``fl_rdata`` for the next cycle. Its state lives in the package
``cmb_tb_flash_pkg``, so that the tests and the flash reference model can reach
it by bank number. Each bank holds 65,536 words of 64 bits, all ones after
start-up.

================ ============================== ========= ====================
Parameter        Package field                  Default   Plusarg
================ ============================== ========= ====================
A                ``timing[b].access``           3         ``+flash_a=N``
B                ``timing[b].busy_latency``     2         ``+flash_b=N``
Tsetup           ``timing[b].setup``            2         ``+flash_tsetup=N``
Trec             ``timing[b].recovery``         4         ``+flash_trec=N``
Tprog            ``timing[b].program_time``     2,000     ``+flash_tprog=N``
Terase           ``timing[b].erase_time``       200,000   ``+flash_terase=N``
================ ============================== ========= ====================

A plusarg sets the value for both banks at time 0, and a test changes one bank
with ``set_timing(b, t)`` before it starts a run. Every flash test prints the
parameters of both banks before each run. A test holds a bank busy by setting
``stuck_until[b]``, and ``fl_busy`` is then high in every cycle below that
cycle number.

While a READ's data is not yet due, and after any other command, ``fl_rdata``
carries a fresh random word every cycle, so a compare on the wrong cycle
fails. A pulse that ends at least Tprog (or Terase) cycles after it rose
programs (or erases) when it falls, and a shorter one only adds its busy time.
Every protocol breach of the specification is reported with ``$error`` and
counted in ``flash_errors``, and the model stays silent while ``fl_test`` is 0
and the functional side idles.

Cells and faults
~~~~~~~~~~~~~~~~

The cells of bank ``b`` are the object ``banks[b]`` of class ``flash_cells``.
A test adds faults with ``add_fault(kind, word, bit, n)`` and writes a
programmed word behind the bus with ``poke(word, data)``, which also arms an
over-program fault on the zero bits. ``read(word)`` returns what the bank
would put on ``fl_rdata``.

=============================== ============================================================
Kind                            Victim (word, bit)
=============================== ============================================================
``FAULT_STUCK_AT_0``            always reads 0
``FAULT_STUCK_AT_1``            always reads 1
``FAULT_SLOW_PROGRAM``          programmed by the ``n``-th effective pulse that programs it,
                                and an erase of its sector restarts the count
``FAULT_WORD_LINE_PROGRAM``     goes to 0 on an effective program pulse of another word of
                                its word line
``FAULT_BIT_LINE_PROGRAM``      goes to 0 when another word of its local bit line has the
                                bit programmed
``FAULT_WORD_LINE_ERASE``       goes to 1 when the sector beside it on the word line is erased
``FAULT_BIT_LINE_ERASE``        goes to 1 when another sector on its global bit lines is erased
``FAULT_OVER_ERASE``            after an erase of its sector, the bit reads 1 in every word of
                                its local bit line until the victim is programmed
``FAULT_OVER_PROGRAM``          once programmed, stays 0 through ``n - 1`` erases of its sector
``FAULT_SOURCE_LINE_PROGRAM``   goes to 0 when another word of its source line has the bit
                                programmed while the victim word is still erased
=============================== ============================================================

The source-line program disturb is the source-line program disturbance of
the list of flash-specific faults in "An Efficient Fault Detection and
Diagnosis Methodology for Volatile and Non-Volatile Memories" (section 2.2,
Testing Non-Volatile Memories). In the model, word lines 2r and 2r + 1 of a
sector share a source line, so two words of one sector share it when their
addresses differ only in bits [3:0]. The disturb acts only on a victim word
that reads all ones, so a victim that has been programmed is left alone. In an
ascending program of all zeros, word 0x0012 disturbs 0x0013, and the program
of 0x0013 then writes the same 0 over the disturbed bit. A READ sweep before
the programs finds nothing and a READ after them finds nothing either, so
with a solid pattern only a step that reads each word just before it programs
it catches the fault. A checkerboard, which leaves the disturbed bit at 1 in
the victim, catches it with a plain PROGRAM and READ.

Pin events
~~~~~~~~~~

The model also acts as the monitor of its bank. It appends every ``fl_test``
edge, every command and every pulse edge, with the cycle in which it was seen,
to ``pin_events[b]``. A command or a rising pulse that meets ``fl_busy`` is a
protocol error, so a run that ends without one never issued an action to a
busy bank. ``clear_pin_events()`` empties both lists, and the tests call it at
every start.

Fuse model
----------

The fuse model ``u_fuse`` is the fuse controller of the specification. It
holds one 1040-bit frame in ``image``, all zeros until a test calls
``preload(frame)``, and it reports every protocol error with ``$error``. Its
settings and test hooks are variables that a test writes directly.

=================== ========= ==================================================
Variable            Default   Meaning
=================== ========= ==================================================
``ack_delay``       4         cycles from ``fuse_req`` to ``fuse_ack``
``program_cycles``  2000      STORE programming time after ``fuse_req`` falls
``ack_never``       0         ``fuse_ack`` never rises, for the rise timeout
``ack_stuck_high``  0         ``fuse_ack`` is held high, for the fall timeout
=================== ========= ==================================================

A request that ends early is not an error while ``por_n`` is low, nor, with
``ack_never`` set, before ``fuse_ack`` rose. The counters ``loads``,
``stores`` and ``aborted`` and the cycle of the first shift
(``first_shift_cycle``, the rising edge that sampled it) let a test check a
transfer. A STORE lost to ``por_n`` during programming leaves the image as it
was.

OpenOCD test
------------

The OpenOCD test drives the TAP from a real debugger. It runs in the ``top``
build with ``+openocd``, which starts ``cmb_tb_openocd`` and keeps the test
program idle. It hands the TAP pins to a remote_bitbang server written in C
(``dv/tb/cmb_bitbang_dpi.c``), which listens on 127.0.0.1 at a port chosen by
the system and starts ``openocd`` with the remote_bitbang adapter and
``dv/tests/cases/openocd_mbist.cfg``. Each pin write from OpenOCD advances
simulated time by half a TCK period, so its TCK runs at 50 MHz.

The configuration declares a TAP with a 4-bit IR and IDCODE 0x1C3B1001,
checks the IDCODE and the ID register, selects collar 8 of group 0 (a type C
register file), starts March C- on sequencer 0 through ``SCHED_CTRL`` and
polls ``SCHED_STATUS`` until ``done``. Register accesses use ``drscan`` with
fields of 1, 16 and 32 bits and follow the same rescan rule as the TAP driver.
It prints a line ``MBIST RESULT PASS`` or ``MBIST RESULT FAIL`` with the
IDCODE and the status, or ``MBIST RESULT ERROR`` and the reason.

The test passes when OpenOCD exits with status 0, its result line reads
``PASS``, ``bist_done`` is 1 and ``bist_fail`` 0, and exactly 5,120
operations (10N over 512 words) were logged at instance 8. The server waits at
most 30 s for OpenOCD to connect and 60 s for each command, and kills OpenOCD
if it has not exited 60 s after the session. A missing ``openocd`` fails the
test. OpenOCD's own output is echoed with the prefix ``openocd:``.

Model checks
------------

The bench in ``dv/unit/sram_model`` drives instances of types A to G directly,
without the DUT, through a small pin driver per instance. It checks the
scrambling against the worked example of the specification and for bijection
on every type, the latency and the pin log of every type, bit masks, two-port
read-before-write, functional counting, every fault primitive on types A, B,
C, E, F and G (pipelined and two-port ones included), the repair port with its
priorities on types A and B, and that every fault file in ``dv/tests/cases``
loads. Its ``+test`` names are ``scramble``, ``protocol``, ``faults``,
``repair``, ``fault_file`` and ``all``.

A second bench there, ``tb_engine_compare``, runs the memory engine beside the
engine it replaced, which scanned every fault of the instance on each access
and is kept in ``tb_engine_reference_pkg``. Each scenario puts random faults of
every primitive, spare cells included, in a small window of one instance of
types A to H, often several on one cell, and then sends the same random reads,
writes, peeks, pokes, fills and repair changes to both engines. Every read and
peek must agree, and after each scenario so must every array word, spare cell
and fault record of the instance. It is not in ``dv/tests.txt`` and is run by
hand:

.. code-block:: text

   verilator --binary --top-module tb_engine_compare -F dv/unit/sram_model/engine_compare.f
   obj_dir/Vtb_engine_compare +scenarios=20000 +verilator+rand+reset+2 +verilator+seed+1

The bench in ``dv/unit/tcam_model`` drives both TCAM models directly. It
checks the type H shape and the paired interleave, whole-entry writes and
reads, the pin log and the functional counts (``entries``), exact, don't-care
and invalid entries, priority and multi-hit against a bit-by-bit prediction
over random entries (``search``), the search latency, held results and a write
beside a search (``timing``), random reads, writes and searches on every edge
checked on every edge (``stream``), legal traffic without protocol errors
(``protocol``), every search-logic fault (``search_faults``), stored-cell
primitives placed on value, care and valid cells (``cell_faults``) and
``dv/tests/cases/tcam_search.flt`` (``fault_file``). Every search is also
compared with ``tcam_search()`` and its pin-log entry. ``unknown_pins`` drives
X on each pin and fails under Verilator for the reason above.

Repair unit bench
-----------------

The bench in ``dv/unit/repair`` runs ``cmb_repair_ctrl`` with the 24 repair
registers chained as in the groups, an abstract analyser per repair index (a
pending flag that a load clears, a result and a status word) and a fuse
controller model of its own. The model raises ``fuse_ack`` a set number of
cycles after ``fuse_req`` (4 by default), presents or takes one frame bit after
every edge with ``fuse_shift`` high, and programs a STORE for 40 cycles. It can
also hold ``fuse_ack`` low, or high after the transfer, for the two timeouts.
The bench drives the synchronized ``rst_n`` and ``por_n`` directly, and the
bound checkers of both units are compiled in.

============= =================================================================
``+test``     What it checks
============= =================================================================
load_store    LOAD of a frame with junk in the unused bits, every cycle of the
              port table, one ``repair_written`` pulse per register, then a
              STORE of soft repair, CLEAR and a LOAD of the stored image
blank         an all-zero fuse sets the header and CRC flags and changes nothing
crc           a flipped data bit, a foreign header with a good CRC and a
              flipped CRC bit each leave the registers alone and clear loaded
timeout       ``fuse_ack`` on the last allowed cycle, one cycle late, never, and
              held after a good frame, then a LOAD that waits for it to fall
reset         ``rst_n`` in mid-shift leaves the LOAD running, ``por_n`` in
              mid-shift drops ``fuse_req`` and clears everything, and an access
              in the first cycle after each reset is served
autoload      busy through ``por_n``, ``fuse_req`` in the second cycle after
              release, a command in the first cycle refused
refusals      unlisted codes and offsets, read-only writes, every command while
              the scheduler runs and while a transfer runs
apply_clear   the analyser views, APPLY through REPAIR_MASK, apply-at-end and
              CLEAR, each with its ``repair_written`` pulses
all           every test above in one run, for the mutant table
============= =================================================================

Signature CRC unit bench
------------------------

The bench in ``dv/unit/crc`` places ``cmb_signature_crc`` at every word width
of the chip (32, 64, 72, 128 and 144 bits). It takes the 32 state columns and
the word columns of each instance from unit vectors, checks linearity and the
sum of the columns on random inputs, and compares a few words with the serial
loop of the ``SIGNATURE`` register. It then checks every set of one, two and
three word columns for a zero sum, and that the state columns have full rank,
so a difference already in the signature is never cancelled by a later word.
It prints the counts in its ``RESULT`` line.
