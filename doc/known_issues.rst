Known issues
============

Each row names a missed target, a check that is not yet run or not yet passing, a feature
that is not complete, or a weakness found by a probe, a review or by reasoning, with its
reason. Figures name the make target that measured them, or say that they were measured
by hand.

Design
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Serial repairs are confirmed by a rerun
     - The serial location rule locates one faulty cell per word (see Fault location in the
       specification). Two faulty bits in one word, intra-word coupling faults and
       intermittent cells can leave failures that the analysis does not see, or locate a
       good bit, and a stuck-at-1 cell can hide a stuck-at-0 cell below it. A failing
       serial memory therefore reads repairable unconfirmed (6) until a confirmation run of
       the power-on sequence passes (see Redundancy analysis and verdicts in the
       specification). The power-on sequence confirms such repairs itself in two rounds of a
       rerun and a merged apply (see Power-on sequence in the specification), so a single
       stuck cell and two faulty bits in one word end repairable at ``done``. After a run
       started by software every failing serial memory needs a merged apply and a rerun of
       its group, and reads pass (1) when that rerun passes. The same holds after ``done``
       for a memory whose hidden cells need a third round.
       ``poweron_confirm``, ``poweron_serial_stuck`` and ``poweron_two_bits`` test the
       rounds with one stuck cell and with two faulty bits in one word, and
       ``poweron_still_unconfirmed`` a memory that still reads repairable unconfirmed at
       ``done``.
   * - Size of the block
     - At full size the current RTL synthesizes to 1,047,470 cells and 112,482 flops
       (``make synth``), against about 110,000 flops and 400,000 cells planned, so the
       flops are about 2% and the cells 2.6 times over the budget. The units are
       ``rl_ora`` 485,768 cells (51,163 flops), ``rl_bira`` 175,742 (23,125), ``rl_repair``
       124,416 (8,893), the 64 collars 104,795 (14,712), ``rl_sched`` 82,379 (8,201),
       ``rl_seq`` 43,036 (2,784) and ``rl_access`` 31,328 (3,602). Before the lane and
       collar rework ``make synth`` gave 1,986,153 cells and 188,163 flops, with 125,513
       flops in the lanes and about 11,000 cells per collar. The lanes now keep 8 rows at
       their own width, shared by the queue and the retest counts, and a 144-bit lane is
       about 13,300 cells and 1,478 flops. Most of the remaining cells are logic, not
       storage: a 144-bit lane has about nine cells per flop, the fail arbiter (``rl_ora_arb``) 98,781
       cells for 2,419 flops, and ``rl_bira`` and ``rl_repair`` keep their earlier size.
       No area work was done after the lane rework. The RTL changes since version 1.0, most
       of them the rules for verdicts after a stop and for serial spare evidence, added 1,009
       flops and 15,418 cells (1,032,052 cells and 111,473 flops in version 1.0).
   * - Layout is made part by part
     - The layout build of ``syn/rl_pnr_top.sv`` (3 memories, 1 slot, a 4-entry log,
       4 elements) synthesizes to 68,870 ASAP7 cells and 9,161 flops with the unit hierarchy
       kept (``make synth-pnr``): ``rl_ora`` 17,221 (25.0%), ``rl_bira`` 17,165,
       ``rl_access`` 12,949, ``rl_repair`` 8,766, ``rl_sched`` 5,355, the three collars 4,873
       and ``rl_seq`` 2,531. The largest single modules are ``rl_repair`` (8,766 cells),
       the top modules of ``rl_bira`` and ``rl_access`` without their submodules (7,647 and
       7,464) and the spare pivot of ``rl_bira`` (7,323). With three memories and one slot the
       build parameters cannot halve this, so ``make pnr`` cuts five parts out of one hierarchical
       netlist and lays each out from the same config and SDC: the memory side (the top
       level with the three macros, collars, ``rl_sched``, ``rl_seq`` and ``rl_verdict``),
       ``rl_ora``, ``rl_bira``, ``rl_access`` and ``rl_repair``. Paths between parts are not
       timed. Every part port carries the full port budget of the SDC, counted from a flop
       clock pin inside the part.
   * - The model has no eight-cell store limit
     - The reference model searches every spare assignment over all failing cells and has no
       store limit. This gives the verdict of the redundancy analysis by reasoning, not by a
       proof. Must-repair takes a line before its cell is stored, so a stored row or column
       holds at most two cells, and the spares left cover at most eight stored cells. A
       ninth uncovered cell therefore means that no cover exists. ``store_limit_boundary``
       and ``store_limit_random`` compare the verdicts at the limit with the model.
   * - Stream record discarded by a log clear
     - ``CLEAR_LOG`` and soft reset discard the record waiting on ``rec_data``, so
       ``rec_valid`` falls without a transfer (see Reading the log in the specification). A
       receiver that holds to the rule that valid stays high until ready must be cleared
       with the block. The record was asked to be discarded, so no count covers it.
   * - eFuse acknowledge must be a pulse
     - An abort or the 256-cycle time-out withdraws ``fuse_req`` without an acknowledge. An
       acknowledge still high when the next request starts is taken for that request, so
       the eFuse array must give ``fuse_ack`` as a one-cycle pulse, as the specification
       requires.
   * - Conservation check takes the comparator side from the model
     - The failing bits that the comparators hand to the log are not readable in any
       register, so the conservation check of ``lane_conservation`` takes that side from the
       model.
   * - Serial spare columns are flagged only on a failing exact read
     - On a serial memory only exact reads flag an active spare column (see Defective spares
       on serial memories in the specification), and exact reads name bit 0 or bit W-1. A
       defective spare column on any other bit is therefore never flagged, and one on an end
       bit is flagged only when its bad cell fails an exact read. In March C- and DiagRSMarch
       every exact read of bit 0 expects 0, so a spare cell stuck at 0 on bit 0 fails none of
       them (likewise bit W-1 stuck at 1 under March C-), and such a spare behaves as one on
       an inner bit. The memory then reads repairable unconfirmed at every power-on with the
       bad spare applied and the other spare column unused, so it is not repaired. The
       verdict says so, and no good spare is lost. ``poweron_serial_bad_spare`` shows a bad
       end-bit spare column whose cell fails an exact read flagged and replaced, and one on an
       inner bit not flagged, with its memory repairable unconfirmed at ``done``.
   * - Flags already fused on good serial spares
     - Images written back by release 1.0 flagged a serial spare column on any failure on its
       line, so a part fused then can carry flags on good spare columns (the case of
       ``poweron_mislocated_flags``). eFuse bits cannot be cleared and every load sets the
       flags again, so such a part keeps losing those spares. A flag in an image does not
       record the evidence behind it, so the block cannot tell these flags apart without a
       new image version.

Checks not yet run or not yet passing
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - State
   * - Negative slack before placement does not fail the synthesis targets
     - The timing step of ``make synth`` and ``make synth-pnr`` prints the worst setup slack
       and the payload groups but ends without an error on a negative slack, so the README
       figure must be read from its report. ``make synth-lbist`` and ``make pnr`` fail on a
       negative slack.
   * - Serial repair target missed
     - ``repair_campaign_serial`` (``make test``, seeds 1 to 4) repairs 243 of 267 repairable
       maps of the serial memories (91.0%, target 97%; per seed 54 of 63, 56 of 60, 68 of 74
       and 65 of 70) over 413 maps, with no false repairable verdict, and it fails on the
       miss. A map counts as repaired when the memory passes March C- after one or two merged
       applies. A serial read locates one faulty cell per word, so where a word holds several
       faulty bits (a stuck row, or cells of one word) the analysis covers only the cells it
       sees, and can take a spare column for a line that needs a spare row. Of the 24 misses,
       18 read unrepairable after the first merged apply, because the spares are then spent,
       and 6 memories with a whole word stuck read repairable unconfirmed after both applies,
       with a spare column on a new bit of that word each time. In ``repair_campaign`` the
       serial memories give 120 of 126 (95.2%). A denser probe of layered stuck cells, run by
       hand and not kept as a test, also saw the analysis take a cover of four spares where
       three cover the located cells (two spare rows and two spare columns against one spare
       row and two spare columns). The specification leaves the cover free, but the spare
       spent that way is missing when hidden cells fail in the next round.
   * - Flop models of the netlist March C- test
     - Under Verilator the sequential UDPs of the ASAP7 cell models become blocking
       assignments, and in a large netlist a flop can take the new value of the flop before
       it, so data skips a stage. ``syn/netlist_march.sh`` therefore compiles nonblocking
       models of the 33 sequential cells, written at build time by ``syn/seq_models.py``, in
       place of the library's sequential-cell file. In a comparison with the library models
       in Icarus under random inputs, run by hand and not by a make target, every cell
       matches except ``DFFASRHQNx1`` when SETN is released while RESETN is still low, a
       case that the layout netlist cannot reach because one of the two pins is tied high on
       every such flop. The netlist reset check runs in Icarus with the library models.
   * - Bounded formal proofs
     - Two properties of ``make formal`` are proved only to a bound (see Formal proofs in
       Verification): per-key conservation in the fail log holds for 11 cycles after reset,
       and exactly-once visits at scheduler level for 30 cycles, in one task per lane. The
       other proofs are unbounded.
   * - Lane queue proofs
     - The queue and retest proofs cover one parallel lane of width 2, the retest proof with
       a retest count of 1 or 2. Serial lanes, wider lanes and retest counts of 3 to 7 are
       checked by the bound checker in simulation only. That the queue offers each read with
       its fields intact and in order is proved, and checked in simulation only through the
       records that the model predicts.
   * - Coverage of the 64-memory builds
     - The ``many`` and ``default`` testbench builds run without coverage instrumentation,
       because instrumented they came to about 370 MB of C++ each in ``make test``, which
       does not compile within the CI time. Their tests run in ``make test`` as before, and
       ``make coverage`` counts the other builds only.
   * - CI time on a machine that has only 2 cores
     - The last whole ``.ci/run`` pinned to two cores of an 8-core machine, on an earlier
       state of the tests, passed in 3,055 s (50.9 minutes) and 6,018 CPU s, the memory
       BIST's checks 4,755 CPU s and the logic BIST subsystem's 1,261 (see Check times in the
       README). The current tests took 7,615 CPU s on eight cores and were not run on two. A
       machine that has only 2 cores was not available, and CPU seconds have differed by
       about two times between machines of the same kind (15,493 against 7,908 CPU s for the
       same run of version 1.0), so on a slower machine the current run could take up to
       about 125 minutes, past the 100-minute aim.
   * - Test time limit
     - A test stops at 900 CPU s. The repair campaign on ``many`` used 798 CPU s as one test
       on an idle machine and passed that limit in a CI run on a busy one, so it runs as four
       seeds of at least 1,260 maps each. In the last ``.ci/run`` each seed of it used 101 to
       113 CPU s, each seed of ``repair_campaign_serial`` 98 to 106 and ``diagnosis_campaign``
       114, and the longest test took 174 s of wall time (``repair_campaign``, seed 4).
   * - Mutant waivers
     - ``make mutants-mbist`` kills 28 of the memory BIST's 30 rows. Rows 6 and 11 survive and
       are waived as equivalent. Row 11 (``pausing`` set on a start) is proved equivalent
       with eqy, unbounded, by ``python3 scripts/mutant_equiv.py 11``, which runs by hand
       outside CI. Row 6 (the reset value of a group flag that is never read) is waived by
       its written argument only, not by an eqy or mcy proof.
   * - Full-size timing before placement only
     - ``make synth`` runs outside CI (96 minutes in Yosys on the current RTL, at low
       priority beside a layout run). At the slow corner its OpenSTA step gives +276.0 ps
       worst setup slack and 0 ps total negative slack at 425 MHz, the worst core-clock
       paths ending at the CRC registers of the eFuse image builder. That figure has no wire
       load and no clock tree, and it leaves out every path from the reset synchronizer or through the
       unit-reset and soft-reset nets, because those nets reach every reset flop unbuffered
       until placement. The full-size design is never placed, so hold, the fast corner and
       the reset paths are timed only in the parts of the layout build (``make pnr``), never
       at full size. Its cell count is over the budget (see Size of the block).

Logic BIST subsystem
--------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Coverage, proofs and layout of the subsystem not run
     - Line, branch and cover-point coverage, the SymbiYosys proofs (pulse count and window
       per OCC, gate exclusivity, bounded completion, TDR handshake), the slow- and
       fast-corner timing with generated clocks and ``make pnr`` of the subsystem are the next
       step and have not been run. ``make synth-lbist`` ran on the way (see the README),
       with the clocks declared at the ports only, so the TDR payload bounds are timed
       before placement only. ``test_mode`` leaves a ``clk`` flop, so its ``scan_clk`` port
       delays time no path, and its timing script says so.
   * - Raw controller levels at the OCC gate latches
     - The OCC's functional-gate enable takes the controller's request and test-mode levels
       without a synchronizer. The request term makes a request withdrawn while the domain
       clock is stopped give no late pulse; in the normal handshake it is masked by the OCC's
       own done flop, so it changes the latch input only when a request is withdrawn after a
       time-out. The test-mode term opens the gate as soon as test mode falls, before the
       OCC's synchronized state follows. Either change can meet a rising edge of the domain
       clock and shorten that pulse, at the exit from test mode or after a time-out, never
       during a shift or a capture. A version without the test-mode term exists but the
       clock monitor's accounting of the return to functional mode must change with it, so it
       is not in this landing. The layout constraints must carry false paths for these
       levels.
   * - No domain clock at exactly 425 MHz in the tests
     - The testbench's domain clocks run at 2.4 ns to 6.1 ns (the fastest about 417 MHz) and
       one test at 1/16 of ``clk``. A domain at the full 425 MHz, the same frequency as
       ``clk`` with a drifting phase, is not among them.
   * - The run watchdog is reached only by a fault
     - Every wait of a run is bounded by CT, so a legal run ends before the watchdog W. The
       watchdog test checks W's value and the TIMEOUT it posts with a run whose waits are long,
       not a hung run.
   * - Logic BIST controller mutants
     - Row 53 of the mutant table survives. It makes the switch back after a failed ENTER
       time out one cycle late (after 1,025 instead of 1,024 cycles) when ``scan_clk`` stops
       before it. The switch back starts when the controller sees the last functional-mode
       report through its synchronizer, which the ports do not show to the cycle, so no test
       can time it exactly. The two waivers that the requirements allow are taken by rows 40
       and 44, so the 12 rows of ``lbist_ctrl`` stay out of ``make mutants-lbist``.
   * - Logic BIST OCC mutants
     - Row 61 survives. It only moves the ``dom_clk`` edge at which the functional gate
       closes after test mode rises and reopens after it falls, which the specification does
       not fix, so the rows of ``lbist_occ`` (61 and 62) stay out of ``make mutants-lbist``.
