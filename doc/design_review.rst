Design review
=============

The plan of the block was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported only faults they could show. A
second round of cases was read from the plan and the requirements later. Each row below
gives the failing case, its severity, the fix now in the design, and the test or run that
covers it. Test names are those of the test list (``make test``) unless another target is
named. A row marked "not yet covered" has no passing test in the suite yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Merging on the cell alone kept only the first failure's element, so a stuck cell
       failing in two elements gave two records when the log was streamed and one when it
       was read after the run.
     - high
     - Records merge only when every field but the repeat count is equal, and the log is
       compared as a multiset.
     - ``log_readout_timing``
   * - F2
     - A one-deep wide register dropped records of a wordline fault while the log was
       empty.
     - high
     - Lane queues keep each failing read with its full mismatch vector, and a read stays
       at the queue head while its records drain, so the group holds.
     - ``log_wordline_hold``
   * - F3
     - A two-dimensional group counter revisited addresses of shallower memories or
       inflated test time.
     - high
     - One linear step counter per group and per-lane address counters that move only on
       the lane's active steps.
     - ``group_depth_mix``, ``group_mux_mix``
   * - F4
     - Configuration was unlocked while the last command ran.
     - medium
     - Lock from acceptance until the last queued or running command ends.
     - ``register_lock``
   * - F5
     - Backgrounds ignored the column-mux position.
     - medium
     - Backgrounds are defined on the row parity and the physical column parity.
     - ``background_pattern``
   * - F6
     - A merge racing a pop lost or misdirected a repeat count.
     - high
     - A hit on an entry that left the log is appended instead, and a pop in the cycle of
       an increment returns the incremented count.
     - ``log_merge_pop_race``, unit test ``ora_log``, ``make formal``
   * - F7
     - A full completion-status FIFO broke the status and 64-cycle rules.
     - medium
     - A command is accepted only with a reserved status entry. A rejection is reported on
       the access itself and in the error register.
     - ``completion_fifo_full``
   * - F8
     - One shared holding register tore records between APB and TAP readers.
     - medium
     - Separate holding registers per source, loaded only by that source's pop. A TAP
       reset leaves the core-side register intact.
     - ``log_holding_registers``
   * - F9
     - A shared analysis store overflowed when many memories failed.
     - high
     - An 8-cell store per memory.
     - unit test ``bira`` (64 memories with one stuck column each), ``repair_campaign``
       (every parallel memory of the 64-memory build fails in each map)
   * - F10
     - The analysis read-modify-write saw stale state for back-to-back events of one
       memory.
     - high
     - Back-to-back events of one memory are forwarded or stalled.
     - unit test ``bira`` (back-to-back wide fails on adjacent rows), ``repair_campaign``
       (stuck rows give back-to-back failing reads of one memory)
   * - F11
     - The smallest top level was past the place-and-route limit.
     - medium
     - Slot count, log depth and microcode depth are build parameters, and layout runs on
       a reduced build, part by part because the reduced build is still 68,870 cells
       (``make synth-pnr``).
     - ``make pnr``: every part of the current RTL routed with no DRC violation and no
       negative slack at either corner; paths between parts are not timed
   * - F12
     - Conservation was stated in events while one event makes many records.
     - medium
     - Conservation is stated in failing observations.
     - ``log_stuck_column_overflow``, ``make formal``
   * - F13
     - Lane weights changed during a run unbalanced the token pool.
     - medium
     - Configuration is locked and each group's cost is latched at admission.
     - ``budget_weight_lock``, ``admit_budget_eight`` and ``admit_budget_random`` (group
       costs past the budget), ``register_lock``, the budget proof of ``make formal`` and the
       token assertion of the scheduler checker in every top-level run
   * - F14
     - The test-time rule did not say where a group's time starts and ends.
     - low
     - Test time runs from a group's first issued operation to its last.
     - ``test_time``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - In a serial group, a stuck bit corrupts the bits that shift through it later in the
       same step, so the log blames good bits and the analysis spends a spare row where
       one spare column would do.
     - high
     - The built-in programs alternate the shift direction on serial groups, and a failing
       serial read is located from a pass opposite to the last write element, with uniform
       backgrounds (rows L1 to L6 below). Reads that cannot be located are suspect and send
       no event to the analysis.
     - ``serial_stuck_sweep``, ``serial_column_repair``
   * - S2
     - A defective spare already active counted as covered, giving a false repairable
       verdict.
     - high
     - A failure on a line served by an active spare marks the spare defective and moves
       the line to a free spare, or the memory is unrepairable.
     - unit test ``bira`` (defective active spares), ``defect_rerun``
   * - S3
     - A second run could overwrite the repairs applied after the first, because the
       analysis started only from the fuse image.
     - high
     - The analysis starts from the spares active in the collars, and the merge keeps them.
     - unit test ``bira`` (runs with spares in use), ``defect_rerun``, ``defect_power_on``
   * - S4
     - Deduplication merged records that differed in background or class, and a drop
       counted a multi-observation record as one.
     - high
     - The key is every field but the repeat count, and merges and drops add the full
       observation count.
     - unit test ``ora_log`` (keys differing only in class, background or suspect flag)
   * - S5
     - With an even column-mux factor no background gave two bits of a word different
       values, so intra-word coupling faults needing opposite values were never sensitized.
     - high
     - A bit-index background, and DiagRSMarch repeats a pass with it for each of eight
       selects.
     - ``intra_word_faults``
   * - S6
     - With TCK stopped at power-on, the TAP was never reset and could send a random
       request.
     - high
     - The TAP state, instruction and request flops are reset asynchronously by
       ``trst_n``, and the core discards a request level present when its reset ends.
     - ``tap_tck_stopped``, ``tap_reset_reject`` and ``reset_mid_command`` (core reset with
       a TAP request on its way)
   * - S7
     - The fail arbiter was 144 bits wide whatever the lanes, and the comparator lanes held
       about 118,000 flops.
     - medium
     - The arbiter is sized at the widest parallel lane of the memory table, and each lane
       stores its failing vectors at its own width. The lanes are still past the planned
       flop count (see Known issues).
     - ``make synth`` at full size counts 43,552 flops in the comparator lanes and 112,482
       in the block (125,513 and 188,163 before the lane rework of T2), still past the plan
       (see Known issues)
   * - S8
     - The bad-command bound through the TAP, APB and TAP popping the log in the same
       cycle, and the reset of the error register had no test (a mutant survived).
     - medium
     - Directed tests for each case.
     - ``tap_reject_time``, ``log_pop_same_cycle``, ``error_register``
   * - S9
     - A clean ``make test`` took over 40 minutes, most of it in two single-threaded C++
       compiles of the 64-memory testbench.
     - medium
     - The Verilator output is compiled in groups that share the job slots of the tests.
     - not yet covered. The CI time aim is not met (see Known issues)

Review of the serial location rule
----------------------------------

The rule for locating serial failures was reviewed before its RTL by a reviewer who did not
write it. The reviewer simulated the collar as the specification describes it, with faulty
cells in a behavioural memory, and worked the cases below through the rule.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - 8-bit serial memory, DiagRSMarch, stuck-at-0 at bit 1. In the bit-index element with
       select 1 the target of bit 1 expects 0 and passes, while bit 2 expects 1 and reads
       the 0 that its content picked up in bit 1, so bit 2 was located. 22 of 32 stuck-at
       cases on 8 bits located a good bit.
     - high
     - A pass locates only when the element's background and the last write element's
       background are uniform on the lane. The bit-index elements locate only through
       their reads after a write.
     - ``serial_stuck_sweep``
   * - L2
     - Four rows of an 8-bit serial memory, each with stuck-at-0 at bits 2i and 2i+1. Only
       the higher bit of each pair is located, so the analysis saw four cells and called a
       memory repairable that needs eight spare columns.
     - high
     - A failing serial memory gets the verdict repairable unconfirmed (6), never
       repairable, from its run. The limits of the rule are stated.
     - ``serial_two_faults``
   * - L3
     - One stuck cell of a 16-bit serial memory under March C- gave 48 distinct records at
       one address, because each suspect record kept its own bit, so one cell overflowed the
       64-entry log.
     - medium
     - A suspect record holds the located bit of its pass, or 255, so the suspect records
       of a pass merge.
     - ``serial_log_volume``
   * - L4
     - Intra-word coupling faults and intermittent cells located a good bit in many cases.
     - medium
     - Stated as limits of the rule. A failing serial memory reads repairable unconfirmed
       until a confirmation run passes.
     - ``serial_coupling``, ``serial_intermittent``
   * - L5
     - A deceptive read-destructive cell inside the word fails on its first read, because
       every read of the word reads it.
     - low
     - Stated as a limit.
     - ``serial_mid_word``
   * - L6
     - The collar's copy after a write, the effect of retest reads on the copy, the scope of
       a pass and the width W were not stated, so a model and the RTL could log different
       records for the same fault.
     - medium
     - Stated: every read loads the copy, a write keeps the written word, rules are per
       lane, W is the lane's width, and each serial access is one array access.
     - ``serial_stuck_sweep``, ``serial_same_direction``

Review of the closure landings
------------------------------

After the first layout attempts, the landed RTL and its checks were read against the size,
time and power-on aims of the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Every collar was handed the whole 64-memory collar interface and its index, so at
       full size each collar was a module of its own with ports for all 64 memories, about
       11,000 cells, and Verilator built 64 collar classes.
     - high
     - One collar interface instance and one repair chain link per memory. Collars,
       scheduler lanes and comparator lanes are parameterized by the memory kind, without
       token weight and group, never by index.
     - ``make synth`` at full size (cells of each collar kind, see the README), and every
       top-level test
   * - T2
     - A 144-bit comparator lane held 4,926 flops in its queue, two retest holders and a
       two-entry result store, and the block was 188,163 flops against about 110,000.
     - high
     - Each lane keeps 8 rows at its own width, shared by the failing vectors and, with
       retest on, the retest count planes of at most two reads. The lane hold reaches the
       sequencer one cycle sooner, and the context that every lane of a slot shares
       travels in the slot delay line.
     - ``make synth`` (flops per unit), ``diagnosis_campaign``, the retest and
       ``lane_*`` tests, the lane queue and retest proofs of ``make formal``
   * - T3
     - ``.ci/run`` took 3,773 s at best on 8 cores, so a 2-core machine could not finish
       within the landing limit.
     - high
     - Each testbench build compiles only the tests that run on it, the C++ compiler runs
       through a cache in the build folder that the mutant builds share, and T1 cuts the
       64-memory builds.
     - ``.ci/run`` (figures and the state of the 2-core run in Known issues)
   * - T4
     - A single stuck cell in a serial memory ended the power-on sequence with the verdict
       repairable unconfirmed, and a die at power-on has no software to confirm it.
     - medium
     - Two confirmation rounds in the power-on sequence (see Review of the power-on
       confirmation).
     - ``poweron_serial_stuck``, ``poweron_two_bits`` and the other ``poweron_*`` tests
   * - T5
     - Test files were named after the round that wrote them, and tests after review ids.
     - low
     - Tests regrouped into files by feature and renamed after what they test, with the
       same configurations and seeds.
     - the whole test list of ``make test``
   * - T6
     - ``make pnr`` had not passed: two parts were not routed, and the memory side took a
       macro clock pin as the reference of its port budgets.
     - medium
     - Lay out the reworked RTL one or two parts at a time, with a flop clock pin as the
       reference.
     - ``make pnr``: the memory side routed with +14.8 ps worst hold slack at BC, and every
       other part passed

Review of the power-on confirmation
-----------------------------------

The confirmation rounds of the power-on sequence were specified before their RTL and read
by a reviewer who had no part in them, who worked the cases below through the
specification. The last two rows come from writing the reference model and the tests from
the same text.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A serial memory with five intermittent cells is unrepairable in the power-on run and
       passes the confirmation run of its group, which reruns for a stuck cell in another
       memory. It read repairable with its cells uncovered.
     - high
     - A memory that passes a confirmation run reads repairable only after repairable or
       repairable unconfirmed, and keeps unrepairable after unrepairable.
     - ``poweron_unrepairable_stays``, ``poweron_smoke``
   * - P2
     - An abort in the fuse load, in a merged apply or before a confirmation run matched
       several rows of the table of verdicts at ``done``, which gave different verdicts.
     - medium
     - The verdicts at ``done`` follow the first matching rule of an ordered list, a flushed
       run leaves memories not tested, and a memory still unconfirmed names the apply after
       its last run.
     - ``poweron_abort_early``, ``poweron_abort_confirm``, ``poweron_abort_decide``
   * - P3
     - A confirmation run stopped by the watchdog on a full log posts up to
       ``HOLD_TIMEOUT`` and its drain after the watchdog, while the bound said each run ends
       by the watchdog.
     - low
     - The bound names the stop by the watchdog and the drain and analysis of a stopped run,
       and sums the fuse load, the applies, the runs and the step gaps. No closed figure is
       given for the drain of a stopped run.
     - ``poweron_bound``
   * - P4
     - Between the merged apply and a confirmation step nothing was queued, so ``busy``
       and an abort in that gap were not defined.
     - low
     - The confirmation steps count as queued from the start of the sequence, so ``busy``
       stays high to the last record and an abort flushes them.
     - ``poweron_serial_stuck``, ``poweron_abort_decide``
   * - P5
     - Without rl_bira the text said one command could be accepted during the sequence,
       where the three steps leave room for two.
     - low
     - The sentence is limited to the build with rl_bira, and the build without it accepts
       two.
     - ``poweron_no_bira``
   * - P6
     - A fault that the serial rule locates at a good bit fails again in each round on the
       spare put there, so the rounds flag good spares and the memory can end unrepairable.
       A state coupling fault in one serial word, bit a at 1 holding bit a + 2 at 0, is
       located at bit a + 1 and ends with both spare columns flagged.
     - medium
     - Kept at first, stated in the specification and listed as a known issue. Fixed later
       by the serial spare rule (see R1).
     - ``poweron_mislocated_flags``
   * - P7
     - Two stuck bits at one address can be covered by a spare row or a spare column, and
       the choice decides whether round 1 already passes, so the records and rounds were not
       determined.
     - medium
     - The choice among covers is stated as free, with its effect on the rounds. The tests
       place faults so that the cover is forced or does not change the outcome.
     - ``poweron_two_bits``, ``poweron_serial_stuck``
   * - P8
     - The apply time was given as about 2 x NUM_MEM x 56 + NUM_MEM + 10 cycles, which a
       bound test cannot check.
     - low
     - The figure is an upper bound from the start of an apply to its record.
     - ``poweron_bound``, ``poweron_smoke``

Review of the serial spare rule
-------------------------------

The rule that keeps ambiguous serial failures from flagging spares (Defective spares on
serial memories in the specification) was written before its RTL and read against the
requirements and the specification by a reviewer who had not read the RTL. The reviewer
worked the cases below by hand, among them the case of P6, a stuck cell in a good serial
memory, a parallel memory with a bad spare, a stop during a confirmation round and an image
that already carries flags, and found no case in which an exact read names a wrong column.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The case of P6. Each confirmation round sees the mislocated failure again on the
       good spare column, flags it and moves on, so the memory ends unrepairable with both
       good spare columns flagged in the merged image.
     - high
     - A serial failure flags an active spare column only when its read is exact (position
       0 of a locating pass, or after the write of its position). Any other failure on an
       active spare column flags nothing, counts as covered and makes the memory repairable
       unconfirmed. Spare rows keep the parallel rule, because the row of a serial failure
       is always right.
     - ``poweron_mislocated_flags``, ``poweron_serial_bad_spare``
   * - R2
     - A defective spare column of a serial memory on a bit other than 0 and W-1 fails only
       in reads that are not exact, so it is never flagged. The memory reads repairable
       unconfirmed at every power-on with the bad spare applied and the other spare column
       unused.
     - low
     - None in the design. The specification states it and Known issues lists it.
     - ``poweron_serial_bad_spare``
   * - R3
     - An image written back before this rule can carry flags on good serial spare columns.
       eFuse bits cannot be cleared and every load sets the flags again, so such a part
       keeps losing those spares.
     - low
     - None in the design, because an image does not record the evidence behind a flag. Known
       issues lists it.
     - not covered, no fix to test

Review of the logic BIST and scan-compression plan
--------------------------------------------------

The plan of the logic BIST subsystem was reviewed before its specification by a reviewer who
had no part in it and got only the requirements and the plan. Test names are those of the
logic BIST test list (``dv/lbist/run/test_list.txt``, run by ``make test``).

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - At power-on with no tester, ``scan_clk`` low, the ``scan_clk``-side select flop of the
       codec clock mux kept its power-up value, the codec clock never started and autostart
       ended in TIMEOUT on a good die.
     - high
     - The mux select flops, the codec reset synchronizer and the OCC control flops assert
       their reset without a clock and release it on their own clock, and a reset selects
       ``clk``.
     - ``lbist_poweron_scan_stopped``, ``lbist_reset_tester_scan_low``,
       ``lbist_reset_tester_scan_high``
   * - L2
     - A slow domain still in functional mode when shifting started got functional edges
       ORed with shift pulses, and a domain clock that stopped mid-capture read a stale
       toggle as a new request after a reset.
     - high
     - Four-phase level handshake for capture, OCC reports of test mode and idle, and the
       controller shifts, leaves test mode and accepts a start only on those reports.
     - ``lbist_slow_entry``, ``lbist_domain_stop``, ``lbist_tester_domain_stop``
   * - L3
     - One-pulse capture launches from the last shift, so it is no at-speed test, yet a
       cycle-based transition fault model would credit it.
     - medium
     - One pulse is the static capture and two pulses the at-speed mode and power-on default.
       The testbench's transition fault acts only on a pulse one period after a pulse of its
       domain.
     - ``lbist_transition_pulses``
   * - L4
     - The capture time of a slow domain is not known to the block, so a fixed watchdog
       either times out a legal run or lets a tester raise ``scan_en`` early.
     - medium
     - A capture time-out register in ``clk`` cycles, used by the watchdog and stated as the
       tester's wait.
     - ``lbist_slow_domain``, ``lbist_watchdog``
   * - L5
     - With ``scan_en`` low for one ``scan_clk`` cycle the codec reopened the shift gate while
       a domain was still capturing, so both gates of one OCC were open.
     - medium
     - A shift-permit level from the controller gates every shift-gate enable, and a rise of
       ``scan_en`` during capture sets a sticky protocol error and cancels the remaining
       requests.
     - ``lbist_scan_en_drop_compression``, ``lbist_scan_en_drop_bypass``
   * - L6
     - Abort while busy was rejected as BUSY.
     - low
     - ABORT is accepted while busy and ends the command with one ABORTED status.
     - ``lbist_abort_shift``, ``lbist_abort_capture``, ``lbist_abort_sweep``
   * - L7
     - With 8 chains and 16 channels each way, eight scan-out channels were undriven.
     - low
     - min(NUM_SCAN_IN, NUM_SCAN_OUT, NUM_CHAIN) bypass paths, unused outputs low.
     - ``make lint`` and ``make elab`` (build ``lbist_wide``), ``bypass_data`` on ``wide``

Review of the logic BIST specification
--------------------------------------

The specification was then read by a reviewer who did not write it, who worked the plan's
cases and its own through it and recomputed its bounds (the primitive polynomials, the
phase-shifter separation and the rank reached by the injectors were computed).

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The power-on START was checked for OCC_NOT_READY in the first cycle after reset,
       before the OCC reports had settled, so a good die could end with ERROR.
     - high
     - The power-on program checks codes 8 to 15 only, and its Test mode step waits for the
       OCCs, bounded by CT.
     - ``lbist_autostart_pass``, ``lbist_autostart_error``
   * - R2
     - A domain clock that stopped after the first of two pulses and restarted mid-shift in a
       tester session passed the stale second pulse beside an open shift gate.
     - high
     - The OCC gates its functional enable with the request level itself, and after a capture
       time-out in a tester session the permit stays low for the rest of the session.
     - ``lbist_tester_domain_stop``
   * - R3
     - ABORT during ENTER or EXIT could overrun the abort bound or leave test mode raised in
       IDLE, so every later START was rejected.
     - high
     - Such a command runs to its end and ABORTED only replaces PASS, with its own bound.
     - ``lbist_abort_switch``
   * - R4
     - EXIT_TESTER during a tester capture met a request in flight with no stated outcome.
     - medium
     - The capture in progress ends first, then the switch.
     - ``lbist_exit_in_capture``
   * - R5
     - The watchdog and the tester's wait counted CT per wait but not the cycles between
       waits, so a legal slow run could time out.
     - medium
     - Each wait is defined from the cycle after the level change, and the formulas use
       CT + 2 per wait.
     - ``lbist_slow_domain``, ``lbist_watchdog``
   * - R6
     - A configuration write and a STATUS read in the first cycle after reset with
       ``autostart`` high had no stated outcome.
     - medium
     - The write is rejected LOCKED, and BUSY reads 1 from that first cycle.
     - ``lbist_autostart_first_cycle``
   * - R7
     - A core reset that selected ``clk`` at once during a ``clk`` high phase could send a
       narrow pulse through an open shift gate.
     - medium
     - A reset clears both select flops at once and the ``clk`` side is enabled on its own
       clock after the release.
     - ``lbist_reset_tester_scan_low``
   * - R8, R9
     - Two readings of when the permit reopens after a protocol error, and of whether EXIT
       ends ERROR after CLEAR_STATUS.
     - low
     - One rule each: the permit stays low until ``scan_en`` is seen low, and EXIT reads the
       sticky bits when it completes.
     - ``lbist_scan_en_drop_compression``, ``lbist_status_clear``
   * - R10, R11, R13
     - The TDR ERROR bit after a dropped update, a partial-strobe write to ERROR and the
       storage of out-of-range DOMAIN_MASK bits were not stated.
     - low
     - Each stated.
     - ``lbist_tdr_protocol``, ``lbist_register_access``
   * - R12
     - With two injectors per channel in bits 2 to 14 and 33 to 45, the initialization edges
       of a 4-channel build reached only a 28-dimensional subspace of the register.
     - low
     - One injector per channel at bit floor(64 x k / NUM_SCAN_IN), rank 64 for every
       channel count.
     - ``compression_encoded``
   * - R14
     - The scan-out value at preamble edges, whether CAPTURES counts tester captures, and the
       slowest ``scan_clk`` for a switch were not stated.
     - low
     - Each stated.
     - ``compression_random``, ``lbist_switch_timeout``
