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
produce ``STATUS``, ``EXEC_STATUS``, ``DIAGNOSIS`` and ``SIGNATURE``, the
sequencer's ``SEQ_STATUS``, the three maps, the cycle count, the datalog
records and the March syndromes. Whether a fault is caught therefore follows
from the read data, and the coverage table below says what the tests require
of it.

Redundancy analysis has its result type in the model but no prediction yet.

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
timeout, and reads dropped at an abort.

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
counts those cycles and the test compares the count with ``DLOG_STALLS``.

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
     - Model scrambling, bit lines and inverted cells against the worked example and the testbench helpers on every instance. Default program summaries, the MISR step, ``ID`` and the reset ``PROG_SUMMARY``.
     - model independence
     - passes
   * - ``marchc_c_tap``
     - March C- on one type C collar, every access through the TAP, against the scoreboard. ``IDCODE``.
     - TAP to memory path
     - passes
   * - ``fault_free_marchc``, ``fault_free_diagnosis``
     - One collar of every type (A to G) under each default program, the sequencers of groups 0, 2 and 3 running together. No failure, every register and signature equal to the model, no datalog record and no stall.
     - fault-free memory never fails, finding 10
     - passes; the ``_log`` variant of the diagnosis test, which also reads the datalog, fails because the diagnosis capture is not built (listed known failure)
   * - ``faults_marchc``, ``faults_diagnosis``
     - One fault primitive per instance on types B, C, E and G. Detection follows the coverage table, and ``DIAGNOSIS``, ``EXEC_STATUS``, the signatures and (for diagnosis) every datalog record and ``DLOG_STALLS`` equal the model.
     - fault coverage, datalog contents
     - passes; the ``_log`` variant of the diagnosis test, which also reads the datalog, fails because the diagnosis capture is not built (listed known failure)
   * - ``fault_free_marchc_tap``
     - ``fault_free_marchc`` with every register access made through the TAP.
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
     - Parallel March C- on group 0 with faults in A bank 2 and B row 1000. Both collars fail, and each pass spans exactly ``10 * N`` cycles at the pins.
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
   * - ``flash_top_model_check``
     - The flash model alone reproduces both timing examples of the specification, the abort example (release at 158, and at 107 for a pulse that rises at ``a + 1``) and the hand-written failure of every fault case.
     - model independence
     - passes
   * - ``flash_top_pulse_widths``
     - Three runs on both banks with program pulses of 1, 2 and 37 cycles, erase pulses of 1, 2 and 1,000 and pauses of 1, 2 and 1,000. Every width and pause is measured at the pins and printed on a ``RESULT flash pulse`` line.
     - pulse and pause counts
     - passes
   * - ``flash_top_pause_max``
     - The same program with a pause of 2^24 - 1 cycles (about 37 ms at 450 MHz). The whole chip is simulated through the pause, which takes most of an hour, so the test has a timeout of two hours.
     - longest pause
     - not yet run to the end; the same program passes with pauses of 1, 2 and 1,000
   * - ``flash_top_example_program``, ``flash_top_example_erase``
     - The program-verify and erase-verify examples of the specification, cycle by cycle at the pins, with the bank parameters of the examples.
     - timing rules
     - passes
   * - ``flash_top_endurance``
     - ERASE with verify, PROGRAM all zeros with verify and LOOP 3 on both banks with different busy timing. Endurance 4, 32 program and 4 erase pulses a bank.
     - loops, endurance counter
     - passes
   * - ``flash_top_faults``
     - Each fault of the bank model under the program that targets it, alternating banks, and five stuck bits over both banks for the log overflow, two of them compared in the same cycle.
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

The status is that of ``make test`` on the integrated design. The diagnosis
tests run with ``+no_datalog``, which skips the datalog check and says so in
the log, and their ``_log`` variants keep the check and are listed in
``dv/known_failures.txt`` until the diagnosis capture lands.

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
  (``faults_diagnosis_log``, which fails until the diagnosis capture lands).
* Each reset alone in mid-run, and a transfer right after it.

Fault coverage of the default programs
--------------------------------------

A March test sees a fault only if an operation sensitises it and a later read
observes the cell before a write hides it. The table gives our expectation for
the primitives of the memory models and the reason. The data is solid, so the
physical cell holds exactly the March value and inverted storage does not
change the analysis.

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

Not yet covered
---------------

The datalog drop policy, resume, syndromes beyond the model's collection,
redundancy analysis, repair and a RAM sequencer abort have no top-level test
yet. The flash bank model's own protocol checks are not exercised by a test
that breaks the protocol on purpose.

The rules that a second look at the plan added for units that are not built
yet have planned tests:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Planned test
     - What it will check
   * - ``repair_defective_spare``
     - A type B fault in row 100 is repaired by spare row 0, and a stuck cell
       at I/O 7 of that spare then fails the rerun. The analyser allocates a
       spare column at I/O 7, or marks the memory unrepairable when none is
       free, and never masks the failure as covered.
   * - ``syndrome_range``
     - A broken bit line in a type B memory fails 1,024 words. Runs over
       shrinking syndrome address ranges give every failing word its
       syndrome, and a range that still overflows sets the overflow flag.
