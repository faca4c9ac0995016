=================
Verification plan
=================

The top-level tests drive ``cmb_top`` through the TAP and APB bus-functional
models and compare everything it does with a transaction-level reference
model. The model and the tests are written from the interface specification
alone, and expected values come from the model, never from the design.

Reference model
---------------

The model (``dv/ref/cmb_ref_pkg.sv``) takes a run configuration as software
writes it (group, program, user elements, ``PROG_LENGTH``, sequential,
``COLLAR_EN``, ``PAUSE0`` to ``PAUSE2``, ``USER_BG_A``, ``USER_BG_B`` and
``USER_MASK``) and builds a run plan. The plan holds:

* the enabled collars that are valid and invalid under the four validity
  rules,
* the passes, in type order for a parallel run and in collar order for a
  sequential one (a program with a diagnosis element is always sequential),
* every slot of every pass with its issue cycle, where a slot is a pause run
  or an operation with its element, operation and repeat indices, physical
  bank, row and column, read or write, compare and mask flags, background and
  polarity.

Slot 0 of the first pass sits at cycle ``S + 4`` and every pass starts the
cycle after the fail return register of the previous pass's last operation.
The model applies its own scrambling tables and data generation, so it is
independent of the testbench helpers. The ``ref_model_check`` test compares
the two over every instance, because a shared mistake would go unnoticed in
every other test.

For each operation the model gives what the memory pins must show one cycle
after issue: the logical address, the write data on the mask-one bits, the
mask, and the expected read data (the masked read rule included). Read data
is not predicted. The scoreboard takes the data that each memory actually
returned from the pin log and hands it to the model's collars, which then
produce ``STATUS``, ``EXEC_STATUS``, ``DIAGNOSIS``, ``SIGNATURE`` and the ECC
register, the
sequencer's ``SEQ_STATUS``, the three maps, the cycle count, the datalog
records and the March syndromes. The top-level tests' common end-of-run check
reads these back and compares them with the model's, the collar registers
for each enabled collar. Whether a
fault is caught therefore follows
from the read data, and the coverage table below says what the tests require
of it.

A transparent run (``run_config.transparent``) makes each pass a prediction
pass and a test pass (``pass_t.predict``). The prediction pass holds the
program's reads alone with no compare. The test pass holds empty slots before
the first write at each address and a signature check slot at its end, both
kept as pause slots (``slot_t.empty`` and ``slot_t.sigcheck``) because
neither shows at the pins. ``transparent_gap`` gives the empty slots of an
element on a type, and ``transparent_ok`` the program check behind
``PROG_SUMMARY[16]``. When the check fails, the plan makes every enabled
collar invalid. The collar model takes the base word from the read data of
each first read, so the scoreboard expects every later write and compare of
that address from what the memory returned, as the collar does. It feeds
``SIGNATURE`` as the specification gives for each pass, copies it to
``PREDICTION`` at the end of the prediction pass and makes the signature
check. ``group_model.predict_contents`` gives the contents that a run leaves
in a fault-free memory from the contents it found, optionally cut at an
abort cycle.

An ECC run (``run_config.ecc``) has the model write and expect codewords.
Its encoder and syndrome function (``ecc_encode``, ``ecc_syndrome_of``) are
typed from the specification's column table, and the testbench's own encoder
(``dv/tb/cmb_tb_ecc_pkg.sv``) is a second copy of that table, so the two
check each other in ``ecc_model_check``. The plan applies validity rules 5
and 6, and the collar model grades each compared read from its error bits
(``ecc_grade_error``), drives ``fail_uncorrectable``, the ``corrected`` bits
and ``FAIL_MAP`` from it and keeps the ECC register (``ecc_word``). In a
transparent ECC run the slots of the first element with reads carry
``slot_t.grade`` in the test pass, and the collar model grades the base of
those reads by its syndrome (``ecc_grade_word``).

The diagnosis capture has its own model (``capture_model``, one per
sequencer). It is fed every compared read of a logging run in issue order, at
its issue cycle, together with the cycles in which the test's ``DLOG_POP``
writes took effect. From these it keeps the credit count of the stall policy
and grants each address group its issue cycle, so every stall is predicted
rather than measured. It also judges the buffer occupancy at each push cycle
for the drop policy, applies the resume filter, forms each record (with the
bitmap coordinate in bitmap mode) and runs the syndrome table with
``SYN_RANGE``, ``SYN_OUTSIDE``, ``SYN_OVERFLOW`` and both truncation flags.
It keeps the full predicted log apart from the records that the buffer kept,
so a drop-and-resume test can join two runs and compare them with one log.

The pop cycles come from a monitor on the APB pins. The capture details of
the specification put the pop two cycles before ``pready``, and the monitor
records it there and leaves out pops that completed with an error. A log
drained through the TAP (``diag_tap_drain``) has no pop cycle at the ports,
so there the stalls are taken from the pins and the model predicts the
records, their order and the counts.

Redundancy analysis and repair have a model of their own
(``dv/ref/cmb_ref_repair_pkg.sv``). Its analyser takes the failing words of a
collar in issue order, each as a physical row and its failing I/Os, applies
rules 1 to 8 and the final allocation, and gives ``RESULT``, ``ANALYSIS`` and
the pending flag. The failing words come from the pin log, the same way the
collar model gets its reads, so the analyser sees exactly what the memory
returned. The repair model holds the 24 repair registers and follows APPLY,
CLEAR, RESOURCE writes, apply at end and LOAD. It also builds and checks the
1040-bit fuse frame with its header and CRC.

The repair model is the only copy of the repair state. Each group model holds
a handle to it, and the collar STATUS repair field is taken from its
analysers and registers. It also counts the loads of every repair register
(the ``repair_written`` pulses). The capture model notes these counts at the
start of each original logging run and after a reset, and a resume run whose
collar's count has moved since then predicts ``DLOG_STATUS[12]`` set. Every
test that checks a run against the scoreboard (``check_group``) also runs the
analysers over the pin log when the run has ``RUN_CFG[7]`` and is not a
resume run, and applies the pending results when it has ``RUN_CFG[6]`` and
does not log, so the in-field tests use the same check as the others.

Flash reference model
---------------------

``dv/ref/cmb_ref_flash_pkg.sv`` models a flash run from the registers as
software writes them (class ``flash_config``). ``flash_run_model`` copies the
timing and the cells of both banks at the start, runs one engine per bank
under the four timing rules, and gives every command, pulse edge and
``fl_test`` edge with its cycle, the compares, the result, the counters and
the log. The engine keeps its own busy spans from the bank parameters, so
the port timing is predicted without the bank model. It takes the read data
from its copy of the bank's cells, which means a mistake in the cell class
would be shared, and for that reason every fault test also checks the model
against a failure written out by hand.

Model cycle 0 is two cycles before the first ``fl_test`` rise at the pins,
because the start latency of the scheduler is not specified. The abort cycle
comes from the pins when the abort cuts a pulse (the pulse is low from
``a + 2``) and from the completion of the ``SCHED_CTRL`` write when it meets a
busy wait, where any cycle inside the wait gives the same release. A stuck
bank's busy span is handed to the model after the run, in model cycles.

The model follows the run details of the interface specification, including
the step costs of PAUSE and LOOP, the aborted flag of the other bank after a
timeout, and reads dropped at an abort. A timed-out bank counts as finished
one cycle after its timeout, and an abort seen before the done cycle makes
the result ABORTED. A PROGRAM step with blank check reads each word for all
ones before its PROGRAM command, as an ordinary READ under rule 1, and logs a
mismatch as kind 3.

Scoreboard
----------

``dv/ref/cmb_scoreboard.sv`` walks the plan against the pin log of every
instance of the group. Every operation must appear in order with the same
address, write data and mask, at its exact cycle. The first operation seen is
the alignment point, because the scheduler's start latency is not specified.
After that, consecutive slots must sit on consecutive cycles, a pause must
leave exactly its slot count, and a pass gap must be exactly the fill of the
previous pass plus three. Skipped collars must show no operation at all.

The only slack allowed is a datalog credit stall, and only before the first
operation of an address group that holds loggable reads. The scoreboard
counts those cycles. For a logging run a second walk over the same pin log
(``check_capture_stream`` in the diagnosis tests) requires each stall to be
exactly the one that the capture model grants, and the test compares the
model's count with ``DLOG_STALLS``.

On the first mismatch the scoreboard prints one line with the test, seed,
instance, cycle, expected and seen values, and the test fails with it.

Tests
-----

Every test waits for the harness's reset, runs from a random initial state
(the runner passes ``+verilator+rand+reset+2``), ends with ``TEST PASSED`` or
``TEST FAILED`` and is bounded by the harness watchdog. Register accesses use
APB unless the test names the TAP.

.. list-table::
   :header-rows: 1
   :widths: 18 44 18 20

   * - Test
     - What it checks
     - Covers
     - Status
   * - ``ref_model_check``
     - Model scrambling, bit lines and inverted cells against the worked example and the testbench helpers on every instance. Default program summaries, the CRC step of ``SIGNATURE`` (one value is the CRC-32/POSIX check value without its final inversion), ``ID`` and the reset ``PROG_SUMMARY``.
     - model independence
     - passes
   * - ``marchc_c_tap``
     - March C- on one type C collar, every access through the TAP, against the scoreboard. ``IDCODE``.
     - TAP to memory path
     - passes
   * - ``fault_free_marchc``, ``fault_free_diagnosis``
     - One collar of every type (A to G) under each default program, the sequencers of groups 0, 2 and 3 running together. No failure, every register and signature equal to the model, no datalog record and no stall.
     - fault-free memory never fails, finding 10
     - passes; the ``_log`` variant of the diagnosis test also reads the datalog, the capture counts and the syndrome table, and passes
   * - ``faults_marchc``, ``faults_diagnosis``
     - One fault primitive per instance on types B, C, E and G. Detection follows the coverage table, and ``DIAGNOSIS``, ``EXEC_STATUS``, the signatures and (for diagnosis) every datalog record and ``DLOG_STALLS`` equal the model.
     - fault coverage, datalog contents
     - passes; the ``_log`` variant of the diagnosis test also reads the datalog, the capture counts and the syndrome table, and passes
   * - ``fault_free_marchc_tap``
     - ``fault_free_marchc`` with every register access made through the TAP. ``SCHED_STATUS`` is polled every 5,000 cycles instead of every 500 as on APB, because a read through the TAP takes about 500 cycles and would otherwise keep the TAP scanning for the whole run. The run, the registers and the signatures are checked as before, with fewer status reads during the run. Without coverage it took 187 s of processor time. With coverage it took 286 s before the change, and coverage adds about a third to these tests, so the gain is about a tenth.
     - TAP to memory path on every type
     - passes
   * - ``element_timing_a``
     - An element of 3 operations over type A. Prints the span from first issue to last compare register and requires ``k * N + 6``.
     - element timing target
     - passes
   * - ``invalid_sequential``
     - A masked program in group 3, sequential, with one collar of each of F, E and G. Only F is skipped (done and invalid, skipped, no pin activity), and the masked read rule is exercised on E and G.
     - invalid test in a shared group
     - passes
   * - ``invalid_parallel``
     - A column-fast program in a parallel run of group 0 with B and C collars. The C pass is skipped.
     - invalid type in a parallel run
     - passes
   * - ``parallel_group0_faults``
     - Parallel March C- on one collar each of types A, B and C in group 0, with faults in A bank 2 and B row 1000. The A and B collars fail, the C collar passes, and each pass spans exactly ``10 * N`` cycles at the pins.
     - finding 1
     - passes
   * - ``random_programs_1`` to ``random_programs_3``
     - Three random user programs per seed on groups 0 and 3, random collar sets and modes, against the scoreboard and every register.
     - microcode, address and data generation
     - passes
   * - ``reset_rst_mid_run``, ``reset_por_mid_run``
     - A reset in mid-run. Memories return to their functional port in reset, a TAP access during ``rst_n`` fails, an APB read set up in the first cycle after the block leaves reset (two clk edges after the pin) is served, every status is cleared and a new run passes.
     - finding 2, reset rules
     - passes
   * - ``reset_trst_mid_run``
     - ``trst_n`` in mid-run changes nothing in the ``clk`` domain. The run still matches the scoreboard and the TAP reads ``IDCODE`` at once.
     - finding 2
     - passes
   * - ``apb_reset_window``
     - APB transfers during ``rst_n`` complete with an error and no effect, and transfers set up more than two cycles after the release are served.
     - finding 16
     - passes
   * - ``tap_reset_in_shift``
     - A five-TCK reset after 1, 30 and 48 shifted bits, and ``trst_n`` in mid-shift, issue nothing.
     - reset while the TAP is shifting
     - passes
   * - ``tap_back_to_back``
     - Two REG_ACCESS scans on the shortest path. The second captures busy and has no effect, and the next access completes.
     - finding 2
     - passes
   * - ``status_failing_run``
     - STATUS polled through the TAP at the end of eight failing runs at different clk offsets and TCK phases. Done never shows without fail.
     - finding 8
     - passes
   * - ``ring_mid_run``
     - ``EXEC_STATUS`` of two collars read in turn during a repeat-4 element. Each value names an operation the collar received during the read, and a nonzero repeat index is seen.
     - findings 13 and 17
     - passes
   * - ``pause_repeat16``
     - A pure-pause element of 16 repeats. The gap at the pins is exactly ``16 * P + 1`` cycles.
     - finding 18
     - passes
   * - ``transparent_model_check``
     - The model's empty slots for (r0,w1) on every type, the slot counts of transparent March C- on type A (81,920 and 475,137), the gap between its two passes and the program check examples of the specification. An ideal design played from the plan into the memory models passes the scoreboard with ``SIGNATURE`` equal to ``PREDICTION`` and the contents as found, and a stuck cell fails its signature check. ``ID`` and the reset ``PROG_SUMMARY`` of every sequencer.
     - transparent model against the specification
     - passes
   * - ``transparent_marchc_parallel``, ``transparent_marchc_sequential``
     - Transparent March C- from random contents on all four groups at once, on every memory type, in parallel runs (two type A collars) and in sequential runs of one or two collars per type. Every collar passes, the stream at the pins equals the model's cycle by cycle, ``STATUS``, ``SIGNATURE``, ``PREDICTION`` and every other register equal the model's, and every word of every memory of the four groups is as found.
     - transparent runs leave the contents, stream and signatures
     - passes
   * - ``transparent_timing_a``
     - ⇑(r0,w1) ⇑(r1,w0) as a transparent user program on one type A collar. The span of element 0 in the test pass, measured as in ``element_timing_a``, is exactly ``7 * 16,384 + 6`` cycles, and the test prints 114,694.
     - transparent element timing
     - passes
   * - ``transparent_programs``
     - Transparent runs of ⇑(r0,w1) ⇑(r0,w0), of ⇑(r0,w1) with two repeats followed by ⇑(r1,w0), of a masked operation, of a diagnosis element, of a program whose first element is a write, and of the diagnosis sequence. Each is refused for every enabled collar (``INVALID_MAP``, ``STATUS`` done and invalid, ``SEQ_STATUS.invalid``, ``PROG_SUMMARY[16]`` at 0) with no pin activity and the contents untouched. Then a valid program with repeats, a pure pause, pause selects, both directions, element polarity, complement and stride modes and reads without compare passes on one collar of each group with the contents unchanged and the stream equal to the model's.
     - program check and user transparent programs
     - passes
   * - ``transparent_abort``
     - Transparent March C- on two type G collars of group 3, sequential, aborted in the first collar's test pass. ``SEQ_STATUS`` shows done and aborted with ``DONE_MAP`` at 0. The first collar reads ``altered`` alone and its contents equal the model's up to the last write at the pins, partly complemented. The second collar reads 0, took no operation and is unchanged. A STATUS clear ends ``altered``.
     - abort and ``altered``
     - passes
   * - ``transparent_faults_1`` to ``transparent_faults_3``
     - Transparent March C- from random contents with one fault primitive per memory, three primitives a test on types A, B, C and F (``dv/tests/cases/transparent_faults_*.flt``), and one spare-cell primitive a test on types A and B under a soft repair of both spare rows and columns. A retention victim starts at the opposite of its value, so the test pass arms it. The stream, ``STATUS`` (``signature_fail`` included), ``FAIL_MAP``, ``SIGNATURE`` and ``PREDICTION`` equal the model's, both signatures also equal the CRC of the reads at the pins, stuck-at (spare cells included) and transition faults are detected, and every word is as found outside the fault's cells.
     - every primitive under a transparent run
     - passes
   * - ``transparent_signature_only``
     - A read destructive cell that the prediction pass flips, and a retention fault on the last word of ⇑(r0,w1) that flips during the pause before ⇓(r1,r1,w0) reads it first, on two type C collars. Both read ``STATUS`` 'h0085 (done, fail, ``signature_fail``) with no failing compare.
     - corruption before a first read, seen by the signature alone
     - passes
   * - ``transparent_aborts``
     - Three aborts through ``SCHED_CTRL`` of transparent March C- on type B collar 4: in the middle of the prediction pass's second element, in the middle of the test pass's second element, and after ten writes. ``SCHED_STATUS``, ``SEQ_STATUS`` (done, aborted), ``DONE_MAP`` at 0 and ``STATUS`` (``altered`` only after a write) as the specification gives, ``SIGNATURE`` and ``PREDICTION`` from the reads at the pins, contents untouched or equal to the model's up to the last write. A STATUS clear and the next run's start each end ``altered``.
     - abort in either pass
     - passes
   * - ``transparent_resets``
     - ``rst_n`` in the test pass, ``por_n`` in the prediction pass and ``trst_n`` in the test pass, on type C collar 8. After ``rst_n`` or ``por_n`` the run never reports done, every register of the collar and sequencer is at reset and the contents are untouched or partly complemented as the model predicts. An APB read set up in the first cycle after ``rst_n`` is served. The run across ``trst_n`` passes, and a run after each reset leaves the contents as found.
     - resets in mid-run
     - passes
   * - ``transparent_field_flow``
     - Random data written through ``func_*`` to group 0 collars 4 and 8, then a transparent run of them through the scheduler beside an ordinary March C- of group 3 collar 8 and a flash read, with demands of 3, 2 and 2 against a budget of 5, so the flash controller waits for group 3. The scheduler run is checked as in the scheduler tests, both groups against the model, and every functional read returns the data written before.
     - in-field flow over APB
     - passes
   * - ``ecc_model_check``
     - The code's properties (distinct odd columns, rows of 26 ones, enc(all ones) = 0), the model's encoder against the testbench's, and ideal ECC runs played into the memory models with the fault files of the ECC tests and with latent errors.
     - ECC model against the specification
     - passes
   * - ``ecc_marchc_backgrounds_1``, ``ecc_marchc_backgrounds_2``
     - ECC March C- on one type A, one type B and one type D collar at once (groups 0, 1 and 2), three backgrounds a test. Every collar passes, the stream equals the model's, every write at the pins is a codeword by the testbench's encoder, ``SEQ_STATUS.corrected`` is 0 and every ECC register reads 0.
     - review case 36 (raw and ECC mixed)
     - passes
   * - ``ecc_single_bit``, ``ecc_multi_bit``, ``ecc_type_a_slices``
     - Stuck cells from ``dv/tests/cases/ecc_*.flt``: one data bit on type B and one check bit on type D (corrected, counted, first syndrome, slice, class and address equal to the model's, and a ring write clears the register), two bits in one slice and three whose syndrome 8'h1F is a column (failing), and one bit in each slice of a type A word (corrected).
     - classes, fail lines, ECC register
     - passes
   * - ``ecc_group0_parallel``, ``ecc_group0_sequential``, ``ecc_masked_invalid``
     - Group 0 in an ECC run: type C collars invalid with no pin activity, A and B tested, in both pass orders. A user program with a masked write is invalid for every collar.
     - validity rules 5 and 6
     - passes
   * - ``ecc_element_timing_a``
     - ``element_timing_a`` in an ECC run. The span is 3 x 16,384 + 6 = 49,158 cycles.
     - review case 38 (no added stage)
     - passes
   * - ``ecc_transparent_latent``, ``ecc_field_latent_a``, ``ecc_field_latent_b``
     - Transparent ECC March C- (or a one-element transparent program on type A) on codeword contents from the testbench's encoder, fault-free and with latent errors of one, two and three bits, in either slice of type A. Each latent error is counted once with ``latent`` set, its syndrome, slice and address, the run passes, and every word is left bit for bit as found.
     - review case 35 (transparent ECC grading)
     - passes
   * - ``ecc_field_stall_log``
     - A stuck I/O on type B under the stall policy in an ECC diagnosis element with a checkerboard: 2,048 corrected reads, each a record equal to the model's, none dropped, 155,195 stall cycles, and the run passes with ``corrected`` set.
     - review case 37 (credits of corrected reads)
     - passes
   * - ``ecc_field_repair_b``
     - An ECC March C- with the analyser on a type B memory with a stuck check-bit I/O and a faulty bit in row 300. The pending result equals the model's, and after APPLY the ECC rerun passes with its ECC register at 0.
     - repair from an ECC run
     - passes
   * - ``ecc_field_ring_register``
     - Ring register 7 read during and after a run, cleared by a write, refused in test, counted from zero by the next ECC run and left alone by an ordinary one, and 0 on a type C collar.
     - ECC register access
     - passes
   * - ``diag_last_address``
     - A stuck-at-1 cell on the last address of two diagnosis elements, on type A (group 0) and type F (group 3). The second record comes from the last slot of the pass.
     - record timing at the end of an element and a pass
     - passes
   * - ``diag_stall_mid_element``
     - Both reads of ``r1 w1 r0`` fail at every address of a type C memory, so the buffer fills. The test pops one record (still stalled), then a few at a time. Every stall and the pin stream follow the credit model with the test's pops, and ``DLOG_STALLS`` equals the model's count.
     - stall policy, credits
     - passes (99,526 stall cycles over 1,024 records, all predicted)
   * - ``diag_stall_pass_boundary``
     - The last 18 words of one type C collar fail once each in a single write-and-read diagnosis element, so the buffer is full when the next collar's pass starts and its first group waits for the test's pops. The stall before the first group of the second pass must be nonzero and equal the model's.
     - credits kept across a pass boundary
     - passes (813 stall cycles, 400 of them before the first group of the second pass)
   * - ``diag_drop_resume``
     - The diagnosis sequence under the drop policy over four stuck-at-1 cells (28 records). The buffer fills, ten records are dropped, pops in mid-pass log nothing more, and a resume run from the last record held logs the rest. Both runs together give the full predicted log once each, and both give the same syndromes.
     - drop policy, resume suppression
     - passes (18 records from the original run, 10 from the resume run)
   * - ``diag_bitmap``
     - Bitmap mode with one stuck-at-1 cell in a collar of every type (groups 0, 2 and 3). Each record carries the physical coordinate of the scrambling table and the syndrome keys keep the logical address.
     - bitmap coordinate
     - passes
   * - ``diag_no_stall``
     - A fault-free logging run with an 8-read diagnosis element on the deepest type of every group (A, A, D and F). ``DLOG_STALLS`` reads 0.
     - no stall without failures
     - passes
   * - ``diag_reset_rst``, ``diag_reset_por``
     - The reset alone while the buffer is full, then a head read (returns 0) or a pop (error) set up in the first cycle after the reset ends. Every datalog and syndrome register and ``RESUME_CFG``, ``RESUME_CYCLE`` and ``SYN_RANGE`` are back at their reset values, and a new run logs only its own record.
     - reset rules of the log
     - passes
   * - ``diag_register_rules``
     - In groups 0, 2 and 3, a pop of an empty buffer, writes to every read-only datalog register and to syndrome entries 0 and 7, and reads and writes of unlisted offsets complete with an error. The writable fields read back, and the locked ones refuse writes while the scheduler runs.
     - register rules of the windows
     - passes
   * - ``diag_resume_after_repair``
     - Resume runs on a type B collar report ``DLOG_STATUS[12]`` clear with the repair register untouched, set after a ``RESOURCE`` write through the ring (also on a second resume), and clear again after a new original run and after ``rst_n``. A March C- run between two resumes reads ``DLOG_STATUS[12]`` clear, and the resume after it still reports the write.
     - repair-change tracking
     - passes
   * - ``diag_resume_without_log``
     - March C- with ``RUN_CFG[5]`` and ``RUN_CFG[7]`` set, resume collar 4 and ``COLLAR_EN`` on collars 4, 5 and 8 (types B and C), each with a stuck cell. All three collars run and fail against the scoreboard, the analysers of collars 4 and 5 are fed (``RESULT``, ``ANALYSIS``, ``REPAIR_PENDING`` and the STATUS repair field equal the model), and ``DLOG_STATUS`` reads 0x100. Resume runs before and after it report the ``RESOURCE`` write made before the first one.
     - ``RUN_CFG[5]`` without a diagnosis element, ``DLOG_STATUS[12]`` after a run that does not log
     - passes
   * - ``diag_tap_drain``
     - The diagnosis sequence on collars 8 and 9 of group 0 (type C) with three stuck-at cells on neighbouring rows of collar 8 and one in collar 9, under the stall policy, with every register access of the test through the TAP and no APB transfer. The TAP drains the buffer during the run, far slower than the cells fail, so the run stalls on the credits that its pops return. Every record drained, their order and count, ``DLOG_PUSHED``, ``DLOG_DROPPED``, ``DLOG_STATUS``, the syndrome table and the pin stream equal the model. A TAP pop has no cycle at the ports, so the stalls are taken from the pins, and ``DLOG_STALLS`` must equal the stall cycles seen there.
     - datalog read and popped through the TAP, credits returned by TAP pops
     - passes, 28 records read through the TAP and 161,791 stall cycles at the pins, all in ``DLOG_STALLS``
   * - ``syndrome_range``
     - A bit line of a type B memory broken from row 992 fails 32 words through two diagnosis reads and one normal read each. Runs over halved ``SYN_RANGE`` pieces, under the drop policy, give every failing word its syndrome 3'b111 exactly once. Every run's table, ``SYN_OVERFLOW`` and ``SYN_OUTSIDE`` equal the model.
     - syndrome table, range and overflow
     - passes (17 runs)
   * - ``syndrome_truncation``
     - A program of 66 compared reads on a type C memory with a stuck-at-1 cell. ``SYN_STATUS[9]`` is set in both runs, and ``SYN_STATUS[10]`` only in the run whose reads 64 and 65 fail.
     - truncation flags
     - passes
   * - ``repair_ref_model``
     - The repair model alone: the worked example of the final allocation with I/O 5 and I/O 6 on row 300, the CRRC order, a failure in an applied spare row and in crossing spares, and the fuse frame's header and CRC.
     - reference model
     - passes
   * - ``repair_maps_b``, ``repair_maps_d``, ``repair_maps_a``
     - Sixteen fault maps on types B, D and A (``repair_maps_*.flt``), one March C- run with analysis per group in parallel. Each map is checked to reach its rule in the model (rules 3 to 7, the list filling up, and final allocations RRCC, RCC and CRRC). ``RESULT``, ``ANALYSIS``, ``REPAIR_PENDING``, ``REPAIR_UNREP``, the repair registers, ``mem_repair`` and the STATUS repair field equal the model before and after APPLY, and the rerun passes on every repaired collar.
     - analyser rules, finding 11
     - pass
   * - ``repair_unrepairable``
     - A fault list that fills (cause 2), five isolated points (cause 3), three must-repair rows and three columns over budget (cause 1). APPLY leaves all four repair registers at 0.
     - unrepairable causes
     - passes
   * - ``repair_defective_spare``
     - Row 100 takes spare row 0, whose stuck cell at I/O 7 fails the rerun, and spare column 0 goes to I/O 7. With both columns in use the memory is unrepairable, a stuck cell of an applied spare column takes a row, and a stuck cell where two applied spares cross is unrepairable. The third run passes where a spare was given.
     - finding 23
     - passes
   * - ``repair_warm_reset``
     - Functional writes and reads of a repaired row across a ``rst_n`` pulse, with ``mem_repair`` held. The analyser views clear, the repair registers, REPAIR_MASK and REPAIR_TIMEOUT stay, the repair window answers in the first cycle after the reset, and ``por_n`` clears the repair and shows the stuck cell again.
     - finding 3
     - passes
   * - ``repair_autoload_fused``
     - A power-on with the strap at 1 and a fused image. A start in the first cycle after ``por_n``, an APPLY and a RESOURCE write are refused during the autoload, ``mem_repair`` changes in cycle s + 1042, and a run on the fused memory passes.
     - finding 4
     - passes
   * - ``repair_fuse_transfer``
     - STORE and LOAD round trip (with refusals while the STORE programs), unused bits dropped, a blank fuse, a bad CRC and a bad register bit, both fuse timeouts, the LOAD that waits for ``fuse_ack`` to fall, and ``por_n`` in mid-STORE and mid-LOAD.
     - fuse chain
     - passes
   * - ``repair_resets``
     - ``rst_n``, ``trst_n`` and ``por_n`` each alone in mid-analysis and in mid-LOAD, with an access to the repair window in the first cycle after each reset.
     - reset rules
     - passes
   * - ``repair_apply_at_end``
     - RUN_CFG[6] loads the pending results at the end of a March C- run, and the rerun passes. In a diagnosis run under the drop policy it has no effect and the result stays pending.
     - apply at end
     - passes
   * - ``flash_top_model_check``
     - The flash model alone reproduces the three timing examples of the specification (program verify, erase verify and blank check), the abort example (release at 158, and at 107 for a pulse that rises at ``a + 1``) and the hand-written failure of every fault case and of the blank-check disturb runs. The source-line program disturb is also checked on the cells alone: no effect from an aggressor that programs nothing or another bit, from the next source line or from the sector beside it, none on a victim that has been programmed, and a full effect from both word lines of the pair.
     - model independence
     - passes
   * - ``flash_top_pulse_widths``
     - Three runs on both banks with program pulses of 1, 2 and 37 cycles, erase pulses of 1, 2 and 1,000 and pauses of 1, 2 and 1,000. Every width and pause is measured at the pins and printed on a ``RESULT flash pulse`` line.
     - pulse and pause counts
     - passes
   * - ``flash_top_pause_max``
     - The same program with a pause of 2^24 - 1 cycles (about 37 ms at 450 MHz). The whole chip is simulated through the pause, which took 3,201 s of wall time at about 5,200 cycles a second, so the test is in ``dv/tests_long.txt`` (``make test-long``, outside CI) with a timeout of two hours.
     - longest pause
     - passes, with 16,777,215 pause cycles at the pins (commit 7fcb678)
   * - ``flash_top_example_program``, ``flash_top_example_erase``
     - The program-verify and erase-verify examples of the specification, cycle by cycle at the pins, with the bank parameters of the examples.
     - timing rules
     - passes
   * - ``flash_top_endurance``
     - ERASE with verify, PROGRAM all zeros with verify and LOOP 3 on both banks with different busy timing. Endurance 4, 32 program and 4 erase pulses a bank.
     - loops, endurance counter
     - passes
   * - ``flash_top_faults``
     - Each fault of the bank model under the program that targets it, alternating banks, and five stuck bits over both banks for the log overflow, two of them compared in the same cycle. The source-line program disturb is caught here by a checkerboard PROGRAM and READ.
     - fault coverage, log order
     - passes
   * - ``flash_top_abort``
     - An abort 500 cycles into a 4,000-cycle erase pulse, and one inside a 3,000-cycle busy wait after the pulse. Release cycle, ABORTED, flags and an erase with no effect.
     - abort rules
     - passes
   * - ``flash_top_timeout``
     - Bank 0 held busy through a timeout of 100, alone and beside bank 1 in a pause. TIMEOUT at cycle 102, ``bist_fail``, ``fl_test`` held until busy falls, and bank 1 aborted at 102.
     - timeout rules
     - passes
   * - ``flash_top_abort_at_timeout``
     - A bank stays busy for 30 cycles past a timeout of 40 after its erase pulse, so it times out in step 0, and an APB abort reaches the flash controller in the timeout cycle k0 + T or one cycle either side. The abort cycle is computed from the timing rules and the launch timing, not measured. Each bank is held in turn, in a parallel run beside the other bank, which is reading, and in a series run, which makes twelve runs. Each is checked against the flash model at the pins and in every flash register, and against the scheduler model for ``SCHED_STATUS`` and the cycles of the ``bist_done`` rise and ``bist_busy`` fall. The held bank sets its aborted flag for the early abort and the one in its timeout cycle. The late abort leaves a bank alone at TIMEOUT, because the abort arrives in the done cycle, but gives ABORTED in the parallel run, where the other bank is released one cycle later. The TAP is not used, because the specification leaves its latency to the register port open, so a scan cannot be aimed at one ``clk`` cycle.
     - aborted flag of a bank that times out in the abort cycle
     - passes (twelve runs, 5.5 s)
   * - ``flash_top_abort_at_handoff``
     - The same program in a series run with neither bank held, aborted through APB one cycle before, in and one cycle after the cycle R0 in which bank 0 is released and bank 1 would start (R0 = 132). The abort one cycle early no longer reaches bank 0, which keeps its release and a clear aborted flag, and bank 1 must never start because the abort came first. From R0 on, bank 1 is in the first busy wait of its segment, sets its aborted flag and is released at R0 + 3. The checks are those of ``flash_top_abort_at_timeout``.
     - series hand-over under an abort
     - passes
   * - ``flash_top_held_handoff``
     - The series hand-over with bank 1 still held busy from an earlier run's timeout. An abort one cycle before R0 sends bank 1 back to its hold with no command, no flag and a clear ``FL_BANK_STATUS``. In a second run bank 1's hold lets go while bank 0 is still running, and bank 1 then starts at the hand-over and ends before done.
     - held bank at the series hand-over
     - passes
   * - ``flash_top_scheduler``
     - Flash weights 3 and 4 (instances 64 and 65) against budgets of 6, 7 and 8, parallel and series banks, beside sequencer 0 in parallel and series scheduling, and two CONFIG_ERROR runs.
     - demand and budget, CONFIG_ERROR
     - passes
   * - ``flash_top_reset_rst``, ``flash_top_reset_por``
     - ``rst_n`` or ``por_n`` alone in a 5,000-cycle program pulse. The pulse is cut with no protocol error and no effect, the flash window answers in the first cycle after the reset, and a new run passes.
     - reset rules
     - passes
   * - ``flash_top_registers``
     - Reset values, field widths, unlisted and misaligned offsets, read-only registers and locked writes while a run is in progress.
     - register rules
     - passes
   * - ``flash_top_example_blank``
     - The blank-check example of the specification, cycle by cycle at the pins, with FAIL at cycle 59, one program pulse a word and log entry 0 as the specification lists it (cycle 34, kind 3, address 0x0041, failing bit 5). The same bank with a READ all ones step before a plain PROGRAM passes.
     - blank-check timing and log
     - passes
   * - ``flash_top_blank_disturb``
     - A source-line program disturb on word 0x0013 of each bank (bit 1 and bit 40). ERASE and then PROGRAM all zeros with verify and blank check, which is (r1, w0, r0), finds both in the same cycle, bank 0 first, as blank-check failures of step 1. The same program with a READ all ones sweep before a plain PROGRAM passes with nothing logged. The down direction on bank 0 finds the same word.
     - blank check against a disturb that a later program hides
     - passes (three runs)
   * - ``flash_top_blank_config_error``
     - Blank check on ERASE, READ, PAUSE, LOOP and the first END, on step 15 of a program with no END, and on a READ with no bank enabled each give CONFIG_ERROR with done at cycle 1 and no port activity. Blank check on a step after the first END and on a down PROGRAM without verify run and pass.
     - blank-check CONFIG_ERROR
     - passes (nine runs)
   * - ``field_flow``
     - The power-on flow of a safety processor, over APB only. ``por_n`` with the autoload strap at 1 loads a fused image that repairs five stuck cells (spare rows on types A, B and D and a spare column on type B). A start in the first cycle after ``por_n`` is refused during the autoload. March C- of all 64 SRAMs with analysis and apply at end passes, a read of both flash banks passes, and a rerun with analysis passes with the repair registers unchanged. The rerun takes ``w0``, ``r0 w1``, ``r1`` (4N) instead of March C- (10N). It still reads every cell as 0 and as 1, so a stuck cell whose repair did not hold fails it, but it no longer repeats the coupling and address-order reads of the first run.
     - in-field flow, autoload
     - passes
   * - ``field_flow_new_fault``
     - The same flow with a new stuck cell in instance 4, whose spare row 1 is still free. The analysis run fails on that instance only, APPLY gives spare row 1 to row 700, STORE writes a frame that is checked bit by bit against the transfer format (header, fields, CRC), and after another ``por_n`` the autoload brings it back and a rerun of all 64 SRAMs passes. The rerun takes ``w0``, ``r0 w1``, ``r1`` (4N) instead of March C- (10N), which still fails on any of the six stuck cells whose repair was not loaded.
     - repair kept across power-on
     - passes
   * - ``field_reset_rst``, ``field_reset_por``
     - ``rst_n`` or ``por_n`` alone while all four sequencers (two of them analysing) and the flash controller run. In reset the memory and flash pins follow the functional side, ``mem_test``, ``fl_test`` and the summary outputs are 0 and APB answers with an error. ``mem_repair`` holds under ``rst_n`` and is 0 under ``por_n``. An APB read set up in the first cycle after the reset and a TAP register read started then are both served. The scheduler, sequencer, collar and flash registers that the run had changed read their reset values, the repair window keeps or loses its state as the reset requires, and new sequencer and flash runs pass.
     - reset rules
     - passes
   * - ``field_reset_trst``
     - ``trst_n`` alone in the same five-controller run. A DR scan from the first rising TCK edge after the pin rises reads IDCODE, an APB read and a TAP register read right after it are served, and the run completes against the scoreboard, the analysis model and the flash model with nothing in the ``clk`` domain changed.
     - reset rules
     - passes, with the scan's first TMS sample on the first rising TCK edge after the pin rises
   * - ``sched_admit_all``
     - All five controllers with full March C- (groups 0 and 1 on the type C collars, group 2 on type E, group 3 on types E and G) and both flash banks, random weights of 1 to 40 and the full budget, in parallel and in series. Every launch against the scheduler model, the demands, ``SCHED_STATUS``, ``bist_done``, ``bist_fail``, ``irq`` and the summed weight at the pins.
     - demand rules, series order
     - passes, largest summed weight 578 in parallel (772 counting every memory with ``mem_test`` high) and 215 in series
   * - ``sched_waves``
     - Demands of 6, 5, 4, 7 and 3 against a budget of 12, so the parallel scheduler launches in three waves and controller 4 passes controller 3, which does not fit. A second run checks the sequential, per-type and series-flash demand rules in waves. Budget, weight, start, start-with-abort and sequencer configuration writes are refused while busy.
     - launch order, locking
     - passes, 12 of 12 and 9 of 9 (13 counting ``mem_test``)
   * - ``sched_reject``
     - One controller over the whole budget, in parallel and series, and two at once (group 0 and the flash) in series. The rejected ones show no pin activity and only ``ctrl_error``, the others run and ``bist_fail`` is set.
     - rejection
     - passes, largest summed weight 42 of 50
   * - ``sched_weight_edges``
     - All weights 0 under a budget of 0, weights of 255 beside 0 under a budget of 0, all weights 255 under the full budget and under 4,080, which gives waves.
     - weight and budget limits
     - passes, 0 of 0, 7,140 and 4,080 of 4,080
   * - ``sched_abort``
     - An abort with all five controllers running, an abort with the flash still pending (rejected, no pin activity) after group 2 has passed and group 3 taken its place, and a clean run after them. The abort write carries other bits, which are ignored. Each aborted sequencer's last operation is the one it issued in A + 1, the flash controller is released in A + 3, and the run ends in D + 2 of the last controller.
     - abort
     - passes, largest summed weight 9. With the flash controller pending, group 3 starts in D + 3 of group 2 (W + 4114)
   * - ``sched_outcomes``
     - ``bist_done``, ``bist_fail`` and ``irq`` over nine runs: all pass with ``irq`` enabled and disabled, a flash timeout, one failing group and one rejected group each alone, and four rotations in which every sequencer takes pass, fail and rejection and the flash controller also timeout. Together with ``sched_abort`` every outcome of every controller is seen, and each cause raises ``fail`` on its own.
     - summary outputs
     - passes
   * - ``sched_same_register``
     - An APB transfer placed on the cycle in which a TAP access reaches the arbiter, and one and two cycles either side, on one register of every window (``BUDGET``, ``PAUSE0`` of each sequencer, ``FL_USER_LOW``, ``REPAIR_MASK``) and an unmapped address. Two writes leave the later one, with the TAP first on a tie, and an APB read returns the value before or after the TAP write accordingly. The same points are run on ``IRQ_ENABLE``, where irq shows when the TAP write was performed.
     - register arbiter
     - passes, TAP access performed 509 cycles after its scan starts and APB 4 after posting. On a tie the APB transfer takes 9 cycles instead of 6, behind the TAP access, and on ``IRQ_ENABLE`` irq shows the TAP write at 509 on a tie and at 511 behind an APB transfer one cycle earlier
   * - ``sched_reset_rst``, ``sched_reset_por``, ``sched_reset_trst``
     - ``rst_n`` or ``por_n`` alone for 40 cycles with all five controllers running. In reset the summary outputs, ``mem_test`` and ``fl_test`` are 0, ``SCHED_STATUS`` is read in the first cycle after the reset, the global registers are back at their reset values and a new run passes. ``trst_n`` in mid-run leaves the run and its result alone.
     - reset rules
     - passes
   * - ``sched_abort_at_start``
     - An abort set up on APB right behind the start of all five controllers in parallel mode, from back to back (the register port takes it in W + 6) to 16 cycles later. Every start, stop and rejection, ``SCHED_STATUS`` and the end of the run follow the scheduler model, the started set only grows with the delay, and all five have started from two cycles on.
     - abort in the first cycles after a start
     - passes. Back to back, controllers 0 to 2 start and are stopped and 3 and 4 are rejected, one cycle later 0 to 3 start, and from two cycles on all five. ``bist_done`` rises from W + 17 (back to back) to W + 35 (16 cycles later). An abort on the register port in W + 2, before the first decision, cannot come through APB and is covered by the unit test ``sched_abort_early``
   * - ``sched_abort_behind_start``
     - The specification's table of an APB abort behind a start, back to back and 1 to 4 cycles later, in parallel mode with every controller fitting and in series mode. In parallel, back to back stops controllers 0 to 2 and rejects 3 and 4, one cycle later stops 0 to 3 and rejects 4, and from two cycles on stops all five. In series every abort stops controller 0 and rejects the rest. ``SCHED_STATUS`` shows ``ctrl_done`` for the stopped ones, ``ctrl_error`` for all five and ``ctrl_fail`` for the flash controller only, and each stopped sequencer reads done and aborted in ``SEQ_STATUS`` with ``DONE_MAP`` 0. The model checks the pins and the end of each run to the cycle.
     - abort right behind a start
     - passes, every row of the table as specified, ``bist_done`` in W + 17, W + 20 and W + 21 to W + 23 in parallel mode and W + 17 to W + 21 in series mode
   * - ``sched_repair_busy``
     - Starts written while a STORE and then a LOAD keep the repair controller busy (``fuse_ack`` 300 cycles after ``fuse_req``). Each completes with an error, ``SCHED_STATUS`` keeps the last run's result, ``DEMAND0`` to ``DEMAND4`` and ``IRQ_STATUS`` do not change, ``bist_busy`` stays low and no pin moves. A start after the transfers runs against the model.
     - start refused while the repair controller is busy
     - passes
   * - ``sched_diagnosis_demand``
     - The diagnosis program on three type C collars of group 0 (weights 5, 7 and 6) with ``RUN_CFG.sequential`` at 0 demands 7, not 18, and a user program with one diagnosis element on two type G collars of group 3 (weights 4 and 3) demands 4, not 7. Under a budget of 11 group 3 starts when group 1 (demand 3) ends, and under a budget of 6 group 0 is rejected.
     - demand of a logging run
     - passes, ``DEMAND0`` 7 and ``DEMAND3`` 4, group 3 started in D + 3 of group 1 (W + 1040)
   * - ``sched_abort_after_fail``
     - An abort in a pure pause after a read element that failed on every word (groups 0 and 2, beside a passing group 1 and the flash controller), and an abort in the middle of a failing read element repeated 16 times (groups 0 and 3). A failing group ends with ``ctrl_done``, ``ctrl_fail`` and ``ctrl_error``, a passing one without ``ctrl_fail``, and the flash controller with ``ctrl_fail``. ``SEQ_STATUS`` shows done, fail and aborted, ``FAIL_MAP`` holds the failing collars and ``DONE_MAP`` stays 0 because no pass completed.
     - abort after a failing read
     - passes
   * - ``sched_abort_at_seq_end``
     - Group 0 collar 8 runs (w0), (r0) without analysis, so nothing holds its ``ctrl_done``, and the abort write reaches the register port one cycle, two cycles and three cycles before the cycle D of that ``ctrl_done``. The sequencer then sees ``ctrl_abort`` in D - 1, in D itself, and (with D = A) not at all. The scheduler model counts a controller with D after A as aborted, so the first two runs must end in A + 1 + 5 + I + O + 2 with ``ctrl_error`` and ``fail``, and the last one in D + 2 as a passing run.
     - abort that meets a sequencer's own end
     - fails on the abort seen in D: the sequencer ends in D without ``ctrl_error`` and the run reads as passing (``SCHED_STATUS`` 0x102) in D + 2
   * - ``sched_por_autoload``
     - ``por_n`` alone for 40 cycles with the autoload strap at 1 and a valid fused image, while all five controllers run. In reset the summary outputs, ``mem_test``, ``fl_test``, ``fuse_req`` and ``mem_repair`` are 0. ``fuse_req`` rises with ``fuse_write`` at 0 in the second cycle after the reset ends inside the block, which is three cycles after the cycle in which the pin rose. A start set up in the first cycle after the reset is refused, ``REPAIR_STATUS`` reads 0x101 during the load and 0x102 after it, the repair registers and ``mem_repair`` hold the image, the global registers read their reset values and a new run passes.
     - autoload after ``por_n`` in mid-run
     - passes, ``fuse_req`` in cycle c + 3 for the pin rising in cycle c
   * - ``sched_held_bank``
     - Flash bank 0 (weight 10) alone runs PROGRAM all zeros over words 0 and 1 with ``FL_PROG_PULSE`` 3 and ``FL_BUSY_TIMEOUT`` 20, and its busy stays high for 3,000 cycles from the pulse, so the run ends with TIMEOUT in k0 + T + 1 (against the flash model) while the bank stays in test. ``BUDGET`` = 12 is then accepted, and group 3 (collars 8 to 15, type G, one element (w0), demand 8) started alone in parallel mode must wait for the release R, three cycles after the bank sees busy low, and start in R + 3. Launches, the end of each run, ``SCHED_STATUS`` and ``DEMAND3`` follow the scheduler model, and the summed weight at the pins never exceeds the budget.
     - held flash bank against the budget
     - passes, largest summed weight 10 of 12, group 3 started in R + 3 (W + 2641)
   * - ``sched_held_demand``
     - Bank 0 held as above. ``BUDGET`` writes of 9 (refused), 10 and 12 and ``WEIGHT16`` writes that change byte 0 (refused), byte 1 and nothing, each read back. Then bank 1 and group 3 under a budget of 12, once with the flash banks in parallel and bank 0 released after the flash run, and once in series with bank 0 released during a flash pause of 3,000 cycles. ``DEMAND4`` is 11 both times, the flash controller starts at once, and group 3 starts in R + 3 or D + 3 of the flash run, whichever is later, against the scheduler model.
     - refused writes, flash demand beside a held bank
     - passes, largest summed weight 11 of 12, group 3 started in R + 3 (W + 1509) and in D + 3 of the flash run (W + 3112)
   * - ``tap_trst_first_tck``
     - Four rounds of ``trst_n`` at a random point, each followed by an IDCODE read and, after a second pulse, a ``REG_ACCESS`` read of ``ID``. The driver releases ``trst_n`` while TCK is high, so the first TMS sample of each scan is the first rising TCK after the release, and the test checks that it is.
     - TAP reset release
     - passes
   * - ``tap_repair_write_rst``
     - TAP writes to the repair window with ``rst_n`` asserted one or two cycles after the window's request cycle: ``REPAIR_TIMEOUT`` at both delays, a STORE and an APPLY. The TAP must report an error exactly when the write had no effect, which is read back from the register or from the last accepted command in ``REPAIR_STATUS``.
     - warm reset behind a landed access
     - passes
   * - ``release_abort_in_walk``
     - March C- with analysis and apply at end on collars 4 and 5 of group 0, with an abort that reaches the sequencer after its last ``pass_end`` while collar 5's analyser still walks a list that no order covers. ``ctrl_done`` must come in A + 8 (A + 5 + I + O), with ``SEQ_STATUS.aborted`` and ``ctrl_error`` set, and the aborted run must leave repair register 4 at 0 and its result pending.
     - abort during the allocation walk
     - passes, ``ctrl_done`` 8 cycles after ``ctrl_abort``
   * - ``release_abort_at_pass_end``
     - The same abort on a fault-free collar, placed at the sequencer in its last ``pass_end`` cycle. The run must end aborted, with fail and ``ctrl_error`` in ``SCHED_STATUS``.
     - abort in the last ``pass_end`` cycle
     - passes
   * - ``release_ring_write_into_run``
     - A RESOURCE write to collar 4 accepted while the sequencer is idle, with a run started behind it, so the ring update reaches the collar in test. The write must either land or set ``RING_CTRL.error``.
     - ring write that meets a run
     - passes, update in the run and ``RING_CTRL.error`` set
   * - ``release_resume_ring_write``
     - A RESOURCE write to the collar of a resume run that ``COLLAR_EN`` leaves out, made in mid-run. It must be refused, set ``RING_CTRL.error`` or land.
     - ring write to a resume collar
     - passes, refused at the ``RING_CTRL`` write
   * - ``release_ring_write_into_store``
     - A STORE accepted while a RESOURCE ring write is still shifting. The stored image of repair register 4 must equal the register after both complete.
     - ring write that meets a fuse STORE
     - passes
   * - ``release_ring_write_at_start``
     - A RESOURCE write to collar 4 of group 0 applies a spare row over a stuck cell, and a March C- run with analysis and apply at end starts at each cycle from three before to three after its ring update (and once far before it). At every offset ``RING_CTRL``, the repair register after the run, ``RESULT``, ``ANALYSIS``, the collar's STATUS and RESOURCE and a rerun are checked against the model, and ``mem_repair`` must hold its ``run_start`` value until ``ctrl_done``. Both outcomes (dropped and landed) and the run that starts in the cycle after the update must be seen.
     - ring update next to a run's start
     - passes, dropped at offsets -3 to 0 and landed at +1 to +3
   * - ``release_restart_in_walk``
     - The group bench's ``restart_in_walk`` at the top level on group 2 collar 0, with the five stuck cells of ``group_restart_in_long_walk.flt``. The APB abort reaches the sequencer in its ``pass_end`` cycle or one cycle later, and the run ends in A + 10. ``COLLAR_EN`` = 0 and the next start follow back to back, and that run, which has no pass, must end in W + 8 (``ctrl_done`` in S + 2) with only ``ctrl_done`` of group 2 in ``SCHED_STATUS``. The next start comes 19 or 20 cycles after ``pass_end``, so only the first abort leaves it inside the walk by more than the two cycles that a run with no pass takes.
     - run with no pass behind an aborted walk
     - passes, ``bist_done`` in W + 8 after both aborts

Every scheduler test runs with the power monitor of the testbench on, and
each run prints its largest summed weight, its launches against the
scheduler model, and each controller's start and the end of the run in
cycles after the start write.

Launch timing is checked to the cycle, from the launch timing rules of the
specification. The scheduler model (``dv/ref/cmb_ref_sched_pkg.sv``) takes the
start write W, the abort write A when there is one, the demands and the
budget, and makes one launch decision a cycle from W + 3. It gives every
controller's start S, its end D and the cycle in which the run ends. A
sequencer's first and last operation and its D come from its run plan
counted from S, and an aborted sequencer ends in A + 6 plus the largest
``I + O`` of its group. The flash controller's D is taken from the pins, as
the first cycle after its last ``fl_test`` cycle. The test takes W and A from
the APB pins as two cycles after each write's setup phase, because the
arbiter is idle, and checks that ``bist_busy`` rises in W + 1 and the start's
``pready`` comes in W + 3. Against the model it checks every sequencer's first
and last operation at the pins (the last one issued by A + 1 after an abort),
every flash ``fl_test`` rise in S + 2 and release after an abort in A + 3, or
in S + 5 when the abort meets the busy wait of its first step, no
pin activity for a rejected controller, and the rise of ``bist_done`` and
``irq`` and the fall of ``bist_busy`` in D + 2 of the last controller to end
(or A + 2). A flash run that times out ends in k0 + T + 1 of its first busy
wait, although its bank keeps ``fl_test`` high after that. The model also
takes the ``fl_test`` stretches of both banks and their weights. It charges a
held bank in the decision of cycle t when its ``fl_test`` is high in t - 2,
except from the flash controller's launch decision L + 1 to its D + 1, and
wakes a waiting decision in R + 2 of a release R. ``flash_demand`` counts the
banks held in W, and ``budget_write_refused`` and ``weight16_write_refused``
give the writes that are refused between runs. The unit test
``ref_model_held_banks`` holds these against the example of the
specification's *Held flash banks* section and its variants. The abort writes
go out with ``write_pair`` of the APB driver, which can place the abort's
setup phase directly behind the start's access phase.

The status column and the figures in it are those of the eight-core CI run
of commit e4d94ab (see "Run time"), in which all 250 tests of
``dv/tests.txt`` passed with their listed seeds and ``dv/known_failures.txt``
listed none. ``flash_top_pause_max`` is not in that list. The diagnosis tests
run with ``+no_datalog``, which skips the datalog check and says so in the
log, and their ``_log`` variants keep it.

Groups of fewer collars
~~~~~~~~~~~~~~~~~~~~~~~

The product builds only 16-collar groups, so the branches of
``cmb_ram_group`` for missing collars run only in the group bench
(``dv/unit/group/tb_group.sv``). It holds one ``cmb_ram_group`` built with
``-GGROUP`` and ``-GCOLLARS``, and the memory models of its collars under
their instance numbers in the whole block, so the fault files, pin logs,
scoreboard and run plans of the top-level testbench apply unchanged. The
bench drives the register port and the controller port itself, as the
arbiter and the scheduler would, and holds the repair controller's side
idle. A ``DLOG_POP`` takes effect in the cycle the window answers it, and
that cycle goes to the credit model. The run configuration carries the
group's collar count (``collars``), so the model plans no pass for a collar
the group lacks. The checkers of the sequencer, address generator, ring
master, diagnosis capture, syndrome table, analyser and repair register are
bound as in the top-level testbench, so every ring scan is also held to its
length of ``2c`` or ``c + n + c - 1`` bits.

Both builds use group 2, because its collar 0 is type D, the smallest
repairable type that can be the first collar of a group. Groups 0 and 1
start with type A, which has twice the words of D at twice the width, and
group 3 has no repairable type. Nine collars is the fewest that give a
repairable and a non-repairable type in any group.

=================== ======= ====================================
Build               Collars Memories
=================== ======= ====================================
``group_dedicated`` 1       collar 0, type D (instance 32)
``group_small``     9       collars 0 to 7 type D, collar 8 type E
=================== ======= ====================================

Each build runs the same five tests. Every run is checked against the
scoreboard, and afterwards ``SEQ_STATUS``, the three maps, ``PROG_SUMMARY``,
the cycle count, each enabled collar's STATUS, EXEC_STATUS, DIAGNOSIS and
SIGNATURE, ``ctrl_fail``, the ``seq_collar_enable`` and ``mem_test`` seen
during the run, and the repair and analysis outputs of the repairable collars
are compared with the models.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``group_*_march``
     - ``COLLAR_EN`` resets to the group's own bits, keeps only those when
       every bit is written, and drives ``seq_collar_enable``. Parallel
       March C- on every collar passes in one pass per type. The dedicated
       collar also passes a sequential run, which makes the same single pass.
   * - ``group_*_diagnosis``
     - The default diagnosis program, sequential, on collar 0 of the
       dedicated build and on collars 7 (D) and 8 (E) of the small one, with
       the faults of ``dv/tests/cases/group_diagnosis.flt``. The datalog is
       drained while the run goes on, and every record, the capture counts,
       ``DLOG_STALLS`` and the syndrome table equal the model's.
   * - ``group_*_repair``
     - March C- with analysis and apply at end on the faults of
       ``dv/tests/cases/group_repair.flt``. The analysers' results, the
       pending and unrepairable flags and ``mem_repair`` follow the repair
       model, and a plain rerun passes on every collar.
   * - ``group_*_ring``
     - A distinct SIGNATURE written to each collar reads back from that
       collar alone, and RESOURCE and STATUS read as the model gives. During a
       failing run a STATUS write of an enabled collar is refused and sets
       ``RING_CTRL.error``, and starts that name collar ``c`` or 15, or
       register 0, complete with an error and leave it set. A STATUS clear
       after the run clears STATUS, EXEC_STATUS and DIAGNOSIS.
   * - ``group_*_resume_missing``
     - A resume run of the last collar clears only that collar's status.
       Resume runs that name collar ``c`` and collar 15 make no pass and touch
       no memory pin, and end with ``SEQ_STATUS`` showing done alone, the
       maps at 0, ``seq_collar_enable`` at 0 during the run, ``ctrl_fail``
       low and an empty datalog. The other collars keep the status of the run
       before.
   * - ``group_dedicated_restart_in_walk``, ``group_dedicated_restart_in_long_walk``
     - The user program (w0), (r0) with analysis on collar 0 is aborted one,
       two and three cycles after its ``pass_end``, and ``ctrl_done`` follows
       in a + 7. ``COLLAR_EN`` is then cleared and a run with no pass starts
       six cycles after that done, which must end in S + 2 with
       ``ctrl_fail`` and ``ctrl_error`` low. The walk of the aborted run
       then ends on its own with the result of the repair model. The faults
       of ``group_restart_in_walk.flt`` leave four list entries, which the
       first order covers, so that walk is over before the next start. The
       long variant adds a fifth entry that no order covers, so the walk
       takes all 25 cycles and still runs when the next run starts.

The figures below come from ``python3 dv/run_tests.py -j 2`` over these ten
tests (the same as ``make test TESTS=...``), on the shared machine at a load
average of 19 to 28. All ten passed with their listed seed. The build took
210 s for ``group_dedicated`` and 264 s for ``group_small``, and 259 s and
383 s with coverage.

============== =================== =============== ============================================
Test           ``group_dedicated`` ``group_small`` Result
============== =================== =============== ============================================
march          4.7 s               8.9 s           every collar passes
diagnosis      7.1 s               12.9 s          18 and 22 records, each equal to the model's
repair         5.1 s               19.3 s          1 and 3 collars repaired, the rerun passes
ring           1.4 s               4.7 s           passes
resume_missing 5.7 s               5.3 s           ``ctrl_done`` 2 cycles after ``ctrl_start``
============== =================== =============== ============================================

With coverage, ``dv/coverage_report.py`` over these ten tests alone gives
``cmb_ram_group.v`` 8 of 14 lines (57.1%) and 6 of 8 branches (75.0%). The
report fails its gate, as it must over a few tests. Every point of the file
was hit except the six lines and two arms of the constant function
``has_type``, which Verilator evaluates only while it elaborates. That run
came before ``dv/coverage_exclusions.txt`` listed ``has_type``, and with the
exclusion the file shows 8 of 8 lines and 6 of 6 branches in "Results".

Cover points
------------

The tests are built to reach these points, and each is checked by the test
named with it.

* Every memory type under each default program (``fault_free_*``).
* Every fault primitive detected on at least two types, and each one that
  March C- misses left undetected by it (``faults_*``).
* A pass skipped in a parallel run and a collar skipped in a sequential run
  (``invalid_*``).
* Masked write followed by masked read (``invalid_sequential``).
* Row-fast, column-fast and bank-fast orders, complement and stride modes,
  all six backgrounds, repeats and pure pauses (``random_programs_*``).
* Datalog records in more than one pass of a logging run
  (``faults_diagnosis_log``).
* A stall between two addresses with the buffer full, and a stall that one
  pop does not end (``diag_stall_mid_element``), and a stall before the first
  group of a pass (``diag_stall_pass_boundary``).
* A record dropped in mid-pass and the dropping state after a pop, then a
  resume with suppression (``diag_drop_resume``).
* ``RUN_CFG[5]`` set for a program without a diagnosis element, and
  ``DLOG_STATUS[12]`` after a run that does not log, between two resumes that
  report a repair change (``diag_resume_without_log``,
  ``diag_resume_after_repair``).
* A failing read on the last slot of a pass, on the deepest pipeline
  (``diag_last_address``).
* Each reset alone in mid-run, and a transfer right after it.
* Hit searches of the up form and of the down form, plain search keys of
  value word 0 and 1, a don't-care key and a walking key
  (``seq2_tcam_program``, ``seq2_search_rules``).
* Compared searches that pass with a hit expected and with a miss expected,
  and a failing search (``collar_tcam``).

Where the design shows the event on its own signals, the point is also a
``cover property`` in the bound checker of the unit that sees it, and ``make
test COVERAGE=1`` prints its hits. Fault detection and the memory types under
each program are judged by the tests themselves and have no cover property.
Every checker of ``dv/checkers/top.f`` is bound in the top-level testbench as
well as in its unit testbench, so its assertions run in every top-level test
and its points count there too. The hits below come from the CI run of
"Results" under "Code coverage".

======================================== ========================= ==========
Cover property                           Checker                   Hits
======================================== ========================= ==========
``cover_setup_after_reset``              cmb_apb_slave_checker     12
``cover_drop_after_pop``                 cmb_diag_capture_checker  9
``cover_drop_when_full``                 cmb_diag_capture_checker  789
``cover_fail_last_address_pipelined``    cmb_diag_capture_checker  15
``cover_fail_last_slot_of_pass``         cmb_diag_capture_checker  8
``cover_full_stall_mid_element``         cmb_diag_capture_checker  93,986
``cover_records_in_two_passes``          cmb_diag_capture_checker  61
``cover_reset_in_run``                   cmb_diag_capture_checker  30
``cover_resume_suppressed``              cmb_diag_capture_checker  42
``cover_stall_before_first_group``       cmb_diag_capture_checker  400
``cover_stall_outlasts_pop``             cmb_diag_capture_checker  508
``cover_abort_in_erase_busy``            cmb_flash_bist_checker    22
``cover_abort_in_erase_pulse``           cmb_flash_bist_checker    18
``cover_blank_check_failure``            cmb_flash_bist_checker    16
``cover_reset_in_pulse``                 cmb_flash_bist_checker    8
``cover_base_back_to_back``              cmb_ram_collar_checker    1,044
``cover_check_fail``                     cmb_ram_collar_checker    3,855
``cover_transparent_write``              cmb_ram_collar_checker    10,097
``cover_background_checkerboard``        cmb_ram_sequencer_checker 2,044,928
``cover_background_column_stripe``       cmb_ram_sequencer_checker 2,008,064
``cover_background_row_stripe``          cmb_ram_sequencer_checker 3,678,720
``cover_background_solid``               cmb_ram_sequencer_checker 31,420,494
``cover_background_user_a``              cmb_ram_sequencer_checker 1,224,704
``cover_background_user_b``              cmb_ram_sequencer_checker 1,780,736
``cover_bank_fast``                      cmb_ram_sequencer_checker 1,286,144
``cover_column_fast``                    cmb_ram_sequencer_checker 5,316,608
``cover_complement``                     cmb_ram_sequencer_checker 4,198,912
``cover_masked_read_after_masked_write`` cmb_ram_sequencer_checker 273,408
``cover_one_collar_invalid_sequential``  cmb_ram_sequencer_checker 7
``cover_pass_skipped_parallel``          cmb_ram_sequencer_checker 18
``cover_predict_pass_end``               cmb_ram_sequencer_checker 183
``cover_pure_pause``                     cmb_ram_sequencer_checker 470,402
``cover_repeat``                         cmb_ram_sequencer_checker 2,951,023
``cover_signature_check_fail``           cmb_ram_sequencer_checker 88
``cover_stride``                         cmb_ram_sequencer_checker 1,835,008
``cover_transparent_abort``              cmb_ram_sequencer_checker 18
``cover_transparent_gap``                cmb_ram_sequencer_checker 9,093,709
``cover_tms_reset_in_shift``             cmb_tap_checker           11
``cover_trst_in_shift``                  cmb_tap_checker           4
======================================== ========================= ==========

The search points of the ternary CAM came after that run. We ran
``taskset -c 0 make test COVERAGE=1 JOBS=1 TESTS="collar_tcam
seq2_tcam_program seq2_search_rules"`` and split the hits by test with
``python3 dv/coverage_report.py --build-dir build/sim`` and one test name.
The collar points are hit by ``collar_tcam`` alone, because only the collar
bench binds the collar checker. The sequencer points are counted per hit
search on the test bus, and the form is the element's direction, kept from
the issue cycle. A plain key is a hit search without the don't-care key.

======================================== ========================= ========================= ==========
Cover property                           Checker                   Test                      Hits
======================================== ========================= ========================= ==========
``cover_failing_search``                 cmb_ram_collar_checker    ``collar_tcam``           498
``cover_search_hit_passes``              cmb_ram_collar_checker    ``collar_tcam``           15,614
``cover_search_miss_passes``             cmb_ram_collar_checker    ``collar_tcam``           6,665
``cover_search_up_form``                 cmb_ram_sequencer_checker ``seq2_tcam_program``     4,608
``cover_search_up_form``                 cmb_ram_sequencer_checker ``seq2_search_rules``     1,024
``cover_search_down_form``               cmb_ram_sequencer_checker ``seq2_tcam_program``     6,144
``cover_search_down_form``               cmb_ram_sequencer_checker ``seq2_search_rules``     1,024
``cover_search_key_zero``                cmb_ram_sequencer_checker ``seq2_tcam_program``     3,072
``cover_search_key_zero``                cmb_ram_sequencer_checker ``seq2_search_rules``     1,024
``cover_search_key_one``                 cmb_ram_sequencer_checker ``seq2_tcam_program``     6,144
``cover_search_key_one``                 cmb_ram_sequencer_checker ``seq2_search_rules``     768
``cover_dont_care_search``               cmb_ram_sequencer_checker ``seq2_tcam_program``     1,536
``cover_dont_care_search``               cmb_ram_sequencer_checker ``seq2_search_rules``     256
``cover_walking_key_search``             cmb_ram_sequencer_checker ``seq2_tcam_program``     4,608
``cover_walking_key_search``             cmb_ram_sequencer_checker ``seq2_search_rules``     1,024
======================================== ========================= ========================= ==========

Code coverage
-------------

Coverage comes from the test run itself. ``make test COVERAGE=1`` builds
every model of ``dv/builds.txt`` with Verilator's line and user coverage, runs
the test list with each time limit tripled, keeps one data file a test in
``build/sim/coverage`` and then runs ``dv/coverage_report.py``. The verdicts,
``build/sim/results.tsv`` and the mutants' baseline are the same as those of a
plain ``make test``, so CI needs no second build or run. ``make coverage`` is
the same command.

``dv/sim.vlt`` turns coverage off for every SystemVerilog file, so the
testbench, the models and the checkers carry no line points and cost no
counters, while the Verilog of ``rtl/`` keeps them. A pattern on ``dv/``
would also switch off the RTL that the unit file lists reach through
``dv/unit``. Cover properties are user points, which ``coverage_off`` leaves
alone.

The report merges the data files with ``verilator_coverage --write``, keeps
the points of modules defined in ``rtl/`` (the testbench includes
``cmb_memory_map.vh`` as well and calls its functions at run time), drops the
excluded points, and hands the rest back to ``verilator_coverage`` for an
lcov file (``build/sim/rtl.info``) and annotated sources
(``build/sim/annotated``, where every missed point is marked). Verilator gives
a line point to each block of statements and to every arm of an ``if``, a
``case`` and a ``?:``. The lines come from the lcov file, where a source line
is hit when any point that holds it was hit in any instance. The arms
(branches) are counted from the points themselves, each hit when any instance
or parameter value took it, because the lcov file lists every point of a line
that holds more than one as a branch and keeps the parameter values apart.
The target is 90% of the lines and 90% of the branches of the whole RTL.

The report fails when:

* the total of lines or of branches is under 90% (the short files are marked),
* a cover property of ``dv/checkers`` was not hit or is in no build,
* a test of the list left no data file, or a line of the data or of the lcov
  file cannot be read,
* an exclusion matches no point, or a test reached the point it excludes,
* a file of ``rtl/cmb_top.f`` with an ``always`` block has no point.

Files without an ``always`` block (``cmb_top.v``, ``cmb_ram_sequencer.v`` and
``cmb_addr_scramble.v``) carry no point, because Verilator puts none on
continuous assignments and instances.

Each line of ``dv/coverage_exclusions.txt`` names one point, or a range of
lines for a whole function, and gives its reason. One is the default arm of
the flash register write case, which no offset can select, and the other 40
are constant functions. Verilator instruments the functions that compute
tables, widths and offsets for localparams, port widths and generate
conditions, but it evaluates every such call while it elaborates, so no
simulation can run them. Only ``cmb_collar_type`` is reached from the RTL in
simulation, by the loops of the scheduler's demand sum, so it is counted.

Results
~~~~~~~

The figures below come from the eight-core ``.ci/run`` of commit 38cc07c,
the first with transparent runs (``make test COVERAGE=1``, see "Run time").
All 290 tests passed, and ``dv/coverage_report.py`` passed with the 42
exclusions and all 39 cover points of the test plan hit. The release's
eight-core run of commit e4d94ab gave 99.6% of lines and 99.0% of branches
over 250 tests, and its two-core run of commit 7fcb678 the same percentages
over 249 tests.

==================================== ============== ===== ============== =====
File                                 Lines          %     Branches       %
==================================== ============== ===== ============== =====
``access/cmb_apb_slave.v``           57 of 57       100.0 14 of 14       100.0
``access/cmb_reg_arbiter.v``         86 of 86       100.0 27 of 27       100.0
``access/cmb_tap.v``                 72 of 73       98.6  64 of 71       90.1
``access/cmb_tap_regif.v``           92 of 92       100.0 33 of 33       100.0
``access/cmb_tap_regif_clk.v``       47 of 47       100.0 23 of 23       100.0
``collar/cmb_compare_desc.v``        12 of 12       100.0 6 of 6         100.0
``collar/cmb_data_gen.v``            9 of 9         100.0 7 of 7         100.0
``collar/cmb_ram_collar.v``          47 of 47       100.0 34 of 34       100.0
``collar/cmb_ring_node.v``           208 of 208     100.0 57 of 57       100.0
``collar/cmb_signature_crc.v``       3 of 3         100.0 0 of 0         100.0
``diag/cmb_diag_capture.v``          120 of 120     100.0 61 of 61       100.0
``diag/cmb_diag_syndrome.v``         97 of 97       100.0 43 of 43       100.0
``flash/cmb_flash_bist.v``           55 of 55       100.0 32 of 32       100.0
``flash/cmb_flash_collar.v``         27 of 27       100.0 14 of 14       100.0
``flash/cmb_flash_engine.v``         313 of 324     96.6  120 of 122     98.4
``flash/cmb_flash_regs.v``           176 of 176     100.0 82 of 84       97.6
``include/cmb_memory_map.vh``        6 of 6         100.0 13 of 13       100.0
``repair/cmb_analyzer_alloc.v``      41 of 41       100.0 31 of 31       100.0
``repair/cmb_analyzer_encode.v``     14 of 14       100.0 6 of 6         100.0
``repair/cmb_redundancy_analyzer.v`` 302 of 302     100.0 74 of 74       100.0
``repair/cmb_repair_ctrl.v``         229 of 229     100.0 73 of 73       100.0
``repair/cmb_repair_register.v``     30 of 30       100.0 13 of 13       100.0
``sched/cmb_scheduler.v``            202 of 202     100.0 81 of 81       100.0
``seq/cmb_addr_gen.v``               49 of 49       100.0 16 of 16       100.0
``seq/cmb_ring_master.v``            116 of 116     100.0 30 of 30       100.0
``seq/cmb_seq_element.v``            30 of 30       100.0 12 of 12       100.0
``seq/cmb_seq_issue.v``              224 of 224     100.0 60 of 60       100.0
``seq/cmb_seq_pass.v``               183 of 183     100.0 51 of 51       100.0
``seq/cmb_seq_program.v``            229 of 229     100.0 87 of 87       100.0
``seq/cmb_seq_regs.v``               143 of 143     100.0 64 of 65       98.5
``top/cmb_ram_group.v``              8 of 8         100.0 6 of 6         100.0
``wrappers/cmb_reset_sync.v``        7 of 7         100.0 2 of 2         100.0
``wrappers/cmb_rf_1r1w.v``           6 of 6         100.0 4 of 4         100.0
``wrappers/cmb_sync_2ff.v``          7 of 7         100.0 2 of 2         100.0
Total                                3,247 of 3,259 99.6  1,242 of 1,254 99.0
==================================== ============== ===== ============== =====

Only these lines and arms were missed:

* ``cmb_flash_engine.v``, erase verify moving on to the next sector and an
  ERASE step without verify that moves on. The erase tests cover one sector.
* ``cmb_tap.v``, Capture-DR or Capture-IR straight to Exit1 (a scan of no
  bits), and Pause-IR with Exit2-IR. No test pauses an instruction scan.
* ``cmb_flash_regs.v``, the saturation of two 32-bit counters, which takes
  2^32 events.
* ``cmb_seq_regs.v``, a ``RING_CTRL`` write without the start bit.

Continuous integration
----------------------

``.ci/run`` installs the packages it needs, then runs ``make lint``, ``make
elab`` and ``make formal`` side by side (``make -j 3``), because lint and
elaboration take one core each. It then runs ``make test COVERAGE=1``, which
gives the verdicts and the coverage from one instrumented build and run, and
last ``make mutants`` with that run's ``build/sim/results.tsv`` as the
clean-RTL baseline. Every stage ends with a line that gives its wall time and
the processor time of everything it ran, and the jobs of each stage follow
the cores that the run may use (``nproc``, which honours ``taskset``).

CI aims at half an hour. A run must also end within 120 minutes on a
machine that may have only two cores, so we budget processor time rather
than wall time. On two cores a stage takes about half its processor time,
plus the parts that run on one core. The test runner writes the wall and processor seconds of each build to
``build/sim/builds.tsv`` and of each test to ``build/sim/results.tsv``, and
the mutant runner prints them for every row.

Builds
~~~~~~

The test runner starts the ``top`` build first with all the jobs and runs the
unit builds beside it at a lower priority (``nice``), because the block build
and the top-level tests after it set the length of the stage. The tests of a
build start as soon as it is done, longest time limit first, so the two
in-field flow tests do not start last.

Unit builds whose tests all finish in about a second compile their C++
without optimization (``-MAKEFLAGS OPT_FAST=-O0`` in ``dv/builds.txt``).
With coverage, the access build took 171 s of processor time at ``-Os`` and
62 s at ``-O0``, while its 19 tests went from 4 s to 23 s. The sequencer,
flash and analyzer builds keep ``-Os``, because their longest tests run for
minutes. ``analyzer_ra_maps``, for example, took 57 s at ``-Os`` and 182 s at
``-O0``.

The ``top`` build compiles at ``-O1`` (``-MAKEFLAGS OPT_FAST=-O1``). Its C++
is dominated by the test module (28 files of about 2.5 MB) and the RTL (77
files). One test-module file took 30 s to compile at ``-Os``, 13 s at ``-O1``
and 2.8 s at ``-O0``, and one RTL file 8.2 s, 5.9 s and 1.2 s. With coverage
the whole build took 1,300 s of processor time at ``-O1`` against 1,556 s at
``-Os``. That is less than the single files suggest, and we have not split
it between the Verilator pass and the C++ compiler. The top-level tests did
not slow down. They ran slightly faster than from the ``-Os`` build, for
example ``diag_tap_drain`` in 240 s against 276 s and ``field_flow`` in 167 s
against 190 s, which is within what the load changes.
We did not try ``-O0`` on this build, because ``analyzer_ra_maps`` ran three
times as long at ``-O0`` and the top-level tests are far longer.

The two group builds compile at ``-O1`` as well. We built them with coverage
at each level, with ``cmb_analyzer_alloc.v`` added to the bench's file list,
and ran their ten tests (processor seconds, two clones side by side at a load
average of about 13):

=================== ============= ============= =============
Build and tests     ``-Os``       ``-O1``       ``-O0``
=================== ============= ============= =============
``group_dedicated`` 145 s + 15 s  131 s + 15 s  98 s + 85 s
``group_small``     209 s + 56 s  188 s + 54 s  151 s + 211 s
Total               425 s         388 s         544 s
=================== ============= ============= =============

At ``-O0`` the tests ran six to ten times as long, so these builds do not
follow the unit builds. The gain of ``-O1`` over ``-Os`` is small against
what the load changes.

Mutants
~~~~~~~

The table has had 100 rows drawn. Thirteen have left it, each with its
reason in ``dv/mutants/mutants.tsv``: m06, m07, m11, m19, m25, m30, m40, m41,
m82, m83 and m87 because their lines are gone, and m52 and m56 because they
do not build. In the CI run of commit e4d94ab, 40 of the 51 rows then in the
table were killed, 10 were proved equivalent (see "Surviving mutants") and
m09 is waived, with its reason in ``dv/mutants/waivers.txt``. No mutant
survived. Of the 87 rows in the table now, 71 are killed by their tests, 14
are proved equivalent, m09 is waived and m89 is a known survivor
(``dv/mutants/known_survivors.txt``), each row as last measured below.

Rows m61 to m69 were drawn over the transparent runs alone. With
``MUTANT_BASE`` set to a commit, ``draw.sh`` only draws lines that ``git
diff -U0`` against that commit marks as added, and this draw took commit
73cd790, the release before the feature, with its own units list
(``dv/mutants/units_transparent.txt``). A share there counts the rows that a
file already holds, so each changed file got one or two rows and the two new
files got their first. The sequencer rows run against
``seq0_transparent_random`` or ``seq0_transparent_invalid`` and the collar
rows against ``collar_transparent``, because these tests run prediction and
test passes in under a minute each. Five of the nine rows are control.
``dv/mutants/units.txt`` now holds the two new files, and its shares of the
changed files were raised to the rows they hold, so a plain draw leaves them
alone. We ran the nine rows with the mutant runner on commit 0482b00. Eight
were killed and m62 was proved equivalent:

====== ========================== ======= ============================ ==============================
Mutant Line                       Class   Fault                        Result
====== ========================== ======= ============================ ==============================
m61    ``cmb_seq_element.v`` 85   control The gap check compares with  killed by
                                          8 plus the first write, so   ``seq0_transparent_random``,
                                          test passes lose their empty which sees operations where
                                          slots                        the model has empty slots
m62    ``cmb_seq_element.v`` 47   data    The read count adds 2 with   proved equivalent by
                                          every operation              ``m62.sby``
m63    ``cmb_seq_issue.v`` 244    control The slot walk's end          killed by
                                          condition is inverted        ``seq0_transparent_random``,
                                                                       through the sequencer
                                                                       checker's test pass assertion
m64    ``cmb_seq_pass.v`` 436     data    ``pass_predict_reg`` holds   killed by
                                          its value, so no prediction  ``seq0_transparent_invalid``
                                          pass is run
m65    ``cmb_seq_program.v`` 509  control The polarity flag is held at killed by
                                          1 outside reset, so a        ``seq0_transparent_invalid``,
                                          program that breaks the      which reads ``PROG_SUMMARY``
                                          rules runs                   and the invalid collars
m66    ``cmb_signature_crc.v`` 55 data    The CRC step ignores the     killed by
                                          signature and the word       ``collar_transparent``,
                                                                       through ``PREDICTION`` and
                                                                       ``SIGNATURE``
m67    ``cmb_ram_collar.v`` 297   control A read without compare fails killed by
                                          every bit                    ``collar_transparent``
m68    ``cmb_ring_node.v`` 213    control The prediction is taken in   killed by
                                          every cycle of the           ``collar_transparent``,
                                          prediction pass              through ``PREDICTION``
m69    ``cmb_ring_node.v`` 225    data    ``STATUS`` fail needs both a killed by
                                          failing read and a failed    ``collar_transparent``, after
                                          signature check              a read fault without compare
====== ========================== ======= ============================ ==============================

Rows m70 to m79 cover the ECC runs. They were drawn the same way with
``MUTANT_BASE=9032418``, the commit before the ECC RTL, from
``dv/mutants/units_ecc.txt``. The collar rows run against ``collar_ecc`` and
the sequencer rows against the ECC test of their file (``seq0_ecc_outcome``,
``seq0_ecc_grade``, ``seq0_ecc_invalid`` or ``seq0_ecc_regs``), which take
under a minute each. ``draw.sh`` reads an include file like any other, so
``cmb_ecc_code.vh`` got a row, and the runner accepts it because Verilator
lists the mutated copy among the files it read. Every share counts the rows
that a file already holds, and the changed files held nine control rows
against eight data rows, so no new draw over them alone could be half
control. The list therefore also names ``cmb_ram_sequencer.v`` at its one
data row (m50), with no row to draw, and the ten new rows split five to five.
``dv/mutants/units.txt`` now holds the two new files and the raised shares,
and a plain draw still only refills the shares of the removed rows.

m79 survived ``seq0_ecc_regs`` at first, because the test never started a
ring write of register 7. It now writes the register while the sequencer is
idle and expects the write to clear it, and writes it for an enabled collar
during an ECC run and expects the start to be refused. m78 swaps the bit mask
and ECC columns of the sequencer's collar shape tables. They are equal on
the types of groups 0 and 1, so ``dv/mutants/benches.txt`` builds the row's
bench for group 2 (``-GGROUP=2``), where type E has a bit mask and no
codewords.

We ran the ten rows two at a time on the shared machine with
``taskset -c 0-5 make mutants JOBS=2 MUTANT_BASELINE=build/sim/results.tsv
MUTANTS="m70 m71 m72 m73 m74 m75 m76 m77 m78 m79"``, where the results file
held the four ``seq0`` tests run on the clean RTL. Nine were killed and m72 was
proved equivalent. The rows took 525 s of processor time, 88 s of it for
m78's group 2 build and test, plus a clean-RTL baseline of about 80 s for the
group 2 bench.

====== ========================== ======= ============================ ==============================
Mutant Line                       Class   Fault                        Result
====== ========================== ======= ============================ ==============================
m70    ``cmb_ram_collar.v`` 357   control The ECC block is left out of killed by ``collar_ecc``,
                                          the types with codewords, so through the collar checker's
                                          type A writes raw words      encoded write assertion
m71    ``cmb_ram_collar.v`` 527   data    The signature flips every    killed by ``collar_ecc``,
                                          word of polarity 1, not      through the fail line and
                                          only in the prediction pass  STATUS of a transparent run
m72    ``cmb_compare_desc.v`` 270 data    A compare line without       proved equivalent by
                                          codewords marks every read   ``m72.sby``
                                          as graded
m73    ``cmb_ecc_register.v`` 96  control The ECC register is held in  killed by ``collar_ecc``,
                                          reset outside reset          through the ring node
                                                                       checker's assertion that
                                                                       ties the class to the valid
                                                                       bit
m74    ``cmb_ecc_register.v`` 101 data    The first event's syndrome   killed by ``collar_ecc``,
                                          resets to 8'hFF              through the same assertion
m75    ``cmb_ecc_code.vh`` 62     control Every syndrome, zero         killed by ``collar_ecc``,
                                          included, counts as a        which reads the ECC register
                                          column                       after graded first reads
m76    ``cmb_seq_pass.v`` 456     data    ``corrected_reg`` holds its  killed by ``seq0_ecc_outcome``,
                                          value                        through ``SEQ_STATUS``
m77    ``cmb_seq_issue.v`` 463    control The grading window stays     killed by ``seq0_ecc_grade``,
                                          open for the whole test      through the sequencer
                                          pass                         checker's graded read
                                                                       assertion
m78    ``cmb_seq_program.v`` 148  data    The bit mask and ECC shape   killed by ``seq0_ecc_invalid``
                                          tables are swapped           on group 2, where type E
                                                                       is tested in an ECC run,
                                                                       after ``collar_invalid``
                                                                       errors and the cycle
                                                                       watchdog
m79    ``cmb_seq_regs.v`` 199     control A ring start that writes     killed by ``seq0_ecc_regs``
                                          ECC or RESOURCE is refused
====== ========================== ======= ============================ ==============================

Rows m80 to m87 cover the ternary CAM. They were drawn with
``MUTANT_BASE=877c287``, the commit before the release 1.3 RTL, from
``dv/mutants/units_tcam.txt``. The collar's search logic, the sequencer's
search elements and program rules, the datalog capture and the scheduler got
rows, and each file runs against a unit test of the feature that takes
seconds (``collar_tcam``, ``seq2_tcam_program``, ``seq2_search_rules``,
``diag_capture_g2`` and ``sched_unit``). ``cmb_top.v`` and
``cmb_ram_group.v`` got no row, because only a top-level or a whole group 2
bench reaches their changed lines. As in the ECC draw, the list also names
``cmb_seq_pass.v`` at the rows it holds, so that its data rows count toward
the control half, and five of the eight rows are control. The collar bench of
``dv/mutants/benches.txt`` builds type A alone, where ``collar_tcam`` finds
no TCAM and passes at once, so m80 and m81 build type H alone
(``-GENABLE=256``).

We ran the eight rows with ``taskset -c 0 python3 dv/mutants/run.py -j 1``
and the ids. m80, m81, m84 and m85 were killed at once. m82 and m83 survived
``seq2_tcam_program`` at first, because program 3 takes its summary from a
table and never reaches the form rules. The test now also loads the TCAM
sequence as a user program (``dv/unit/seq/tb_seq_tcam_user.svh``), which
must read the same ``PROG_SUMMARY``, be valid on type H and run the same
passes. m87 survived ``sched_unit``, which never disabled a flash bank. The
test now ends with the flash demand under all four bank enables in both
flash modes (task ``flash_bank_demand`` of the scheduler bench). m86 survived
and is proved equivalent (see "Surviving mutants").

====== ========================== ======= ============================ ==============================
Mutant Line                       Class   Fault                        Result
====== ========================== ======= ============================ ==============================
m80    ``cmb_ram_collar.v`` 315   control The don't-care key choice is killed by ``collar_tcam``
                                          inverted
m81    ``cmb_ram_collar.v`` 479   control A search compares its        killed by ``collar_tcam``
                                          outcome only when no compare
                                          is made
m82    ``cmb_seq_program.v`` 693  control A search element at array    killed by ``seq2_tcam_program``
                                          polarity 0 is valid only     with the TCAM sequence as a
                                          under the row stripe         user program
m83    ``cmb_seq_program.v`` 646  data    Every hit search counts as   killed by ``seq2_tcam_program``
                                          after a write, so no element with the TCAM sequence as a
                                          has the up form              user program
m84    ``cmb_seq_issue.v`` 359    control The don't-care key scan      killed by ``seq2_search_rules``
                                          swaps writes and searches
m85    ``cmb_seq_issue.v`` 356    data    Operation 0 of every search  killed by ``seq2_search_rules``,
                                          element takes the don't-care through the sequencer
                                          key                          checker's don't-care
                                                                       assertion
m86    ``cmb_diag_capture.v`` 358 data    The datalog window's zero    proved equivalent by
                                          fill is ``FAIL_WORDS`` bits  ``m86.ys``
                                          wider
m87    ``cmb_scheduler.v`` 210    control Flash bank 0 demands 1 while removed from the table, its
                                          it is disabled               line gone when the flash
                                                                       demand came to take the held
                                                                       banks (it had been killed by
                                                                       ``sched_unit``)
====== ========================== ======= ============================ ==============================

Rows m91 to m100 cover the fixes made since release 1.3: the held flash
banks, the run end and the retimed warm reset. They were drawn with
``MUTANT_BASE=5865627``, the release 1.3 commit, from
``dv/mutants/units_reset.txt``, and each file runs against the quickest unit
or group test that reaches its changed lines (``sched_held``, ``seq0_walks``,
``group_dedicated_repair``, ``collar_random``, ``access_clk_reset``,
``access_apb`` and ``access_abandon``). ``cmb_repair_ctrl.v`` and
``cmb_reset_sync.v`` changed only in lines that ``draw.sh`` cannot mutate,
and ``cmb_top.v`` is left out because only top-level tests reach it. Six of
the ten rows are control, which brings the listed files to 12 control rows
of 25. We ran the rows with ``taskset -c 6,7 python3 dv/mutants/run.py -j 2``
and the ids. Seven were killed at once. m93 survived ``sched_held`` at first,
because no sequencer there ended while another waited beside a held bank. The
test now runs four sequencers one at a time beside held bank 0 under a budget
of 20, each starting in D + 3 of the one before. m95 and m98 are proved
equivalent (see "Surviving mutants"). The times are the wall seconds of the
row's build and test, or of its proof, with the baselines built first and the
load average at about 5:

====== ========================== ======= ============================ ========================== =====
Mutant Line                       Class   Fault                        Result                     Time
====== ========================== ======= ============================ ========================== =====
m91    ``cmb_scheduler.v`` 340    control The flash return is credited killed by ``sched_held``   12 s
                                          in every cycle but the flash
                                          controller's end
m92    ``cmb_scheduler.v`` 584    control The charged banks follow     killed by ``sched_held``   10 s
                                          ``fl_test`` in every cycle
                                          but the flash end
m93    ``cmb_scheduler.v`` 343    control A sequencer's end credits    killed by ``sched_held``   9 s
                                          its demand plus the          with the sequencers one
                                          headroom's top bit           at a time
m94    ``cmb_seq_pass.v`` 371     control Only runs without analysis   killed by ``seq0_walks``   21 s
                                          wait for walks
m95    ``cmb_seq_pass.v`` 134     data    Every collar counts as one   proved equivalent by       7 s
                                          with an analyser             ``m95.sby``
m96    ``cmb_ram_group.v`` 243    control Apply-at-end only after an   killed by                  145 s
                                          aborted or timed-out run     ``group_dedicated_repair``
m97    ``cmb_ring_node.v`` 642    data    RESOURCE loads the repair    killed by                  15 s
                                          register in every cycle      ``collar_random``
                                          outside reset
m98    ``cmb_reg_arbiter.v`` 111  control The in-reset answer takes a  proved equivalent by       3 s
                                          repair window done without   ``m98.sby``
                                          its own window
m99    ``cmb_apb_slave.v`` 118    data    PSLVERR is low in reset      killed by ``access_apb``   26 s
m100   ``cmb_tap_regif.v`` 192    data    A TAP reset sets the wanted  killed by                  26 s
                                          flag                         ``access_abandon``
====== ========================== ======= ============================ ========================== =====

Each mutant is compiled in a bench of its own. ``dv/mutants/benches.txt`` can
narrow a build for the mutant runner, or make it cheaper to build, by extra
Verilator flags, either for every row whose test uses that build or for one
row. The row's test then runs unchanged on that bench, which gets its own
clean-RTL baseline build, so a kill still needs a test that passes on the
clean RTL in the same bench. The collar bench (``tb_collar``) takes a mask of
its eight environments, and the collar rows build only type A
(``-GENABLE=1``). Type A alone kills m10, m12, m13, m14, m47, m57, m58, m66 to
m71 and m73 to m75, and m09 survives as waived. Verilator's gate optimization
took 12 s of the 21 s that Verilator spent on the type A bench, so the collar
rows also leave it out (``-fno-gate``). The generated C++ is no larger,
``collar_ecc`` runs no slower, and a collar row that finds its unchanged files
in the cache builds in about 14 s instead of 24 s. The flash rows compile
their C++ without optimization (``-MAKEFLAGS OPT_FAST=-O0``), because
``flash_all`` runs in under a second. Their builds took 7 s to 36 s of
processor time instead of about 78 s.

Mutant builds compile through ccache. The runner uses the test run's cache
(``build/ccache``), or the folder given by ``--cache``. It never empties
the cache, prints the hits of its own builds at the end, and fails at once if
``ccache`` is not installed. The C++ of a model is compiled in the model's own
folder on relative file names, so the verilated runtime and every generated
file that the mutant leaves unchanged come from the cache. Verilator flattens
a bench into one model, though, and every generated file includes the model's
header through the precompiled header. A mutant that adds, removes or renames
a signal changes that header, and the whole model is then compiled again.
Most ``seq0`` rows do, for about 30 s of processor time, and so do m14, m47,
m66 and m70 on the collar bench, for about 85 s, most of it in the one file
that holds the collar testbench's test process. The other collar rows, the
diagnosis rows and a few ``seq0`` rows build in 4 s to 15 s. Mutant builds are
otherwise compiled like the build they come from. Compiled without
optimization, three sequencer mutants ran past the 300 s limit of
``seq0_random_seed1`` before its cycle watchdog, and a time-out is not a kill,
so the sequencer builds stay optimized (``-O1``). At ``-O1``, five ``seq0``
rows took as long as at ``-Os``.

The runner starts the baseline builds first and then the rows, longest first,
on ``JOBS`` workers. A row's length is taken from the last run in the same
build folder (``build/mutants/rows.tsv``), or else from the test run's seconds
for the row's build and test (``builds.tsv`` and ``results.tsv`` beside the
baseline results), and a proof counts as 60 s. The other rows of a bench wait
for its baseline, or for the build of its first row, so that they find its
unchanged files in the cache. No row builds the whole block, because the
three rows on top-level tests (m28, m29 and m59) are proved. Their proof,
``cmb_top_netlist.ys``, spends about 2 s of its 10 s reading the clean design,
so each row still reads it.

Run time
~~~~~~~~

``make test`` keeps every core it may use busy to the end of the run. It
takes ``JOBS`` as its number of cores (by default ``nproc``, which counts
only the cores that ``taskset`` allows), and each build or test holds one of
them. Of the steps that are ready, the one at the head of the longest chain
of processor time starts first, where a build's chain is its own time plus
that of its longest test. The ``top`` build therefore starts at once, the
collar, flash and group builds fill the other core beside it, and the longest
tests (``flash_pause_max`` and the transparent fault runs) start as soon as
their build is done. The run ends on tests of a few seconds. The times are
read from ``dv/costs.txt``, which ``python3 dv/run_tests.py --write-costs
build/sim`` writes from the results of a ``make test COVERAGE=1``. A build or
test that the table lacks counts as long and starts early.

The ``top`` build runs ``make`` on every core, so it has both cores whenever
it runs alone. The unit builds compile one file at a time at ``nice`` 10 and
take what the ``top`` build leaves of the core they share. The runner starts
every command in a session of its own, and the kernel's autogroup scheduling
weighs each session as one task against the others, so a nice value alone
would rank a unit build only against its own children. The runner therefore
lowers the session's autogroup (``/proc/self/autogroup``) to the same value.

Every build compiles through ccache, with its cache in ``build/ccache``
(``SIM_CACHE`` in the Makefile), which stays for the next run and for ``make
mutants``. The Verilator runtime library is the same in every build, so it is
compiled once a run, and so is the ``main`` of builds with the same top
module. Five small builds (``crc``, ``sched``, ``diag``, ``repair`` and
``analyzer_a``) took 200 s of processor time without the cache and 137 s with
the runtime library in it, about 13 s a build. A miss costs about 4% more
than a plain compilation, because ccache also preprocesses the file.

Each build's ``OPT_FAST`` is in ``dv/builds.txt``, with the figures that
chose it. The builds with long tests use ``-O1``, which built faster than
``-O2`` and ``-Os`` and ran about as fast as ``-O2``. The runtime library is
compiled at ``-O2`` (``OPT_GLOBAL``) instead of ``-Os``, because the
generated code calls into it at every assertion evaluation. Six top-level
tests took 409 s of processor time with it against 439 s at ``-Os``.

Where the time goes
^^^^^^^^^^^^^^^^^^^

We profiled ``make test COVERAGE=1`` of commit d3814bd on this machine, six
jobs at a time. It took 10,331 s of processor time: 2,427 s of builds and
7,904 s of tests. The 129 top-level tests took 6,303 s of it and the ``top``
build 1,026 s, the sequencer benches 1,134 s of tests and 228 s of builds,
and the collar build 421 s for 107 s of tests. The coverage report takes
about 40 s.

``perf record`` on the ``top`` binary of that run split each top-level test as
below. Most of a top-level test is the evaluation of the RTL itself, spread
over about a thousand generated functions, of which the collar ring nodes and
the redundancy analysers are nearly half. Tests whose faults put a fault in
every cell of an instance spent most of their time in the memory models'
fault engine instead.

====================================== ================ ============= ==========
Share of processor time                ``fault_free_``  ``transpar-`` ``ecc_``
                                       ``marchc``       ``ent_``      ``field_``
                                                        ``faults_1``  ``repair_b``
====================================== ================ ============= ==========
RTL evaluation                         74%              81%           46%
Verilator's process scheduling         11%              5%            3%
assertion control in the runtime       7%               7%            4%
memory models and fault engine         3%               3%            43%
other testbench processes              5%               4%            4%
====================================== ================ ============= ==========

A build of the ``top`` bench with ``no_inline`` on ``cmb_ram_collar``,
``cmb_ring_node`` and ``cmb_compare_desc`` (a scratch change to
``dv/sim.vlt``, so that each module has functions of its own) put 36% of
``fault_free_marchc`` in the 64 collars before the change below: 21% in
the ring nodes, most of it the first stage of the fail summary, which
counted the bits of all 16 chunk slots in every cycle, 14% in the collars,
mostly the two-or-more reduction of each ECC slice and the syndrome of
the compare register, and under 1% in the compare lines.

The C++ of the ``top`` build, compiled again file by file (one job, on a
loaded machine), took 955 s: 547 s for the files that hold the top-level
test module ``cmb_tb_tests`` (48 MB of the 297 MB of C++, from about 10,000
lines of ``dv/tests``), 154 s for the rest of the fast code (the RTL), 180 s
for the cold code (one group of it, the coverage table and the random
initial values, 94 s alone), 55 s for the two precompiled headers and 17 s
for the runtime library. Verilator itself took about 120 s. Verilator expands
a task or function at every call, so the test module held a copy of
``write_reg``, ``check`` and their like at each of thousands of calls.

What was changed
^^^^^^^^^^^^^^^^

Every test keeps its seed, stimulus, checks and cycle count, and every build
keeps coverage, assertions and random initial state.

* The fault engine indexes faults by physical word and keeps each instance's
  shape in a table (see ``doc/testbench.rst``), and a memory model does
  nothing but its protocol check on a clock edge with idle pins and empty
  pipes. ``ecc_field_repair_b`` went from 65 s to 33 s, the transparent fault
  runs by 7% to 19%, and the fault-free runs did not change.
* The top-level test module started a process for each of about a hundred
  listed tests, each waiting for the test's start. Verilator evaluates a
  waiting ``wait`` again at every step of every time slot, which took about a
  sixth of a fault-free March run. The processes of the tests not named now
  end as soon as the name is known.
* The sequencer bench formats its per-cycle check messages only when a check
  fails, writes its fail, ring and credit lines only when they change, and
  runs its ring, schedule and credit models from one process. The flash
  bench's tasks set the ports with blocking assignments, and one block
  passes each change on as a nonblocking assignment, because every copy of a
  task that Verilator expands had a commit check of its own at every clock
  edge. Run side by side with the old binaries, the sequencer tests went from
  1,134 s to 390 s and the flash bench tests from 178 s to 31 s, with the same
  logs. The flash bench's combinational coverage counts differ, because its
  combinational logic is evaluated a different number of times per time
  step, and every clocked point and cover point counts the same. These two
  changes came after the CI runs below.
* The RAM collar, its ring node and the compare line evaluate their idle
  logic only when it is used, with the same value at every port in every
  cycle and the same next state in every register. The fail summary's
  first stage works only when ``summary_start_reg`` is set and its second
  only when ``summary_ready_reg`` is; the slice reduction of an ECC compare
  only for a compared read; the syndrome of a slice only for a graded read
  or a slice with failing bits (otherwise it is 0); the write encoder only
  for a taken ECC write; the shift stage's image only in a capture or shift
  through the collar's register (``shift_load``); and the compare line's
  check bits only when the compare stage loads. The data generator builds
  its bit-line words from replicated bits and constant masks instead of one
  assignment a bit. Each test on a core of its own on this machine,
  ``fault_free_marchc`` went from 76.6 s to 67.5 s of processor time,
  ``transparent_faults_1`` from 267.6 s to 199.8 s and ``ecc_single_bit``
  from 67.5 s to 55.8 s. In the ``no_inline`` build the collars went from
  32.6 s (36%) of a 90.0 s ``fault_free_marchc`` to 16.6 s (25%) of 66.4 s.
  What they still spend is the per-cycle work that stays: register updates,
  the compare XOR, the pin multiplexers and the status flags.
  ``dv/formal/equiv/collar_equiv.sby``
  (run by hand, not in CI) proves each changed module equal to its version
  of commit cfcf2be for every parameter set of ``cmb_top``: the collar at
  its eight unit types, the compare line at its eight, the ring node and
  the data generator at each memory type. Every register is exposed, both
  copies start from one free state and every input is free, and the
  1-induction closes, so the two agree at every port and in every register
  at any depth from reset. The 30 tasks take about 20 s on two cores.

* In the ``top`` build, the functions of ``dv/tests`` and of the reference
  packages of ``dv/ref`` are compiled once each instead of at every call
  (``inline -task`` in ``dv/sim.vlt``, the control-file form of
  ``no_inline_task``, under ``CMB_SIM_NO_INLINE``, which only that build
  defines). The test module's C++ went from 48 MB to 34 MB and the build from
  858 s to 733 s of processor time, without ccache. The logs and coverage
  files of 30 top-level tests (eight long ones with ``fault_free_marchc``,
  ``transparent_faults_1`` and ``field_flow`` among them, every ``sched_``
  test and six short ones) are the same as with the old binary, and the wait
  triggers are resumed in the same order. Run side by side with the old
  binary, ``ecc_marchc_backgrounds_1`` took 204 s against 205 s and
  ``diag_tap_drain`` 229 s against 233 s.
* In the collar bench, the subroutines that only the initial process of
  ``tb_collar_env`` calls, the timed drivers and ring scans among them, are
  compiled once in each of the eight environments (``dv/sim.vlt``). The collar
  build's C++ went from 192 MB to 37 MB and the build from 463 s to 85 s of
  processor time, without ccache. The subroutines that the always blocks call
  stay expanded, and the two clock-edge triggers, the only event controls of
  these tasks, swap places but never fire in the same time step. The logs and
  coverage files of the seven collar tests are the same as with the old
  binary, and the tests took 106 s against 107 s.
* The runtime library is compiled at ``-O2``, the sequencer and flash benches
  at ``-O1``, every build goes through one ccache folder, and the runner
  schedules by the cost table, as described above.
* The mutant runner reuses the test run's cache and starts its longest rows
  first (see `Mutants`_).
* The bound checkers of the sequencer, the ring master, the datalog, the
  syndrome table and the analyser checked their multi-cycle sequences
  (``|-> ##2``, ``|=> ... ##1 ...``, ``|-> ##[1:30]``) as state machines
  that called into the runtime at every edge of every instance. Each now
  keeps its earlier cycles in a register of sampled values, and its property
  looks at one cycle, with the same failing cycles and cover counts. The
  testbench top takes each memory's repair-pin offset from a localparam
  instead of a function call at every edge. Their share was not measured
  apart from the RTL changes. A version that also made the BFMs block on
  event controls instead of wait statements moved each handoff one step of
  the evaluation later, so ``sched_admit_all`` drew other weights, and it
  was put back. The CI run of commit 472d4c1 below still had that version.
* The redundancy analysers (``rtl/repair``) evaluate their encode tree only
  for a failing word of an analysed pass, their decision stage only for a
  word that they analyse, and the walk's cover check and pick only while
  they walk, each with a zero result otherwise that no later stage reads.
  Their word stage and state registers load only when they can change. The
  encode tree counts in thermometer code, which shortened its path: the
  setup slack of ``make synth-units`` went from +309.0, +360.2 and +304.9 ps
  to +685.3, +754.0 and +728.8 ps for types A, B and D. Run side by side
  with the binaries of commit cfcf2be, each on an idle core of its own and
  with the same logs, ``fault_free_marchc`` went from 92.3 s to 76.6 s of
  processor time, ``repair_maps_a`` from 118.4 s to 96.7 s and
  ``transparent_faults_1`` from 276.6 s to 226.8 s. In ``perf`` the
  analysers' share of these three went from 24%, 23% and 23% to 9%, 10%
  and 10%, and most of what is left is the bound checker
  (``dv/checkers/cmb_redundancy_analyzer_checker.sv``), whose assertions
  run in the analysers' scope. ``analyzer_ra_maps``, which gives its
  analyser a failing word in most cycles, went from 35.5 s to 37.6 s.
  ``dv/formal/equiv/analyzer_equiv.sby``, run by hand and not in CI, proves
  for types A, B and D that the analyser of cfcf2be and the new one agree
  in every output and register in every cycle after a common reset, under
  free inputs, by k-induction of depth 2, so for runs of any length.

Tried and not taken: the ``top`` build at ``-O2`` more than doubled its
processor time (2,246 s) and ran ``fault_free_marchc`` in 92.5 s against
93 s. Compiled with clang 19 it took 1,577 s to build and ran no faster. On a
scratch copy of the RTL, guarding the ring node's fail-summary logic with the
registers that start and finish the summary (a change with the same function)
made ``fault_free_marchc`` 5% and ``transparent_faults_1`` about 27% faster.
It is now part of the collar change above.

Keeping every task of the test module whole as well cut the ``top`` build to
539 s and the test module to 15 MB, but it is not taken. Kept whole, the
tasks' wait statements are numbered in another order, so processes that
wake in the same time step run in another order: ``random_programs_1`` drew
other random values from its second round on, and the combinational
coverage counts of 27 of 30 tests differed.

Measured runs
^^^^^^^^^^^^^

``.ci/run`` of commit f906c82 passed in a fresh clone with an empty HOME on
two cores (``taskset -c 6,7``) in 120 min 28 s, just over the 120 minutes at
which CI stops a run. The other six cores ran the group 0 sequencer's
layout with three and four threads and the gate-level top rows, at a load
average of 5 to 7. Since commit 472d4c1 below, the suite has gained the ECC
runs, the ternary CAMs and the fixes of release 1.3, with 77 more tests
and 17 more mutant rows, and the test stage's builds grew from 2,533 s to
3,663 s of processor time.

========================= ========= ============= ==================================
Stage                     Wall      Processor     Note
========================= ========= ============= ==================================
lint, elab and formal     631 s     1,194 s       every proof task passes
``make test COVERAGE=1``  5,413 s   10,728 s      builds 3,663 s, tests 6,981 s,
                                                  401 passed, 3 known failures,
                                                  116 of 982 compilations from
                                                  ccache
``make mutants``          1,176 s   2,346 s       86 rows pass and m89 is the
                                                  known survivor, 874 of 1,626
                                                  compilations from ccache
========================= ========= ============= ==================================

``.ci/run`` of commit 472d4c1, with the collar and analyser RTL and the
testbench changes above, passed in a fresh clone with an empty HOME on two
cores (``taskset -c 4,5``) in 75 min 54 s. The other six cores ran two
layouts, gate-level top-level tests, unit syntheses and other simulations at
a load average of 5 to 11, and the processes of other work that were pinned to
cores 4 and 5 ran at nice 19 in their autogroups. The stages' processor times
are higher than on a quiet machine: the same lint, elab and formal stage took
291 s of processor time on commit cfcf2be when the machine was idle, against
465 s here, so the wall times are an upper bound. The collar bench change
(85 s instead of about 460 s of build) and the coverage exclusion of the data
generator's constant function came after this run, and the BFMs' wait
statements were put back after it.

========================= ========= ============= ==================================
Stage                     Wall      Processor     Note
========================= ========= ============= ==================================
lint, elab and formal     550 s     465 s         all eleven proof tasks pass
``make test COVERAGE=1``  3,108 s   6,013 s       builds 2,533 s, tests 3,446 s,
                                                  327 passed, 100 of 746
                                                  compilations from ccache
``make mutants``          872 s     1,724 s       70 rows pass, 622 of 1,228
                                                  compilations from ccache
========================= ========= ============= ==================================

``.ci/run`` of commit 833fc3c in a fresh clone with an empty HOME, limited
to cores 2 to 7 with ``taskset``, passed in 65 min 13 s. The machine's other
two cores ran the same commit's two-core run, and other builds and tests ran
beside it on the same six cores, at a load average of about 14, so its
processor times are higher than on a quiet machine.

========================= ========= ============= ==================================
Stage                     Wall      Processor     Note
========================= ========= ============= ==================================
lint, elab and formal     283 s     330 s         all eleven proof tasks pass
``make test COVERAGE=1``  2,960 s   9,534 s       builds 2,393 s, tests 7,104 s,
                                                  327 passed, 90 of 696
                                                  compilations from ccache
``make mutants``          661 s     2,088 s       70 rows pass, 658 of 1,287
                                                  compilations from ccache
========================= ========= ============= ==================================

The two-core run of the same commit, on cores 0 and 1, passed in 108 min
55 s. Another two-core mutant run was pinned to the same cores for about an
hour of its test stage, which halved each test's share of a core, so the
wall times below are no fair figure. Its processor times add up to 11,334 s,
about 95 minutes on two free cores. Commit 3adbff3, before these changes,
took 105 min 2 s on two cores of a loaded machine.

========================= ========= ============= ==================================
Stage                     Wall      Processor     Note
========================= ========= ============= ==================================
lint, elab and formal     164 s     321 s         all eleven proof tasks pass
``make test COVERAGE=1``  5,375 s   9,082 s       327 passed
``make mutants``          990 s     1,931 s       70 rows pass
========================= ========= ============= ==================================


Fault coverage of the default programs
--------------------------------------

A March test sees a fault only if an operation sensitises it and a later read
observes the cell before a write hides it. The table gives our expectation for
the primitives of the memory models and the reason. The data is solid, so the
physical cell holds exactly the March value and inverted storage does not
change the analysis.

Transparent March C- has no compared read at all, because every read in it
is the first read of its element at its address. It therefore detects a
fault only through the signature, when the fault changes a word read in the
test pass against the prediction pass. In ``transparent_faults_1`` to ``_3``
(seed 1) the deceptive read-destructive faults on types A, B and F, the
two-read dynamic faults on all four types and the state coupling fault on
type C, whose aggressor sits in the same word, went undetected, as the model
predicted. Every other fault of those tests was detected. The table below
covers the ordinary programs only.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 54

   * - Primitive
     - March C-
     - Diagnosis
     - Why
   * - Stuck-at
     - yes
     - yes
     - Both programs read every cell as 0 and as 1.
   * - Transition (up or down)
     - yes
     - yes
     - Both write each cell 0 to 1 and 1 to 0 and read it afterwards.
   * - State coupling
     - yes
     - yes
     - March C- sensitises every aggressor state before and after the victim
       is read in both directions. The diagnosis sequence contains the same
       four read-write elements.
   * - Idempotent coupling
     - yes
     - yes
     - The up and down elements cover an aggressor on either side of the
       victim, and a read follows every transition.
   * - Read destructive
     - yes
     - yes
     - The flipped value is returned by the read that flips it.
   * - Deceptive read destructive
     - no
     - yes
     - The flipping read returns the correct value. March C- always writes
       the cell, or ends, before its next read. The diagnosis sequence reads
       ``r0 r0`` and ``r1 r1``, so the second read sees the flip.
   * - Two-read dynamic
     - no
     - yes
     - It needs two reads of one cell in consecutive cycles, which only the
       diagnosis sequence has.
   * - Address decoder
     - yes
     - yes
     - A wrong or extra word is written with the complement before the
       intended word is read.
   * - Retention
     - no
     - yes
     - March C- reads every cell within about 4N cycles of its last write,
       and the faults hold 8N. The diagnosis sequence waits ``PAUSE0``
       (set to 10N) before ``r0 r0`` and before ``r1 r1``.

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*.sby``. Every proof is unbounded, so
a pass holds for runs of any length. An undecided result fails the target
just like a counterexample. The properties are immediate assertions in the
formal harnesses, because Yosys reads no other form, and the scheduler's also
run as concurrent assertions in ``dv/checkers/cmb_scheduler_checker.sv``.

Scheduler
~~~~~~~~~

``cmb_scheduler_formal.sv`` drives the global window with free register
traffic (one access outstanding) and replaces the five controllers with
abstract ones that end a run whenever they like and honour an abort within
``ABORT_LIMIT`` cycles. With all 66 weights free, a bounded run of depth 10
did not finish in over an hour, so we split the work into ten tasks. Each
task assumes what the tasks above it in the table prove, and no task leans on
one that leans on it.

========== ============ =========================================================
Task       Method       What it proves
========== ============ =========================================================
control    abc pdr      locking, start and abort rules, register read-back, the
                        published result and the invariants that the other
                        tasks lean on
ledger     k-induction  the harness keeps one charge per controller, equal to
                        its demand while it runs and 0 otherwise, and the
                        charges move by the scheduler's launch and finish sums
headroom   k-induction  the headroom plus the charges always equals ``BUDGET``,
                        and a running controller keeps the demand it started
                        with
balance    abc pdr      the headroom plus the demand of the running controllers
                        always equals ``BUDGET``
budget     k-induction  the demand of the running controllers never exceeds
                        ``BUDGET``
reject     k-induction  a controller is rejected exactly when its own demand is
                        over ``BUDGET``
progress   k-induction  every launch decision starts exactly the controller that
                        the launch rules of the specification name, a
                        controller that could be launched is passed over at
                        most once for each lower-index controller, and a run
                        with nothing pending and nothing running ends in the
                        next cycle
weights    k-induction  the weights hold and read back what was written
pipeline   k-induction  in the cycle after summing, the first demand stage holds
                        the per-type sums and the largest weight of the weights
                        as written
values     k-induction  the demand registered at a start is the one that the
                        weights, ``COLLAR_EN`` and the sequential flag give
========== ============ =========================================================

In the tasks from control to progress, the demand pipeline (the per-type sums,
the largest weight and the flash sum and maximum) and the weight registers are
cut to free values, so every controller registers an arbitrary demand. That
covers every weight setting at once, and pipeline and values then show that
the registered demand is the right one. Properties proven on the cut design
also hold on the full one. The cut names the per-type sums and the largest
weight with a wildcard (``type_sum_reg*``), because flattening splits them
into one wire per group. Earlier runs named them without it and left them
uncut.

The headroom balance was the hard step. The scheduler keeps one headroom
register that a launch sum and a finish sum move, while the balance adds up
the running controllers' demands afresh in every cycle, so a solver has to
show two different adder trees equal. With the balance as one property,
yices, z3, bitwuzla and abc pdr were all undecided after 7 to 25 minutes. The
harness now keeps a ledger with one charge register per controller, which
moves by exactly the amounts that move the headroom, and the proof goes
through it in three short steps (ledger, headroom and balance). In small
experiments yices regrouped such sums at once but stalled on the carries of
the 17-bit headroom, and bitwuzla did the opposite. The ledger therefore runs
on yices and the later steps on bitwuzla, which also closes pipeline (yices
was still open on it after 10 minutes) and values.

The values task was undecided after 25 minutes while it compared the demand
with reference sums built from scratch. Pipeline now proves the first stage's
registers against the weights as written, with the reference summed at the
pipeline's 12 bits and in collar order, and values takes that as given, so it
only has to check the second stage.

The progress task follows the launch rules of the specification (section
*Launch timing*) with its own bookkeeping and no look at the scheduler's
pending set or headroom. It counts the setup cycles from the start write on
the register port, takes a controller as holding its demand from its start
pulse (the cycle after its launch decision) to the cycle after its done, and
stops the decisions at an abort. In each decision cycle it forms the
lowest-index pending controller that fits beside the held demand (parallel
mode) or the lowest pending one once nothing holds demand (series mode), and
proves that exactly that controller gets the next start pulse. Each
controller counts the decisions in which it could have been launched and was
not, and the count is proven to stay at or below the number of lower-index
controllers started in the run, so no controller that fits is passed over
more than four times. The run end is proven exactly: once nothing is pending
and nothing runs, ``SCHED_STATUS.done`` rises and ``bist_busy`` falls in the
next cycle, which is two cycles after the last ``ctrl_done``. The controllers
need no run-length bound for this, because the property is stated from the
last done. Both are unbounded. The task compares the demand with ``BUDGET``
less the held demand, because the harness's headroom balance then gives the
comparison almost at once. With the demand plus the held demand compared
with ``BUDGET``, yices was still open after 14 minutes, and with the
subtraction it was still open after 4 minutes, while bitwuzla closed the
task in 151 s of wall time on the shared machine.

A controller's running flag is cleared by its registered done
(``done_reg``) and not by ``finish``, which is that done gated with the
running flag itself. The two clears give the same flags only while a
registered done is never set for a controller that is not running. Control
proves this invariant (``done_only_running``), the other tasks assume it, and
the bound checker asserts it on the scheduler's registers in every
simulation. The harness already implied it through ``running_matches`` and
``ends_sampled``, and with the new clear the reject task closed at depth 1
in 28 s of processor time before the invariant was stated.

The configuration inputs are sampled in a flop before the weight sums, so
the harness assumes that they also hold in the cycle after any request on
the global window, besides while the scheduler is busy. The other windows
change them only through register writes, one access at a time, so this is
what the register space guarantees.

The same progress properties run in simulation as concurrent assertions
(``launch_as_specified``, ``launch_wait_bound`` and
``run_ends_after_last_done`` in the bound checker), with the demands taken
from the checker's own weight shadow.

A sequential group's demand is checked as a value that is at least every
enabled weight and equal to one of them, rather than against a second
maximum tree, because solvers find that form much easier.

Datalog buffer
~~~~~~~~~~~~~~

``cmb_diag_capture_formal.sv`` proves, by k-induction, that the datalog
buffer of group 0 (18 records) loses and duplicates nothing under the stall
policy. An abstract sequencer spends credits by the rule of "Buffer and
credits": a group of up to eight loggable reads may issue only if the credit
count covers it, and its reads reach the capture one at a time, any number
of cycles later. A register master reads ``DLOG_HEAD0`` and writes
``DLOG_POP``, one access at a time. The proof shows that:

* no record is dropped (``log_overflow`` stays 0),
* the credit count plus the reads in flight, the record stage and the buffer
  occupancy always equal the depth, so the credits bound the occupancy,
* every head read returns the oldest record not yet popped, or 0 when the
  buffer is empty, and a pop is refused exactly when the buffer is empty.

The payload is abstracted to a tag. Every failing loggable read carries its
sequence number in ``shadow_cycle[4:0]``, which lands in word 0 of its
record, and the rest of the record is left free. The buffer moves a record
as one word of its record store, so a tag that arrives in order, once and
unchanged stands for the whole record. Resume runs are outside the proof,
because they never stall and follow the drop policy.

Runtimes
~~~~~~~~

sby prints a processor time for each task, but the figure counts every
process that its call has finished since the task began. When the scheduler
tasks share one call, as under ``make formal``, the figures overlap and grow
with each task's end time, so they must not be added. In one shared call at
two jobs, with the earlier clear of the running flags, the ten figures added
up to 2,664 s while the last of them, which covers the whole call, was 338 s.

We therefore time each task in a call of its own (``sby -f
cmb_scheduler.sby <task>`` in ``dv/formal``), two calls at a time, as the
user plus system time of the call. Each figure includes the Yosys front end,
about 12 s per task. The runs were made on the shared eight-core machine at a
load average of 20 to 30, which stretches the wall times far more than the
processor times.

========== =========================== ========= ========= ======
Task       Engine                      Processor Wall time Result
========== =========================== ========= ========= ======
control    abc pdr                     59 s      149 s     pass
ledger     smtbmc yices, depth 1       16 s      46 s      pass
headroom   smtbmc bitwuzla, depth 1    55 s      131 s     pass
balance    abc pdr                     23 s      126 s     pass
budget     smtbmc yices, depth 1       24 s      108 s     pass
reject     smtbmc yices, depth 1       19 s      93 s      pass
progress   smtbmc bitwuzla, depth 1    21 s      113 s     pass
weights    smtbmc yices, depth 1       27 s      173 s     pass
pipeline   smtbmc bitwuzla, depth 1    31 s      218 s     pass
values     smtbmc bitwuzla, depth 1    22 s      134 s     pass
all ten                                297 s
========== =========================== ========= ========= ======

The whole scheduler proof, ``make formal
FORMAL_SBY=dv/formal/cmb_scheduler.sby FORMAL_JOBS=2``, passed every task in
320 s of processor time and 606 s of wall time under the same load.

Balance moved from bitwuzla to abc pdr, which cut it from 82 s to 23 s of
processor time. The balance follows within one cycle from the ledger's
properties, which the task assumes, and pdr settles that at the bit level in
two frames where bitwuzla needed about a minute. We tried pdr on two more
tasks. On headroom it was still in its fifth frame after 54 s of processor
time, where bitwuzla closes the task in 55 s, and pipeline, which keeps the
weights uncut, could not be written as an AIG because its model has
undefined bits. Roughly 120 s of the total is the front end, which every
task repeats.

The datalog proof took 52 s of wall time and 34 s of processor time in a
``make formal JOBS=8`` run at a load average of 22 to 31. It is a call of
its own with one task, so its figure is exact.

CI runs ``make formal`` whole, beside lint and elaboration, with as many sby
jobs as cores. In an earlier CI run on an otherwise idle eight-core machine,
before the progress task was added, the nine scheduler tasks took 130 s
together and the whole formal stage about 3 minutes.

Surviving mutants
~~~~~~~~~~~~~~~~~

A mutant of ``dv/mutants/mutants.tsv`` that no test can kill is either proved
equivalent to the clean RTL or listed in ``dv/mutants/known_survivors.txt``,
and at most two are waived. ``dv/mutants/proofs.txt`` names the proof of each
proved row. For such a row ``make mutants`` builds and simulates nothing: the
runner copies the clean ``rtl/`` to ``gold/`` and the mutated copy to
``gate/`` next to the proof file, runs the proof there and reports
``PROVED-EQUIVALENT`` only when every task of it passes within 600 s. A
counterexample, an error or the time limit fails the row, and so does a
proof that does not read the mutated file.

A reset-value mutant changes only the state after reset, so its proof is
sequential. The sby file elaborates the module that holds the line twice,
from ``gold/`` and from ``gate/``, for every parameter set that ``cmb_top``
uses, and joins the two copies in a miter (``miter -equiv``) that shares
their inputs and asserts that every output is equal. One reset cycle is
simulated (``sim -w``) to give both copies their reset state as the initial
state. Registers without a reset and undefined bits are left free, separately
in each copy. ABC's signal correspondence (``&scorr``) then merges the
registers that are equal in every reachable state, and abc pdr proves the
rest unbounded.

That miter was undecided after 10 to 15 minutes for m20, m25 and m42, so
their proofs state the relation between the two copies and check it by
1-induction (smtbmc). Each copy exposes every register as an output
(``expose -dff``), so the miter compares the whole state, and a techmap turns
the miter's check into an assumption in the first step and an assertion in
every later one. The copies therefore start from one free state and must
stay equal. That start covers the registers without a reset, which begin
equal in both copies, and every later reset, because the reset is just
another shared input.

A register that the mutant changes can differ between the copies while
nothing reads it, so it is left out of the exposed state. A small checker,
bound into the module in the proof file (``bind``), shows it instead
through a view that is zero while the register is dead:

====== ========================= ==========================================
Mutant Register                  Compared while
====== ========================= ==========================================
m20    ``next_pause_reg``        ``next_found_reg`` is set, because only a
                                 prefetch sets it and every prefetch loads
                                 the pause
m42    ``trial_rows_reg``        ``walking_reg`` is set, because the
                                 ``pass_end`` that starts a walk clears it
====== ========================= ==========================================

The m25 line is a case arm, so every register is compared, and the proof has
three tasks. The fetch port shows the arm only for an element index past 5
with the March C- program selected. The ``invariant`` task proves on the
clean sequencer from reset that the issue stage is idle unless the pass
control is in setup or run, and that outside idle a selected March C- program
leaves the slot map above element 5 clear. A prefetch takes the lowest slot,
so its index stays below 6. The invariant holds only because ``RUN_CFG`` is
locked whenever a start can arrive, so the task assumes that ``ctrl_start``
comes only while ``cfg_locked`` is set, and the ``scheduler`` task proves
that of ``cmb_scheduler``. That ``cmb_top`` wires these two outputs straight
through ``cmb_ram_group`` to every sequencer was read in the RTL, not proved.
The ``equal`` task is the two-copy induction with the
invariant assumed of the clean copy only, since assuming it of the mutated
copy could hide a state in which that copy breaks it. It runs for group 0
only, because ``GROUP`` sets only the fail bit width and the collar tables,
and neither reaches the table or the fetch path. Its miter checks each
compared port on its own, so that the solver can substitute the equal
registers, and Bitwuzla closes the induction step in about a minute.

The generate-condition and width-check mutants (m28, m29, m59) share
``cmb_top_netlist.ys``. It
elaborates ``cmb_top`` at its default parameters with the four
``cmb_ram_group`` instances in it and every other module as a black box.
``expose -evert`` turns each box's inputs into outputs and its outputs into
shared inputs, so the Yosys equivalence passes (``equiv_make``,
``equiv_simple``, ``equiv_induct``) check every connection to every box, and
a text dump of the boxes with their types and parameters must match as well.
We tried eqy on this scope first, but its partitioner had not finished after
ten minutes on the 4,352-bit buses.

To show that the proofs can fail, we ran the same files against four
mutants that are not equivalent, from a scratch table outside the
repository. A top-level chain input tied low and a changed ``MEM_TYPE`` on
one analyser were both rejected by ``cmb_top_netlist.ys``. The killed row
m21 was rejected by ``m23.sby``, and a changed reset value of the flash
controller's held fail flag (which ``ctrl_fail`` shows at once) by
``m34.sby``. Both sby proofs failed with a counterexample. The netlist
proof left the chain input's equivalences unproven, and for the
``MEM_TYPE`` change it stopped earlier, because the analyser's exposed ports
no longer match in width.

The wall times of m23 to m34 below come from one run of the mutant runner
over them, three proofs at a time, on the shared machine (load average 20 to
30), and those of m53 and m59 from later runs of the runner. m53 is the flash
collar's pulse flop, which reaches the pins only while the test flop is set.
Its proof was also run against a changed reset value of the test flop and
failed with a counterexample.

The induction proofs were run the same way against six mutants that are not
equivalent. ``m20.sby`` rejected a reset value of 1 for ``next_found_reg``
and a prefetch that loads the pause from ``PAUSE0`` instead of the selected
pause. ``m42.sby`` rejected a reset value of 1 for ``walking_reg`` and a
final row count taken from the trial column count. ``m25.sby`` rejected a
changed arm for element 5, which every March C- run fetches, and with its
``invariant`` task pointed at the mutated copy it rejected a ``RUN_CFG``
lock that ignores the run's own busy flag. In every case the induction step
failed, and the runner reported the row as not proved.

The wall times of m20, m25 and m42 come from one run of the runner over the
three rows, two proofs at a time (load average 17 to 19).

m60 makes the analyser's eight-bit count add 2 with every bit, and eight
of those wrap the 4-bit sum back to itself. ``m60.ys`` elaborates the
analyser for types A, B and D in turn and matches the two copies register by
register with ``equiv_make``, ``equiv_simple`` and ``equiv_induct``. The same
file rejected a copy whose count adds the inverted bits instead.

m62 is the same fault in the transparent element descriptor
(``cmb_seq_element``). Its read count adds 2 with each of the eight
operations, and the extra 16 wraps the 4-bit count back to the true one. The
module is combinational, so ``m62.sby`` joins the two copies in a miter
without a reset cycle and abc pdr proves every output equal. The same file
rejected a copy whose read decode admits the operation at ``op_count`` and
one whose count adds 2 with every operation that is not a read, each with a
counterexample.

m72 sets the grade output of a compare line whose type holds no codewords.
``cmb_ram_group`` feeds that output only to the collars of the same type, and
a collar of type C, E, F or G never reads it. ``m72.sby`` joins one compare
line to one collar of its type in a small wrapper of its own, with every
other port free, for each of the four types, and proves the two copies equal
by the 1-induction of m25, one check a compared port. That the group wires
the output to nothing else was read in the RTL, not proved. The same file
rejected a copy whose compare line inverts its expected word, with a failed
induction step in all four tasks.

m86 widens the zero fill at the top of the datalog window by ``FAIL_WORDS``
bits. The concatenation is then wider than the 256-bit window, and the
assignment drops exactly those zeros. ``m86.ys`` elaborates the capture of
each group with the collar count and buffer depth that ``cmb_ram_group``
gives it, maps the record buffer to flops and matches the two copies register
by register, as ``m60.ys`` does. The same file rejected a copy whose window
sets the lowest of its 28 spare bits. For group 2, eqy with a ``sat`` strategy of depth 5
also proved the two copies equal, outside the runner, in 465 s of one core.

m95 starts the pass control's table of analyser collars at all ones, so
``walk_collars_reg`` also takes the collars without an analyser.
``cmb_ram_group`` ties the busy line of every such collar low, so those bits
are never read. ``m95.sby`` wraps ``cmb_seq_pass`` with the busy lines tied
the same way, for every group at the collar count that ``cmb_top`` gives it,
and proves by the 1-induction of m20 that every other register and every
output stay equal, with ``walk_collars_reg`` compared only on the analyser
collars. The same file rejected a copy whose walk set ignores
``run_analysis_reg`` and one whose table is all zeros, and the m95 copy with
the busy lines left free, each in every group with an analyser.

m98 lets the arbiter's answer in reset take the repair window's done while
another window is selected. The repair controller answers exactly two cycles
after its valid and resets on the same retimed ``rst_n``, so that done only
comes while the arbiter waits on the repair window. ``m98.sby`` joins the
arbiter and the repair controller as ``cmb_top`` does, with the other six
windows free. Its ``invariant`` task proves from reset that a valid, request
or done of the repair window comes only while the arbiter waits on that
window, with the watchdog at 0, 1 or 2, and its ``equal`` task is the
two-copy induction of m25 with that invariant assumed of the clean copy. prep
drops the unread top byte of the repair controller's write data register,
which the exposed register then shows as x, so ``setundef`` ties those bits
to 0 in both copies. The same file rejected a copy that takes every window's
answer in reset, one that also passes window 0's answer on, and the m98 copy
without the invariant.

====== ===================================== ========= ==========================
Mutant Proof                                 Wall time Result
====== ===================================== ========= ==========================
m23    ``m23.sby``, groups 0 to 3            48 s      proved equivalent
m28    ``cmb_top_netlist.ys``                43 s      proved equivalent
m29    ``cmb_top_netlist.ys``                46 s      proved equivalent
m34    ``m34.sby``                           234 s     proved equivalent
m53    ``m53.sby``                           1 s       proved equivalent
m59    ``cmb_top_netlist.ys``                27 s      proved equivalent
m20    ``m20.sby``, groups 0 to 3            17 s      proved equivalent
m25    ``m25.sby``, three tasks, group 0     142 s     proved equivalent
m42    ``m42.sby``, types A, B and D         69 s      proved equivalent
m60    ``m60.ys``, types A, B and D          190 s     proved equivalent
m62    ``m62.sby``                           1 s       proved equivalent
m72    ``m72.sby``, types C, E, F and G      5 s       proved equivalent
m86    ``m86.ys``, groups 0 to 3             37 s      proved equivalent
m95    ``m95.sby``, groups 0 to 3            7 s       proved equivalent
m98    ``m98.sby``, two tasks                3 s       proved equivalent
====== ===================================== ========= ==========================

Redundancy analyser
-------------------

The analyser has its own testbench in ``dv/unit/analyzer``. It plays the
collar and the sequencer: a failing word sits in the compare register for one
cycle, its physical row follows one cycle later on the shadow, and
``pass_end`` comes two cycles after the last compare. Between words the row
and the bits carry random noise, and so do the row and bank bits above the
type's own, so a word paired with the wrong row shows up at once.

========================= =====================================================
Test                      What it checks
========================= =====================================================
``analyzer_directed``     Each of rules 1 to 8, the worked example and its
                          walk variant, a full list, a defective spare row and
                          column, one cell row read three times in a row on a
                          mux-4 memory, lists first covered by CRCR and by
                          CCRR, a list that no order covers (the walk must take
                          25 cycles), the pending flag and a run without
                          analysis
``analyzer_reset``        Reset in the middle of a pass and of the walk, and a
                          ``run_start`` in the first cycle after reset
``analyzer_*wide``        Top bank, row and I/O on types A, B and D
``analyzer_ra_maps``      The redundancy-analysis figure below
========================= =====================================================

For the figure, ``dv/ra/ra_maps.py`` draws 2,000 type B maps from seed 2026:
single cells, full word lines, full bit lines or whole I/Os, small clusters,
maps with applied spares and stuck cells inside them, and heavy maps that are
mostly unrepairable. Stuck cells are put only in applied spares, because the
cells of a free spare are unknown to the solver and the analyser alike.
``dv/ra/ra_solver.py`` decides each map exhaustively. It takes the failing
points as a test sees them through the applied spares. A point seen through an
applied spare row needs a new column, one seen through an applied column needs
a new row, and one where two applied spares cross makes the map unrepairable.
The solver then tries every set of new columns up to the free ones and checks
whether the rows left over fit the free rows. The maps and verdicts are
committed in ``dv/tests/cases/ra_maps.txt``, and ``make ra`` writes them again
and stops if they differ before it runs the test.

The testbench turns each map into the reads of March C- elements 1 to 5 in
issue order, row-fast, up and down. A stuck-at-1 cell fails the r0 reads of
elements 1, 3 and 5 and a stuck-at-0 cell the r1 reads of elements 2 and 4.
When the analyser calls a map repaired, the testbench loads its result as the
repair register and checks that no cell a read can reach is still stuck,
spare cells included, and that the applied spares are kept. Every miss is
printed with its map. The test fails below 98% or when any map that the
solver finds unrepairable is called repaired.

========================================== ==================
Result (seed 1)                            Maps
========================================== ==================
Repairable by the solver, repaired         1,243 of 1,243
Unrepairable by the solver, marked         757 of 757
========================================== ==================

Gate-level checks
-----------------

The whole-block netlist of ``make synth`` (775,985 ASAP7 RVT cells,
synthesized from the RTL of commit fd9c11e, with the retimed warm reset and
the held flash banks) is simulated
with the PDK's typical-corner cell models and no timing, because Icarus and
Verilator both skip the models' specify blocks. Every flop starts unknown in
Icarus and at a random value in Verilator.

``make gate GATE_UNIT=cmb_top`` runs the reset check of ``dv/gate/gate_tb.py``
on this netlist in Icarus. The testbench holds every input at 0 and
``rst_n``, ``por_n`` and ``trst_n`` low for two TCK cycles (18 ``clk``
cycles), releases the three resets together and runs eight more TCK cycles.
Every bit of the 32 outputs is checked at the end of reset and after each
idle cycle. The run is made once with ``fuse_autoload`` low and once high
(``+fuse_autoload=1``), and both passed with every output known, so
``cmb_top`` needs no row in ``dv/gate/unknown_outputs.tsv``. The memory and
flash outputs follow their functional inputs in reset, which are held at 0
here. The Icarus build took 190 s and 6.9 GB beside a test run. The
netlists of commit d48c17e (742,471 cells, a build of 107 s and 7.0 GB),
of commit c7eb35e (707,355 cells, a build of 103 s and 6.6 GB) and
of the release RTL (575,213 cells, commit 4f7c193, 2 minutes and 5.4 GB)
had passed the same two runs.

The top-level testbench did not build in Verilator on the whole-block
netlist of the release RTL, and it has not been tried on the larger one. With Verilator's default inlining the build failed with
``std::bad_alloc`` at 9.7 GB after 28 minutes, and with every cell kept a
module of its own it stayed in one Verilator pass at 5.8 GB for more than
20 minutes. ``make gate-top`` therefore builds the testbench with the
netlists of a few unit types in place of their RTL, one row of
``dv/gate/tests.txt`` at a time, with the cells inlined into each unit
netlist. The six rows together put every unit type of ``syn/units.tsv`` into
a top-level test as a netlist. On the RTL of commit d48c17e, with ECC runs,
the collars_g0, group0 and collars_g23 rows ran with one ECC test added to
each (``ecc_type_a_slices``, ``ecc_group0_sequential`` and
``ecc_single_bit``), and all eight of their tests passed with seed 1. The
groups23 and access rows then passed their two tests each on the same RTL
(commits 2adab40 and 711e56b). The flash_repair row's tests passed on netlists of commit 0b2a41a,
whose units are unchanged since. The builds and results are in the gate-level section of
``doc/implementation.rst``.

The unit netlists of ``make pnr`` get the same reset check. It passed on
every routed netlist of the layout table in ``doc/implementation.rst``, and
on the synthesized netlists (``GATE_STAGE=1_2_yosys``) of the APB slave, the
group 0 sequencer and the TAP register interface. The sequencer's issue shadow fields and the TAP
register interface's request fields are not reset and may stay unknown while
``shadow_valid`` or ``m_reg_valid`` is low (``dv/gate/unknown_outputs.tsv``).
The scheduler's running flags are cleared by the registered done instead of
a term gated by the flags themselves, which an earlier netlist from the
flow's synthesis had turned into ``Q & ~Q`` in the reset cycle, so that
``sched_abort_early`` went unknown in Icarus. On the flow's synthesized
netlist of that RTL (``make gate GATE_UNIT=scheduler
GATE_STAGE=1_2_yosys``) the reset check, ``sched_unit`` and
``sched_abort_early`` pass. A netlist of the old RTL made the same way with
the current Yosys also passed, so the old failure was not reproduced here.
``pending_reg`` is now cleared by the registered start (``ctrl_start``),
which masks the launched controller for that one cycle, so the launch choice
sees the same pending set as before. The routed netlist of that change
(commit a16bf94, in the layout table of ``doc/implementation.rst``) passed
the reset check, ``sched_unit`` and ``sched_abort_early`` under ``make gate
GATE_UNIT=scheduler``.

Not yet covered
---------------

The datalog tests run their logging runs on APB, because the credit model
needs the cycle of each pop and the TAP driver does not show it. The one
exception, ``diag_tap_drain``, drains the datalog through the TAP alone and
checks every record, the order and the count, but takes the stalls from the
pins instead of predicting them. No test breaks the flash bank protocol on
purpose to show that the bank model reports it. The longest pause (2^24 - 1
cycles) is measured in CI by the unit test ``flash_pause_max``, which took
272 to 365 s with coverage in the CI runs. The same pause through the whole
chip, ``flash_top_pause_max``, is in ``dv/tests_long.txt``, which ``make test-long``
runs outside CI. It has passed once, on commit 7fcb678. No test holds a pulse of
2^24 - 1 cycles. The ``syndrome_range`` test breaks a bit line over 32
words, not the 1,024 of a whole type B bit line, because each range piece is
one more run. Every test has been run with its listed seed only.
