Known issues
============

Each line names a missed target, a check that is not yet run, a feature that is not complete,
or a weakness found by a probe or by reasoning, with its reason.

Design
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Serial fault location, one serial test failing
     - The built-in programs alternate the shift direction on serial groups, and the
       comparator lanes locate serial failures by the pass rule of the specification
       (entry bit after a write, first failing position of a locating pass, suspect records
       under the pass bit or 255, verdict repairable unconfirmed after a suspect read). The
       serial location tests (``serial_stuck_sweep``, ``serial_mid_word``,
       ``serial_two_faults``, ``serial_log_volume``, ``serial_coupling``,
       ``serial_intermittent``, ``serial_same_direction``, ``serial_column_repair``,
       ``serial_parallel_mix``) were run once on ``mixed`` seed 1 (the sweep on three
       seeds). All passed except ``serial_same_direction``, which failed only its test-time
       check in a case whose failing reads hold the group (every record matched the model).
       The issue stays open until every one of them passes. The rule's own limits (two faulty
       bits in a word, intra-word coupling, intermittent cells) are stated in the
       specification.
   * - Defective spares are not remembered
     - A spare found defective is left out of that run's allocation only, so a later run may
       allocate it again.
   * - Serial groups locate the wrong bit of a stuck cell
     - In a serial pass every position shifts through the faulty cell, so the first failing
       position of a pass is usually the bit at the shift end (W-1 for a left shift, 0 for a
       right shift) or a neighbour of the fault, not the faulty bit. Later positions are marked
       suspect and kept from rl_bira, but the located bit can still be wrong, so rl_bira may
       spend a spare column on a good column and call the memory repairable, and with
       DiagRSMarch a stuck bit in the middle of a word has been called unrepairable (probe on
       a 16-bit serial memory). Locating the bit by combining a left and a right shift pass,
       as the bidirectional serial interface allows, is not built.
   * - Defective-spare flags not yet tested at the top level
     - The flags are built (rl_bira, rl_repair, ``SPARE_DEFECT``, version 2 eFuse image) and
       the rl_bira unit testbench checks them against its own exhaustive search, including a
       second run after a spare was flagged, a reset of the analysis between runs and every
       spare of one kind flagged. The top-level tests (a second run whose new failure would
       have taken the flagged spare, the merged image written back through the eFuse model
       and a power-on that avoids the spare, soft reset between runs) and the model's part
       are not on this branch yet. The repair campaign was not rerun after the change.
   * - Size of the comparator lanes
     - The 64 comparator lanes of the default build hold 117,000 flops (Yosys count after
       ``proc`` and ``opt`` of the flattened default build, not ``make synth``), above the
       planned 110,000 flops for the whole block. Each lane already stores its failing
       vectors at its own width (one bit for a serial lane), so the total follows the sum of
       the lane widths. Per lane width bit it holds 12 queue entries, two retest holders and
       two result-store entries of a read vector and three retest-count planes, and the
       compare register. The fail arbiter is sized at the widest parallel lane (144 bits and
       2,421 flops in the default build, 721 flops instead of 2,377 in the reduced layout
       build, whose widest parallel lane is 32 bits), and a serial read carries its located
       bit beside a one-bit vector. The queue depth stays at the hold window (9 reads in flight plus the
       hold level of 3).
   * - Reduced layout build is too large
     - The reduced build of ``syn/rl_pnr_top.sv`` (3 memories, 2 slots, 16 log entries,
       8 elements) synthesizes to 87,810 ASAP7 cells, past the 40,000-cell line for a single
       layout run and three times the planned 30,000.
     - The 64 comparator lanes of the default build hold about 118,000 flops (count from the
       declarations), above the planned 110,000 flops for the whole block. The fail arbiter is
       built 144 bits wide whatever the lane widths are.
   * - Layout build is too large
     - The layout build of ``syn/rl_pnr_top.sv`` synthesizes to 79,666 ASAP7 cells with
       3 memories, 1 slot, a 4-entry log and 4 elements (89,524 with 2 slots, 16 entries and
       8 elements), past the 40,000-cell line for a single layout run. ``make synth-pnr``
       puts 43.7% of its 85,845 cells in ``rl_ora`` and 19.0% in ``rl_bira``. Smaller build parameters cannot bring it
       under the line while the comparator is 144 bits wide for every memory.

Checks not yet run or not yet passing
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - State
   * - Serial fault location tests
     - Not run. ``serial_stuck_sweep``, ``serial_mid_word``, ``serial_two_faults``,
       ``serial_log_volume``, ``serial_coupling``, ``serial_intermittent``,
       ``serial_same_direction``, ``serial_column_repair`` and ``serial_parallel_mix`` are in
       the test list, but the build of the mixed testbench that holds them did not finish on
       the loaded machine, so they have not been run against the RTL or the model.
   * - ``make synth`` at full size
     - Not measured. The last full-size run used the earlier canonicalize step, which read
       the design flat, so the hierarchical option had no effect. It was stopped by signal 9
       after 53 minutes (peak 4.1 GB) before technology mapping, with no netlist. ``make synth``
       now keeps the unit hierarchy but has not been run at full size with it, so there are no
       worst-slack, worst-path or per-unit figures for the default build.
   * - ``make pnr``
     - Not run on the current RTL because the layout build is past the 40,000-cell line (see
       above). The best figures are from an earlier, smaller RTL: placed, clock-tree
       synthesized and globally routed with +388.8 ps setup and +20.9 ps hold slack, detailed
       route not completed, so there are no routed DRC or final slack figures.
   * - Netlist March C- test (``syn/netlist_march.sh``)
     - Not completed on a netlist. The testbench in its ``netlist`` configuration passes
       ``march_faults`` with the RTL of the layout wrapper in place of the netlist (1 slot,
       4 log entries, 4 elements). The Verilator build of the 99,453-cell hierarchical
       netlist (2 slots, 16 log entries, 8 elements) was stopped after 103 minutes on a loaded
       machine, with 4 of its 188 C++ files compiled.
   * - Netlist reset check at the new layout sizes
     - ``syn/netlist_reset.sh`` passed on the hierarchical netlist of the layout build at
       2 slots, 16 log entries and 8 elements. It has not been run at 1 slot, 4 log entries
       and 4 elements.
   * - Layout summary on the block
     - ``syn/pnr_report.tcl`` and ``syn/pnr_summary.py`` have been run end to end only on a
       small example design of the flow with this configuration, not on the block.
   * - ``make formal`` in CI
     - Not in CI. The proofs of command completion, lane visits at small depths and the fail
       log invariants pass when run alone. The log conservation proof is bounded at depth 20,
       the rejection proof is bounded at depth 16, and the budget proof and the deeper lane
       proofs did not finish within the per-task limit on a loaded machine.
   * - ``fuse_load`` and ``reg_unmapped``
     - Expected to fail until their expectations follow the eFuse image and register map
       sections: ``fuse_load`` takes a version 2 header as a wrong version, and
       ``reg_unmapped`` takes ``SPARE_DEFECT`` (0x0DC) as unmapped. Not run after the change.
   * - Bounded formal proofs
     - Two proofs of ``make formal`` are bounded (see the formal proof page): per-key
       conservation in the fail log holds for 11 cycles after reset, and exactly-once visits
       at scheduler level for 30 cycles. The fail log invariants, the lane order and masking,
       the budget, the lane queue, completion and rejection are unbounded proofs.
   * - Run time of ``make formal``
     - Not measured on free cores. On the shared machine under a load average of 30 to 50
       and with little free memory, a full run with three tasks at a time did not finish
       cleanly: several lane proofs, the completion proof and the earlier, deeper fail log
       conservation task ran past a 600 s limit. Run alone, the lane proofs took 30 s to
       250 s each and the completion proof 471 s (241 s of processor time), which is close
       to the default limit of 300 s per task. The processor time of all tasks adds up to
       roughly 25 to 30 minutes, so four free cores are needed to stay near 8 minutes.
   * - Lane queue proof with retest on
     - The lane queue proof runs with retest off. The retest holders and the retest result
       store are checked by the bound checker in simulation only.
   * - ``make coverage``
     - Not measured. The flow is in place (tests run on coverage builds, cover points in
       ``dv/cover/``, the report in ``scripts/coverage.py``), but no whole-suite run finished:
       on a machine shared with other work (load average 45 to 50 on 8 cores, memory
       exhausted) the C++ compile of the first configurations had not finished after 55
       minutes. The line and branch figures and the cover-point hits are therefore unknown,
       and the 90% targets are neither met nor known to be missed. The exclusions file is
       empty.
   * - Tests ``ucode_either_orders``, ``apply_status``, ``reset_mid_command``
     - Written for cover points that the suite was expected to miss (either order with
       address complement, ``NO_FUSE_IMAGE`` and ``VERIFY_FAIL``, core reset in a fuse read,
       a chain shift, a TAP access and a waiting APB transfer). They pass a Verilator
       lint-only elaboration of the ``mixed`` testbench but have not been run yet.
   * - CI time
     - Not measured. The compile is now split into 16 groups for the 64-memory
       configurations and 4 for the others, at -O1, and every build and test takes its slots
       from one job pool, but neither the old nor the new flow finished a clean build on the
       loaded machine. The old flow's 64-memory build (8 groups at -O2, 8 jobs) ran for 95
       minutes without finishing before it was stopped. The effect of -O1 on test run time
       is not measured.
   * - Mutants
     - The table of 30 deliberate test bugs is drawn (``dv/mutants/mutants.tsv``) but the
       run is not in CI.
   * - TAP command rejection time in the other builds
     - ``tap_reject_time`` was run in the mixed configuration only (TAP arrival to ``ERROR``
       3 cycles, error flag captured by the TAP within 15 cycles). Its nobira and noserial
       lines have not been run yet.
   * - Version 2 fuse image test
     - ``defect_fuse_image`` failed its first run on a test error (its image enabled the
       spare that it flagged, which the load rightly rejects with ``FUSE_RANGE``). The
       corrected test has not been run yet.
   * - Mutant run
     - Of the first three mutants run, two were killed and one (row 3, the error register
       reset) survived its assigned test ``reg_reset``, which never sets the register. The
       test ``error_register`` now reads the register after rejections, soft reset, core
       reset and an error in the first cycle after core reset, and passes, but the mutant
       has not been run against it yet.
     - ``make mutants`` runs in CI and fails until every row is killed or waived. In the
       first full run of the table (4 jobs on a shared machine), 17 mutants were killed,
       11 survived their named test, row 29 did not build (its width cast is not legal, so
       the row is to be replaced by a new draw), and row 25 (rl_bira) was stopped after
       5 minutes against 82 s for the clean test: the unit testbench of rl_bira has no
       cycle watchdog, so a hang there ends only at the wall-clock limit, which is no kill.
       Row 3 has since been pointed at ``soft_reset`` and is killed. The survivors, rows 6,
       7, 9, 10, 11, 14, 22, 27, 28 and 30, need new tests or an equivalence proof.
       Rows 28 (its text left ``rl_repair.sv``) and 29 have left the table, and rows 31
       and 32 were drawn for the repair unit in their place. The unit testbench of rl_bira
       now has a cycle watchdog (``+MAX_CYCLES``). Rows 25, 27, 30, 31 and 32 were run
       since and are killed. Rows 14 and 22 are not killed and are believed equivalent:
       the slot's ``result_valid`` is high only in reset and the first cycle after it, when
       the sequencer's read counters are zero and ignore it, and the second column of a
       single-bit event is read by rl_bira only for two-bit events.
   * - TAP command rejection time
     - The 64-cycle bound is measured for APB commands only. For the TAP, the arrival time
       in the core is not visible at the ports.
   * - APB and TAP popping the log in the same cycle
     - Only interleaved pops are tested.
