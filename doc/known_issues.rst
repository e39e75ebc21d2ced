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
     - Not measured against the 90% line and branch target.
   * - Mutants
     - The table of 30 deliberate test bugs is drawn (``dv/mutants/mutants.tsv``) but the
       run is not in CI.
   * - TAP command rejection time
     - The 64-cycle bound is measured for APB commands only. For the TAP, the arrival time
       in the core is not visible at the ports.
   * - APB and TAP popping the log in the same cycle
     - Only interleaved pops are tested.
   * - Mutant run
     - Of the first three mutants run, two were killed and one (row 3, the error register
       reset) survived its assigned test ``reg_reset``, which never sets the register. It
       needs a test that reads the error register after a rejection.
