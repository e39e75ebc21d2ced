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
   * - Serial groups locate the wrong bit of a stuck cell
     - In a serial pass every position shifts through the faulty cell, so the first failing
       position of a pass is usually the bit at the shift end (W-1 for a left shift, 0 for a
       right shift) or a neighbour of the fault, not the faulty bit. Later positions are marked
       suspect and kept from rl_bira, but the located bit can still be wrong, so rl_bira may
       spend a spare column on a good column and call the memory repairable, and with
       DiagRSMarch a stuck bit in the middle of a word has been called unrepairable (probe on
       a 16-bit serial memory). Locating the bit by combining a left and a right shift pass,
       as the bidirectional serial interface allows, is not built.
   * - Defective spares are not remembered
     - A spare found defective is left out of that run's allocation only, so a later run may
       allocate it again.
   * - Size of the comparator lanes
     - The 64 comparator lanes of the default build hold about 118,000 flops (count from the
       declarations), above the planned 110,000 flops for the whole block. The fail arbiter is
       built 144 bits wide whatever the lane widths are.
   * - Reduced layout build is too large
     - The reduced build of ``syn/rl_pnr_top.sv`` (3 memories, 2 slots, 16 log entries,
       8 elements) synthesizes to 87,810 ASAP7 cells, past the 40,000-cell line for a single
       layout run and three times the planned 30,000.

Checks not yet run or not yet passing
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - State
   * - ``make synth`` at full size
     - Not measured. The full-size synthesis did not finish within the working time
       available (ABC mapping of the default build runs for more than an hour here).
   * - ``make pnr``
     - Not passed. The reduced build was placed, clock-tree synthesized and globally routed
       with positive setup and hold slack at both corners (synthesis +742 ps, global route
       +388.8 ps setup, +20.9 ps hold), but detailed routing was not completed, so there are no
       routed DRC or final slack figures.
   * - Synthesized netlist running a top-level test
     - Not done. The netlist reset check (``syn/netlist_reset.sh``) passed on the reduced
       netlist.
   * - ``make formal`` in CI
     - Not in CI. The proofs of command completion, lane visits at small depths and the fail
       log invariants pass when run alone. The log conservation proof is bounded at depth 20,
       the rejection proof is bounded at depth 16, and the budget proof and the deeper lane
       proofs did not finish within the per-task limit on a loaded machine.
   * - ``make coverage``
     - Not measured against the 90% line and branch target.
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
