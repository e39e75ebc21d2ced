Verification
============

The block is checked by a module-based SystemVerilog testbench against a transaction-level
reference model, by two unit testbenches, by SymbiYosys proofs at small sizes, by line,
branch and cover-point coverage, and by a table of 30 one-line RTL mutants. The model and the
tests are written from the specification. Expected records, flags, verdicts and cycle counts
come from the model, never from the design.

Testbench
---------

The testbench top (``dv/tb``) instantiates ``rl_top`` with behavioural SRAMs and drives it
through an APB4 bus-functional model, a TAP bus-functional model, an eFuse model and a
record-stream sink that can stall or take records at random. The SRAMs take injected faults of 15 kinds:
stuck-at, transition, two address-decoder faults, incorrect read, read-destructive,
deceptive read-destructive, state, incorrect-read, read-destructive and deceptive
read-destructive coupling, read and write disturb coupling, retention and intermittent
faults that fire with a set probability. Every test is self-checking and prints its
progress and a pass or fail line. The bound checkers of ``rtl/checkers`` are compiled into
every build, so their assertions run in every test.

Each test of ``dv/tests/test_list.txt`` names a configuration and a seed. A configuration is
one Verilator build of the testbench.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Configuration
     - Content
   * - ``mixed``
     - 9 memories in 5 groups, 3 of them serial, depths 4 to 512, widths 8 to 144,
       column-mux factors 1 to 8
   * - ``corner``
     - 4 memories, a 4-word memory grouped with a 16K-word one, and column-mux factors 4
       and 16 in one group
   * - ``many``
     - 64 small memories in 8 groups, group 7 serial
   * - ``default``
     - The default build table of 64 memories
   * - ``nobira``, ``noserial``, ``notap``
     - ``mixed`` built without rl_bira, the serial collar or the TAP
   * - ``netlist``
     - The 3 memories of the layout wrapper, for the netlist test
   * - ``unit_bira``
     - Unit testbench of ``rl_bira`` with 64 memories, random fail maps checked against an
       exhaustive search
   * - ``unit_log64``, ``unit_log4``
     - Unit testbench of the fail log at 64 and 4 entries

``make test`` builds the configurations that the list names and runs the whole list. You can
run a single test with ``python3 dv/run/run_tests.py --config mixed --filter NAME``. A test
that fails because of an open issue stays in the list and is named with its reason in
``dv/tests/known_failures.txt``.

Fail-log accuracy
~~~~~~~~~~~~~~~~~

The ``logacc_`` tests read the fail log under stress and compare every record, with all its
fields and its repeat count, with the model. Each record is taken off the prediction as it
arrives on the stream or from a pop, and a record that the model does not predict, or that
carries more observations than are left for its key, is printed at once with its fields.
After the run, every predicted observation must be found once in the records or, where
records were dropped, the logged observations plus ``DROP_COUNT`` must equal the predicted
ones, and no key may hold more than its prediction.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``logacc_lanes_stall``
     - Every memory of ``mixed``, stuck cells at shared addresses so that the lanes of a
       group fail at the same step, random stuck, transition, deceptive read-destructive
       and intermittent cells. March C- and DiagRSMarch with retest 0 to 3, the hold policy
       and a stream that stalls, runs at random or is ready for random spans. Exact match,
       nothing dropped.
   * - ``logacc_mixed_pops``
     - The same faults. During the run, stream phases with ``CTRL[0]`` set (and a
       ``LOG_POP`` that must leave the holding register unchanged) alternate with
       register-window phases in which APB and TAP pop side by side, with TAP resets
       between TAP pops. The record left on a stalled stream is taken after ``CTRL[0]`` is
       cleared. Two runs with the hold policy must match exactly with nothing dropped. A
       third run with the drop policy and long stalls must overflow and balance, with no
       key above its prediction.
   * - ``logacc_overflow_cycles``
     - A stuck column and random cells under a microcode of one write element and five
       read elements. The stream is stalled until ``DROP_COUNT`` grows, then released
       until the log is empty, at least twice in one run, with the drop policy and with
       the hold policy and a short ``HOLD_TIMEOUT``. Balance of observations, no key above
       its prediction, ``DROP_COUNT`` never falls, and the overflow flags are set.
   * - ``logacc_repeat_merge``
     - Stuck, deceptive read-destructive and intermittent cells read by double and single
       reads with retest 3 to 7, on parallel and serial memories, run again and again with
       the log left unread. After every run ``DROP_COUNT`` equals the observations past a
       full repeat count and ``LOG_COUNT`` the number of keys. At the end every key is in
       exactly one record with its count, capped at 256.
   * - ``logacc_abort_prefix``
     - The faults of ``logacc_lanes_stall`` with the stream stalled at random, aborted at
       a random cycle. The records of each memory must equal the model's observations of
       the reads that the memory was given before the abort, counted at its SRAM port.
       Retest is off, because the specification does not say what a stop does to retests
       not yet sent.

What was run
------------

The figures of the last run of each check are given in the README, under Measured results,
with the make target that measured them. Checks that were not run, or did not pass, are
listed with their reasons in the known issues.

Formal proofs
-------------

The invariants that simulation misses most easily are proved with SymbiYosys on small
instances of the units. Each proof drives a unit through its own ports from a harness in
``formal/``. The harness plays the neighbouring units with free inputs, keeps only the rules
that those units guarantee by design, and states each property as a one-expression check on
registered state. The same properties are written as concurrent assertions in the bound
checkers (``rtl/checkers``), which run in every Verilator test of ``make test``.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs every task of every ``formal/*.sby`` file, up to four at a time (set
``FORMAL_JOBS`` to change this), each under a limit of 300 s (``FORMAL_TIMEOUT``). It prints
one line per task with its result, its engine and its depth, and fails if any task fails,
ends with an error, runs past its limit or stays undecided. A k-induction whose base case
passes while its induction step fails is undecided, so it fails too. Logs and traces are
written to ``build/formal``.

A proof is unbounded when it holds in every reachable state (abc pdr, or k-induction with
smtbmc). A bounded proof holds only in the first N cycles after reset, and its depth N is
given in the table below. Cover tasks show that the harness reaches the cases that the
proofs are about, and they fail if a cover statement is not reached within their depth.

Proofs and depths
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 30 30 18

   * - Task
     - Instance
     - Property
     - Engine and depth
   * - ``rl_sched_lane`` ``d4_mux2``, ``d3_mux1``, ``d6_mux2``, ``d8_mux4``, ``d4_mux4``
     - One parallel lane of depth 4, 3, 6, 8 and 4 with column-mux factor 2, 1, 2, 4 and
       4. Elements of depth to depth + 2 steps with one or two operations per step.
     - Every access of step k lands on the k-th address of the element order, for
       fast-column, fast-row and address complement, up and down. A plain access or second
       read is made exactly on the steps below the lane's depth, so every address is
       visited exactly once per element and masked steps make no access.
     - abc pdr, unbounded
   * - ``rl_sched_lane`` ``serial_d3_w2``, ``serial_d4_w3_mux2``
     - One serial lane of depth 3 and width 2 (mux 1), and of depth 4 and width 3 (mux 2).
       Groups of width to width + 2 bit positions.
     - As above, and accesses are made exactly on the bit positions below the lane's width.
     - abc pdr, unbounded
   * - ``rl_sched_budget`` ``budget``
     - ``rl_sched`` with two slots and three lanes, all 16 groups, any weights and budget,
       abort at any cycle.
     - The tokens in use never exceed the budget, including at abort and group end, and
       equal the sum of the costs latched by the running groups.
     - smtbmc k-induction of depth 14, unbounded
   * - ``rl_sched_budget`` ``visits``
     - As above, with lanes of depth 3, 4 and 2 in groups 0 to 3, which gives every
       grouping of the three lanes.
     - Every lane visits each of its addresses exactly once per element, across groups of
       mixed depth, slot reuse and aborts.
     - abc bmc3, bounded, depth 30
   * - ``rl_ora_log`` ``prove``
     - Fail log with ``FIFO_DEPTH`` 4, keys that differ in one bit of every record field,
       records arriving with a repeat count of 0 or 255, any readout by pop or stream,
       clear and hold policy.
     - Keys in the FIFO are unique, the entry count matches the pointers, every drop is
       counted once in ``dropped`` and sets the overflow flag, and every accepted
       observation is counted.
     - smtbmc k-induction of depth 1, unbounded
   * - ``rl_ora_log`` ``bmc``
     - As above.
     - Conservation per key: observations accepted equal those read out, held in the
       FIFO, in the pipeline and dropped, through merges, saturation and pops.
     - smtbmc, bounded, depth 11
   * - ``rl_ora_queue`` ``prove``
     - One parallel comparator lane of width 2 with retest off and its full lane queue.
     - Every failing read enters the queue exactly once, none is dropped while reads stop
       within the hold latency, and each leaves in order with its mismatch vector and
       address.
     - smtbmc k-induction of depth 24, unbounded
   * - ``rl_ora_retest`` ``prove``
     - One parallel comparator lane of width 2 with retest on, a retest count of 1 or 2
       chosen by the solver and held for the trace, single and double reads, stop at any
       cycle and any arbiter.
     - Every failing read enters its holder once, merges each of its retest results into
       its own holder, and enters the queue exactly once, in the cycle of its last retest
       result or, after a stop, when a new read takes its holder or its slot is quiet.
       Nothing else enters the queue. A read leaves the queue in order with its address,
       element, operation, background, second-read flag, failing bits, read vector,
       retest count and per-bit failing retest counts intact. No push meets a full queue
       or a full result store while reads and retests stop within the hold latency.
     - smtbmc k-induction of depth 12, unbounded
   * - ``rl_completion`` ``prove``
     - Command executor with a watchdog of up to 3 cycles and run and repair sides that end
       within 3 cycles of their stop or start.
     - A running command ends within the watchdog plus the drain plus one cycle, aborted
       or not. While commands are outstanding one completes at least every 8 cycles.
       Every accepted command posts exactly one completion record, in order, and the
       status FIFO never overflows.
     - smtbmc k-induction of depth 12, unbounded
   * - ``rl_reject`` ``prove``
     - ``rl_access`` without the TAP, 2 memories, any APB traffic that keeps to the
       protocol.
     - Every APB transfer ends within 6 cycles of its setup phase, and a malformed command
       write ends with ``pslverr`` and is never queued. This is inside the 64-cycle bound
       of the specification.
     - smtbmc k-induction of depth 24, unbounded

The harness rules are those of the neighbouring units: configuration registers hold still
while a run is busy (the lock of the register file), a sequencer steps its positions in
order and stalls at will, reads stop three cycles after a lane raises its hold (the slot
hold register, the sequencer operation register and the lane request register), and the
arbiter takes only what a lane offers and frees what it took. The completion proof also
asserts the order of the commands in the executor queue (sequence number, opcode and source
of every waiting entry and of the running command), because the k-induction needs these
invariants to close. They are proved together with the properties and are never assumed.
The retest proof plays the sequencer as seen from one lane. After a read, or after the
second read of a double read, nothing is sent until its results are known. A group whose
reads all passed sends its next read 3 cycles after its last compare at the earliest. A
failing group sends its first retest 4 cycles after that compare (the slot result
register, the retest counter, the sequencer operation register and the lane request
register). The retests of the first read go before those of the second, only to a read
that failed in this lane, and any of them may be delayed. A stop drops the retests not yet
sent. A new run starts only when the lane is idle, and the slot is reported quiet only
after its run has ended and its last read has reached the compare. The harness keeps its
own holders and counts as the reference and asserts the holder, queue and result-store
state of the lane against them, because the k-induction needs these invariants to close.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Checker
     - Properties that match the proofs
   * - ``rl_sched_checker``
     - Tokens in use never above the budget and equal to the costs taken, exactly-once
       visits per element, the address of every access against the element order, masked
       steps and bit positions
   * - ``rl_ora_log_checker``
     - Unique keys, occupancy, observation conservation through the log and through
       readout, drops counted and flagged
   * - ``rl_ora_checker``
     - No push into a full lane queue or retest result store, at most two failing reads of a
       lane outside its queue and none when the lane is idle, a read queued exactly at its
       last retest result and never at an earlier one, conservation of failing bits from
       the comparators to the log
   * - ``rl_access_checker``
     - APB transfers end within their bound, malformed command writes are rejected and
       never queued, runs end within the watchdog and the stop time, one completion record
       per accepted command in sequence order
   * - ``rl_tap_checker``
     - Every TAP access that reaches the core is answered within 64 core cycles
