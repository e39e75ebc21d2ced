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
     - ``make mutants`` runs in CI and fails until every row is killed or waived. In the
       first full run of the table (4 jobs on a shared machine), 17 mutants were killed,
       11 survived their named test, row 29 did not build (its width cast is not legal, so
       the row is to be replaced by a new draw), and row 25 (rl_bira) was stopped after
       5 minutes against 82 s for the clean test: the unit testbench of rl_bira has no
       cycle watchdog, so a hang there ends only at the wall-clock limit, which is no kill.
       Row 3 has since been pointed at ``soft_reset`` and is killed. The survivors, rows 6,
       7, 9, 10, 11, 14, 22, 27, 28 and 30, need new tests or an equivalence proof.
   * - TAP command rejection time
     - The 64-cycle bound is measured for APB commands only. For the TAP, the arrival time
       in the core is not visible at the ports.
   * - APB and TAP popping the log in the same cycle
     - Only interleaved pops are tested.
