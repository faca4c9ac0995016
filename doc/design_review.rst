=============
Design review
=============

The plan was worked through by reviewers who had no part in it and were given
only the requirements and the plan. They ran concrete cases through it step by
step and reported only faults they could show. A second look at the plan
added cases 19 to 24, and the two protocol models added cases 25 to 31. The
specification carries the fixes of cases 1 to 31. Case 32 is a fault of the
RTL against a rule that the specification already had. The plan for the later
work (transparent runs and ECC) was reviewed in the same way. Cases 33 and 34
concern transparent runs, and cases 35 to 38 ECC runs. The plan for the
ternary CAM was reviewed the same way again, which gave cases 39 to 41.
Cases 42 to 47 are faults of release 1.3 against rules that the
specification already had, each shown with a concrete case.

The last column names the test, proof or run that covers the case. Every
named test is in ``dv/tests.txt`` and runs in CI, and so do the proofs of
``make formal``. The Murphi models in ``model/`` run under ``make model``,
and ``make synth`` and ``make pnr`` run outside CI as well.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A parallel run of group 0 counts one box over every shape. Type A gets
       an idle slot for each row above 511, and counting at A's shape leaves
       rows 512 to 1023 of type B untested while every collar reports pass.
     - serious
     - A parallel run takes one memory type at a time.
     - ``parallel_group0_faults``
   * - 2
     - After a START through the TAP, a ``rst_n`` pulse lets the request run
       again, and a ``trst_n`` after an odd number of accesses invents one.
     - serious
     - Four-phase level handshake with idle reset values, busy capture and
       rescan.
     - ``access_clk_reset``, ``access_trst_stopped``, ``reset_rst_mid_run``, ``reset_trst_mid_run``, ``tap_back_to_back``
   * - 3
     - A warm ``rst_n`` clears soft repair under functional traffic.
     - serious
     - Repair state resets only on ``por_n``.
     - ``repair_warm_reset``, ``repair_resets``
   * - 4
     - A power-on start is accepted while the fuse autoload is still running.
     - serious
     - Start, apply and RESOURCE writes are refused while the repair
       controller is busy.
     - ``repair_autoload_fused``, ``repair_fuse_transfer``,
       ``sched_repair_busy``
   * - 5
     - After a diagnosis run with drops, the analyser's repair is applied and
       the resume replay reads the spares, so the rest of the log never
       appears.
     - serious
     - A result stays pending until an explicit APPLY, and apply-at-end has
       no effect in a logging run. A replay does not feed the analysers, and
       ``DLOG_STATUS[12]`` flags a replay on a changed repair state.
     - ``repair_maps_b`` (pending until APPLY), ``repair_apply_at_end`` (no
       apply in a logging run), ``diag_resume_after_repair`` (the change
       flag) and ``diag_resume_replay_analysis`` (a replay with analysis
       enabled, which reads a failing row that the original run did not
       see, leaves the analyser view, the pending flag and the repair
       register as the original run left them)
   * - 6
     - Records c1 to c32 fill the buffer, c33 to c35 drop, a pop frees space,
       c36 to c40 are logged, and resume suppresses all of them.
     - serious
     - After the first drop every later record of the pass is dropped.
     - ``model/credit.m``, ``diag_drop_resume``
   * - 7
     - The datalog has only physical coordinates, and the logical address is
       known only in the collars.
     - serious
     - The diagnosis capture holds a scrambler for each type of its group.
     - ``faults_diagnosis_log``, ``diag_bitmap``
   * - 8
     - STATUS bits cross one by one, so done can be captured without fail.
     - serious
     - The summary crosses as one snapshot under the handshake.
     - ``status_failing_run``, ``access_status``, ``access_status_reset``
   * - 9
     - The analyser's one-cycle loop estimates 2.65 ns against 2.222 ns.
     - serious
     - A state-free first stage, then a one-cycle decision stage.
     - ``make pnr PNR_UNIT=analyzer_a``, whose routed type A analyser has
       +525.9 ps of setup slack at the slow corner on commit 2971602
       (+289.1 ps before the analyser evaluated its idle logic only when it
       has work). ``make synth`` of commit 7c8020f, before the allocation
       stage moved to its own module, has its worst clk path at +507.9 ps
       before placement
   * - 10
     - 32 records of 208 bits exceed the flop-array limit.
     - serious
     - Depth per group is its deepest latency plus 8 plus 2.
     - ``model/credit.m`` (no-stall bound), ``diag_no_stall``
   * - 11
     - Three cells of one I/O in one row of a mux-4 memory make the row
       must-repair, and a repairable map is called unrepairable.
     - minor
     - Fault list keyed by physical row and I/O, repeats merged.
     - ``repair_maps_d`` (collar 1)
   * - 12
     - Collar enables can change while a controller is pending, and launching
       several controllers in one cycle chains five adders.
     - minor
     - Demand registered at start, configuration locked, one launch a cycle.
     - ``sched_unit``, ``sched_abort_early``, the scheduler checker's budget
       assertion, and the control, headroom, balance and budget tasks of
       ``dv/formal/cmb_scheduler.sby``, all proven unbounded under
       ``make formal``
   * - 13
     - Ring reads cannot choose a collar during a run.
     - minor
     - SELECT updates are allowed during a run.
     - ``ring_mid_run``, ``seq0_ring`` to ``seq3_ring``
   * - 14
     - An abort in the first cycle of an erase pulse, or a pulse of one cycle,
       lets a command into a busy bank.
     - minor
     - Busy is treated as high for a fixed window after every command and
       pulse edge.
     - ``flash_pulse_width`` (unit) and ``flash_top_pulse_widths`` with
       pulses of one cycle, ``flash_abort`` (unit) and ``flash_top_abort``
       with aborts inside a pulse and in the busy wait after it, and
       ``flash_top_abort_first_cycle`` with aborts from two cycles before to
       one cycle after the first high cycle of an erase and a program pulse
       on each bank, also with pulses of one cycle, all with the
       no-command-while-busy assertions on
   * - 15
     - Reads past the 64th set no syndrome bit, silently.
     - minor
     - A syndrome-truncated status bit.
     - ``syndrome_truncation``
   * - 16
     - APB hangs while ``rst_n`` is asserted.
     - minor
     - Every transfer in reset completes with ``pslverr``, and so does an
       access phase without a setup phase.
     - ``access_apb``, ``apb_reset_window``
   * - 17
     - The test bus carries no repeat index.
     - minor
     - The bus carries it.
     - ``ring_mid_run``
   * - 18
     - A retention pause is limited to 37 ms.
     - minor
     - A pure-pause element repeats the 24-bit pause, with a 34-bit test
       cycle.
     - ``pause_repeat16``, ``seq0_pause`` to ``seq3_pause``
   * - 19
     - A scan that reported busy still issues its access at Update-DR if the
       earlier access finished during the shift, so a rescanned pop runs
       twice.
     - serious
     - The busy value captured at Capture-DR is latched, and a scan that saw
       busy issues nothing.
     - ``model/regaccess.m``, ``access_reg_access``
   * - 20
     - With TCK stopped, the TCK-side request flop keeps its level across
       ``trst_n`` and ``rst_n``, so an access is invented at power-on or
       replayed after a warm reset.
     - serious
     - The ``clk`` side arms only after seeing the request low and answers an
       unarmed request with an error.
     - ``model/regaccess.m``, ``access_trst_stopped``, ``access_stranded_reset``
   * - 21
     - Five TCKs with TMS high from Shift-DR pass Update-DR and issue a
       corrupt access.
     - serious
     - The request is held until Run-Test/Idle, Capture-DR or Capture-IR and
       discarded at Test-Logic-Reset.
     - ``model/regaccess.m``, ``access_tap_reset``, ``tap_reset_in_shift``
   * - 22
     - A controller rejected for its demand, or a flash run that timed out,
       leaves ``bist_done`` high and ``bist_fail`` low.
     - serious
     - ``bist_fail`` includes every rejected, timed-out or aborted
       controller.
     - ``sched_unit``, ``sched_outcomes``, ``flash_top_timeout``
   * - 23
     - A failure inside an applied spare is masked as covered, so the memory
       fails forever and is never marked unrepairable.
     - serious
     - Only spares allocated in this run are masked. A failure in an applied
       spare needs a spare of the other kind, or marks the memory
       unrepairable.
     - ``repair_defective_spare``
   * - 24
     - A broken bit line fails 1,024 words, and only the first eight can ever
       get a March syndrome.
     - minor
     - A programmable address range limits which words take a syndrome
       entry.
     - ``syndrome_range``
   * - 25
     - ``rst_n`` clears the acknowledge, so one request is answered twice and
       a later access runs after it was reported failed.
     - serious
     - ``rst_n`` clears only the armed flag.
     - ``model/regaccess.m``, ``access_ack_reset``
   * - 26
     - Test-Logic-Reset lowers the request, so the abandoned access runs while
       the request register is rewritten.
     - serious
     - A TCK-side reset leaves the request alone and discards the result.
     - ``model/regaccess.m``, ``access_abandon``
   * - 27
     - ``rst_n`` resets the request synchronizer, so a stranded request runs
       again.
     - serious
     - The synchronizers reset on ``por_n`` only.
     - ``model/regaccess.m``, ``access_stranded_reset``
   * - 28
     - ``rst_n`` clears the snapshot register while the TCK side copies it.
     - minor
     - ``rst_n`` does not reset the result and snapshot registers.
     - ``model/regaccess.m``, ``access_status_reset``
   * - 29
     - Dropping only while the buffer is full leaves a gap that resume cannot
       fill.
     - serious
     - Drop every later record of the pass after the first drop.
     - ``model/credit.m``, ``diag_drop_resume``
   * - 30
     - Resume that suppresses only cycles below the resume cycle logs it
       twice.
     - minor
     - Suppress up to and including the resume cycle.
     - ``model/credit.m``, ``diag_drop_resume``
   * - 31
     - A passing result that keeps its credit until a pop stalls a fault-free
       run.
     - serious
     - A passing result returns its credit in its capture cycle.
     - ``model/credit.m``, ``diag_no_stall``, ``fault_free_diagnosis_log``
   * - 32
     - A RESOURCE write reaches the repair register one cycle after its ring
       update. A run whose collar goes into test in the cycle after the
       update shows the old repair on ``mem_repair`` at ``run_start`` and the
       new one a cycle later, although the register must not change during a
       run.
     - minor
     - The write lands in the repair register in its update cycle.
     - ``release_ring_write_at_start``, which starts the run at each cycle
       from three before to three after the update and once 120 cycles
       ahead of it, and the ring node checker, whose assertion allows a
       RESOURCE write only in an update cycle with the collar out of test
   * - 33
     - A transparent program checked only on its last write lets the
       contents end complemented. In ⇑(r0,w1) ⇑(r0,w0) the second element
       takes its base from the complemented word and writes it back, so
       every word ends inverted while both passes agree. ⇑(r0,w1) with two
       repeats does the same.
     - serious
     - The program summary tracks the polarity left by writes in program
       order with repeats. Every read must expect it, a repeated element
       must return to its entry polarity, the program must end at 0, and a
       masked operation, a diagnosis element or an element that starts with
       a write is refused. A refused run writes nothing and every enabled
       collar reads invalid.
     - ``transparent_programs``, ``seq0_transparent_invalid`` to
       ``seq3_transparent_invalid``, ``seq_dedicated_transparent_invalid``
   * - 34
     - A transparent write takes its data from the read of the same address,
       which reaches the collar 3 + I + O cycles after it issued, so a type A
       (r0,w1) element needs at least 7 cycles per address and cannot meet
       k x N + 6. Reading the next addresses ahead would put a neighbour's
       read between this address's read and write and hide coupling faults.
     - minor
     - Ordinary elements keep k x N + 6. The specification gives the
       transparent element's cycle count, ``(k + max(0, 3 + I + O - j)) x N``
       slots, and the README lists the gap as a limitation.
     - ``transparent_timing_a`` (7 x 16,384 + 6 cycles on type A),
       ``seq0_transparent_timing``, ``seq1_transparent_timing``,
       ``element_timing_a``
   * - 35
     - A transparent ECC run of March C- on a fault-free type B memory of
       valid codewords C grades every first read. Element 2 reads ~C first
       at each address, and its syndrome H·~C = H·C XOR H·1 = 8'hFF is
       neither zero nor a column, so 2N latent errors a slice are counted.
     - serious
     - The first read's syndrome is taken from the base (read word XOR its
       polarity, the word as found), and only the first reads of repeat 0
       of the first element with reads in the test pass are graded
       (``tb_grade``). A latent error counts in the ECC register with its
       own flag and leaves the contents as found.
     - ``ecc_transparent_latent``, ``ecc_field_latent_a``,
       ``ecc_field_latent_b``, ``seq0_ecc_grade`` to ``seq3_ecc_grade``,
       ``collar_ecc``
   * - 36
     - Raw and ECC elements mixed in one program fail a fault-free memory.
       After ⇕(w0) ⇑(r0,w1) raw, an ECC ⇑(r1,w0) expects enc(all ones) =
       8'h00 where the raw w1 left check bits 8'hFF, and every address
       fails.
     - serious
     - ECC is a setting of the whole run (``RUN_CFG[9]``). A masked
       operation makes an ECC run invalid for every collar, and types C,
       E, F and G are invalid in it.
     - ``ecc_marchc_backgrounds_1`` and ``_2`` (every background on types
       A, B and D, fault-free), ``ecc_group0_parallel``,
       ``ecc_group0_sequential``, ``ecc_masked_invalid``,
       ``seq0_ecc_invalid`` to ``seq3_ecc_invalid``
   * - 37
     - A corrected read counted as passing returns its credit at its result
       and again when its record is popped. After 18 corrected records the
       credit count still shows room, and the next record meets a full
       buffer under the stall policy.
     - serious
     - The fail line keeps its meaning (any error bit) for the datalog and
       the credits, and the uncorrectable flag returns on a line of its
       own, ``fail_uncorrectable``, which decides the run's outcome.
     - ``ecc_field_stall_log`` (stuck I/O on type B under the stall policy,
       every record equal to the model's), the datalog no-loss proof of
       ``make formal``
   * - 38
     - Regenerating the expected word and then encoding its check bits in
       the compare cycle puts about 17 logic levels and, on type D, the
       array access in one 2.222 ns cycle, and an added stage would break
       k x N + 6 on type A.
     - serious
     - The compare line encodes the expected check bits one stage early
       from the descriptor it already holds and carries 8 bits a slice, so
       the compare cycle adds only the two-or-more reduction.
     - ``make synth-units`` of the type A and type D collars and compare
       lines with ECC, ``make synth``, ``make pnr PNR_UNIT=collar_g0_a``,
       ``ecc_element_timing_a`` (3 x 16,384 + 6 cycles)
   * - 39
     - All 256 entries hold exact 0 in a fault-free TCAM. ⇑(s0,w1) in
       stride 1 searches entry 2 while entry 1 still holds 0, so the TCAM
       returns index 1 against an expected 2. Complement order, ⇓(s0,w1),
       ⇓(w1,s1) over an array already at 1, inverted rows in the
       scrambling table and a multi-hit expectation taken from the sweep's
       last address fail the same way.
     - serious
     - Hit searches are valid on type H only in linear order with one
       repeat, in the up form or the down form against the array polarity
       that the program summary tracks, and only with the solid,
       column-stripe or user background. Multi-hit is expected clear at
       physical entry 255 only, and type H has no inverted cells.
     - ``tcam_refused_shapes`` (every refused shape invalid on H with no
       pin activity), ``tcam_program_parallel``,
       ``tcam_program_sequential``, ``seq0_search_rules``,
       ``seq2_search_rules``, ``seq2_tcam_program``
   * - 40
     - Program 3 holds don't-care writes and walking-key searches, which
       are masked operations, and type H has no bit mask. The masked
       operation rule then marks the TCAM program invalid on all 18 collars
       of group 2.
     - serious
     - The program summary keeps the masked operations of ordinary elements
       and of search elements apart, and the bit-mask rule takes only the
       former.
     - ``tcam_program_parallel``, ``tcam_program_sequential`` (both TCAMs
       tested, D and E invalid), ``seq2_tcam_program``,
       ``group_tcam_program``
   * - 41
     - Type H's issue-to-push latency of 7 is deeper than that of group 2's
       other types, so the depth rule gives 17 records and 16 are one short.
     - minor
     - Group 2's datalog holds 17 records (2,380 bits).
     - ``tcam_stall`` and ``group_tcam_full_log`` (a full buffer in a type
       H diagnosis element stalls only between entries, every record equal
       to the model's), the fault-free type H diagnosis runs of both, which
       never stall, ``diag_capture_g2``, and the group 2 task of the
       datalog proof in ``make formal``
   * - 42
     - Flash bank 0 (weight 10) times out and stays in test until it sees
       busy low. BUDGET = 12 is written and group 3 with demand 8 starts
       at once, so 18 is in test against a budget of 12.
     - serious
     - A bank whose ``fl_test`` is high outside the flash controller's
       demand is held and charged to the budget until R + 1 of its
       release, ``DEMAND4`` includes held banks, and a BUDGET or WEIGHT16
       write that would put the held weight over the budget is refused.
     - ``sched_held_bank``, ``sched_held_demand``, ``sched_held``,
       ``ref_model_held_banks``, the ``held``, ``heldsum`` and ``port``
       tasks of the scheduler proof
   * - 43
     - A run with analysis is aborted while its analyser walks. A run with
       no pass started six cycles after that done waits for the old walk
       and ends in S + 10 instead of S + 2.
     - minor
     - The sequencer registers the collars whose analysed passes ended in
       the run, and only their analysers hold ``ctrl_done``.
     - ``group_dedicated_restart_in_long_walk``,
       ``release_restart_in_walk``, ``seq0_walks`` to ``seq3_walks``,
       ``seq_dedicated_walks``, ``seq0_abort_at_pass_end`` to
       ``seq3_abort_at_pass_end``, ``seq_dedicated_abort_at_pass_end``,
       ``make pnr PNR_UNIT=sequencer_g0`` and ``sequencer_g2``
   * - 44
     - ``rst_n`` falls just before the edge at which a RESOURCE update or a
       repair controller write lands. The synchronized reset reaches the
       load enables of flops that only ``por_n`` clears at different
       times, so ``mem_repair`` can take a bundle never written, or the
       repair controller can stay busy until ``por_n``. The arbiter's
       reset answer has the same shape.
     - serious
     - A retimed warm reset, one flop behind the synchronizer's first
       stage, decides every landing and resets the register path, the
       repair controller and the analysers. The sweep of every reset's
       fan-out found no other flop that a reset reaches without clearing
       it.
     - ``access_clk_reset`` (a pop at the first edge of the reset lands
       in the repair window only, and a repair-window write made during
       ``rst_n`` is refused) and the other reset tests of the access bench
       and the top level. Zero-delay simulation cannot show the race
       itself
   * - 45
     - ``trst_n`` falls just before the TCK edge that raises a committed
       access. The raise falls in mid-cycle, so the request can rise with
       part of the command still the previous one.
     - serious
     - A TAP reset reaches the handshake only through the flops it clears,
       and no asynchronous term reaches the raise or the command load.
     - ``access_trst_raise`` (``trst_n`` falling around the TCK edges
       that commit and raise a write), ``access_tap_reset``,
       ``access_trst_stopped``, ``access_stranded_reset`` and the other TAP
       reset tests
   * - 46
     - ``rst_n`` falls just before the edge at which an APB master samples
       a waiting transfer. ``pready`` and ``pslverr`` rise through two
       paths in mid-cycle, so the master can complete the transfer as
       good.
     - serious
     - ``pready`` and ``pslverr`` come from flops on the retimed reset and
       change only after a clock edge.
     - ``access_apb``, ``access_clk_reset`` and the top-level APB reset
       tests
   * - 47
     - The TAP crossing's command, answer and snapshot buses are never
       timed, because the two clocks were declared asynchronous, so
       nothing bounds their settling against the synchronizer latency.
     - minor
     - Every path between TCK and ``clk`` is bounded to one ``clk`` period
       of data path in both SDCs, without a hold check.
     - ``make synth``, ``make pnr PNR_UNIT=tap_regif``
