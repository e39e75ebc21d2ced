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
