Verification
============

The block is checked by a module-based SystemVerilog testbench against a transaction-level
reference model, by three unit testbenches, by SymbiYosys proofs at small sizes, by line,
branch and cover-point coverage, and by a table of 30 one-line RTL mutants. The model and
the tests are written from the specification. Expected records, flags, verdicts and cycle
counts come from the model or from an independent implementation in the testbench (the
exhaustive spare search of the rl_bira unit testbench and the CRC-32 of the eFuse image),
never from the design.

Testbench
---------

The testbench top (``dv/tb``) instantiates ``rl_top`` with behavioural SRAMs and drives it
through an APB4 bus-functional model, a TAP bus-functional model, an eFuse model and a
record-stream sink that can stall or take records at random. The SRAMs take injected faults
of 15 kinds: stuck-at, transition, two address-decoder faults, incorrect read,
read-destructive, deceptive read-destructive, state, incorrect-read, read-destructive and
deceptive read-destructive coupling, read and write disturb coupling, retention and
intermittent faults that fire with a set probability. Every test is self-checking and prints
its progress and a pass or fail line.

Every build is made with Verilator ``--assert``, and every test runs with
``+verilator+rand+reset+2`` on its own seed. The top-level builds also use
``--x-initial unique``, so each top-level test starts from a random initial state with every
assertion on. The unit testbenches are built without it. The bound checkers of
``rtl/checkers`` are compiled into every top-level build, so their assertions run in every
top-level test.

Configurations
~~~~~~~~~~~~~~

The top-level tests are tasks in ``dv/tests``, one file for each feature, with the helpers
that several files use in the ``*_common.svh`` files. Each test file dispatches its own tests
by the name given with ``+TEST``, one ``initial`` process per test that starts with
``initial begin : run_<test>`` and ends with a line ``end``. You add a test file with one
include line in ``dv/tests/tb_tests.sv``. A build holds the dispatch processes of only the
tests that the test list runs on its configuration, because the inlined test tasks make up
most of its C++, so another test name is an unknown test on that build.

Each row of ``dv/tests/test_list.txt`` names a test, a configuration and a seed, and can add
plusargs. A configuration is one Verilator build. Every top-level configuration uses the
default ``NUM_SLOT`` (8), ``FIFO_DEPTH`` (64) and ``UCODE_DEPTH`` (32).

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
   * - ``slots``
     - 10 memories, each in a group of its own, group 5 serial and group 8 of weight 2, so
       that all 8 slots can run at once
   * - ``many``
     - 64 small memories in 8 groups, group 7 serial
   * - ``default``
     - The default build table of 64 memories
   * - ``nobira``, ``noserial``, ``notap``
     - ``mixed`` built without rl_bira, the serial collar or the TAP
   * - ``unit_bira``
     - Unit testbench of ``rl_bira`` with 64 memories, random fail maps checked against an
       exhaustive search
   * - ``unit_log64``, ``unit_log4``
     - Unit testbench of the fail log at 64 and 4 entries
   * - ``unit_regs``
     - Unit testbench of the C register header against ``rl_access``, at the default sizes
       and in a build without rl_bira and the TAP at 8 memories
   * - ``netlist``
     - The 3 memories of the layout wrapper around the synthesized netlist. It is built
       only by ``make pnr`` (``syn/netlist_march.sh``), never by ``make test``

The ``unit_regs`` build starts with ``dv/unit/regs/rl_regs_gen.py`` (see Check runner),
which compiles a small C program that includes ``sw/rl_regs.h`` (gcc, C99, warnings as errors) and writes
every macro into the build folder as a SystemVerilog constant. The testbench compares the
constants with ``rl_pkg`` and with the register map of the specification, and uses them as
software would, through APB and the TAP, with stand-ins for the scheduler, the repair unit
and the fail log. It covers the mapped offsets, reset values, access types, strobes, the
lock, validation and status codes, command and record fields, the power-on step counts of
both builds, results, repair words and the ``REGACC`` bits. A macro that the generator's
table does not list, a header line it cannot parse, a missing gcc or a constant that the
testbench does not use fails the build. The include guard is the only macro left out. The
eFuse word macros are compared with the repair word of ``rl_pkg`` and the image format of
the specification, without an image being loaded through ``rl_repair``.

You can run a single test with
``python3 dv/run/run_tests.py --build-dir build/sim --jobs 2 --config mixed --filter NAME``,
where ``NAME`` is a regular expression on the test name.

Test plan
---------

The tables below name, for each requirement, the tests of the test list, the bound
checkers (which run in every top-level test) and the proof tasks of ``make formal`` that
check it.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Target
     - Tests
     - Configurations
   * - Diagnosis: at least 98% of at least 2,000 single and double fault injections match
       the model, misses printed
     - ``diagnosis_campaign`` (parallel and serial memories)
     - ``many``
   * - Repair: no false repairable verdict over 5,000 random fail maps, at least 97% of
       repairable maps repaired
     - ``repair_campaign`` (through the top level, four seeds of at least 1,260 maps,
       serial memories in every fourth iteration, repaired maps tested again),
       ``repair_campaign_serial`` (serial memories alone, four seeds of at least 100 maps),
       ``bira`` (analysis alone, two seeds), ``store_limit_boundary``,
       ``store_limit_random``
     - ``many``, ``unit_bira``, ``mixed``
   * - Test time: model count plus at most 2 cycles per element boundary per group
     - ``test_time``, and the fault-free runs of ``march_c_clean``, ``group_depth_mix``,
       ``group_mux_mix``, ``serial_march`` and ``pause_step_advance``
     - ``mixed``, ``corner``, ``many``
   * - Bad commands: error status within 64 cycles
     - ``cmd_malformed``, ``tap_reject_time``, ``error_register``, proof ``rl_reject``
     - ``mixed``, ``nobira``, ``noserial``, ``notap``

Campaigns
~~~~~~~~~

The campaigns run on ``many``, whose group 7 holds its 8 serial memories beside 56 parallel
ones.

``diagnosis_campaign`` injects one single or double fault into each memory of a run, until
at least 2,000 injections are made, and repeats each double fault in the next run of its
memory in the other order. The runs take DiagRSMarch, March C-, a random microcode program
and a pause program for retention faults in turn, with retest on every fifth run. Runs 4 to
7 of every 8 enable the serial memories with the parallel ones, and their random programs
hold at most one write per element, each element with a random shift direction, as serial
groups require. An injection matches when the records and the pass/fail flag of its memory
equal the model's. Every miss is printed with its faults, and the test prints the matches
per fault kind and those of parallel and serial memories apart.

``repair_campaign`` puts fuse spares on about a third of the memories and stuck cells, rows
and columns into every memory of an iteration, runs March C-, applies the merged repairs and
runs March C- again. Every fourth iteration adds the serial memories. A parallel map is
repairable when the model's exhaustive search covers its failing cells, and repaired when the
memory passes the second run. A serial read locates one faulty cell per word (see Fault
location in the specification), so the analysis of a serial memory does not see every
failing cell. A serial map is therefore judged against an exhaustive search over its injected
stuck cells that no fuse spare replaces. As in the power-on rounds, a serial memory that
still fails with the verdict repairable or repairable unconfirmed gets a second merged apply
and a run of its group. It counts as declared repairable when a run gives it the verdict
repairable or when it passes a run after a merged apply, and as repaired when it passes
after one or two merged applies. Each miss is printed with its defects, spares and verdicts.
The test fails on a false repairable verdict of either kind of memory, on a serial verdict
that differs from the model's, and when fewer than 97% of the repairable parallel maps are
repaired. It prints the serial share apart.

``repair_campaign_serial`` runs the same iterations on the serial memories alone and fails
when fewer than 97% of their repairable maps are repaired. It is listed as a known failure
(see Known issues).

The table gives the CPU seconds of the campaign lines of the test list. Both versions were
measured by hand with the test runner (``--config many --filter campaign``, three job slots)
on the shared 8-core machine, one after the other.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test and seeds
     - Parallel memories only
     - Now
   * - ``diagnosis_campaign`` 1
     - 21
     - 105
   * - ``repair_campaign`` 1 to 4, at least 1,260 maps each
     - 70 to 73 each, 284 in all
     - 95 to 99 each, 389 in all
   * - ``repair_campaign_serial`` 1 to 4, at least 100 maps each
     - not run
     - 90 to 94 each, 365 in all

Run one line after the other by hand, the serial memories add about 550 CPU seconds to
``make test``. The diagnosis campaign grows
most, because a serial group repeats every step for each bit position of its widest memory.

Invariants
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Tests
   * - Every element visits each address of every memory exactly once, in its order
     - ``rl_sched_checker``, ``group_depth_mix``, ``group_mux_mix``, ``ucode_orders``,
       ``ucode_either_orders``, ``dr_last_down``, proofs ``rl_sched_lane`` and
       ``rl_sched_budget`` ``visits_lane0`` to ``visits_lane2``
   * - No fail record is lost or duplicated, overflow sets a sticky flag and counts drops
     - ``rl_ora_log_checker``, ``rl_ora_checker``, ``log_readout_timing``,
       ``log_wordline_hold``, ``log_merge_pop_race``, ``log_stuck_column_overflow``,
       ``log_pop_same_cycle``, ``log_repeat_saturate``, ``log_hold_release``,
       ``log_hold_timeout``, ``log_hold_timeout_stream``, ``log_hold_space``, the ``lane_``
       tests, unit test ``ora_log``, proofs ``rl_ora_log``, ``rl_ora_queue`` and
       ``rl_ora_retest``
   * - Running groups never exceed the power budget
     - ``rl_sched_checker``, ``admit_budget_eight``, ``admit_budget_random``, proof
       ``rl_sched_budget`` ``budget``
   * - Every command ends in a status within a fixed bound
     - ``rl_access_checker``, ``rl_tap_checker``, ``abort_run``, ``abort_race``,
       ``watchdog_timeout``, ``register_lock``, ``completion_fifo_full``, ``repair_abort``,
       proof ``rl_completion``

Corner cases and bad input
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Tests
   * - A double read at the last address in down order
     - ``dr_last_down``, and with retest ``lane_last_address_retest``
   * - A 4-word memory grouped with a 16K-word one
     - ``group_depth_mix`` and ``test_time`` on ``corner``
   * - Fail-log overflow under a stuck column
     - ``log_stuck_column_overflow``
   * - A fault that fails only on retest
     - ``retest_only``, ``lane_retest_only_lanes``
   * - A fuse image with a CRC error merged with new repairs
     - ``fuse_crc_merge``, once after a CRC error and once after a header error, each
       followed by a fuse-only apply and a write-back of the merged image
   * - Intermittent cells
     - ``retest_intermittent``, ``serial_intermittent``, ``diagnosis_campaign``
   * - Corrupted fuse images (CRC, header, range, missing acknowledge)
     - ``fuse_load``, ``apply_status``, ``defect_fuse_image``, ``fuse_crc_merge``
   * - Illegal opcodes, reserved bits, out-of-range groups and addresses
     - ``cmd_malformed``, ``reg_unmapped``, ``error_register``
   * - Abort or reset in the middle of an element or a command
     - ``abort_run``, ``abort_race``, ``repair_abort``, ``reset_mid_traffic``,
       ``reset_mid_command``, ``soft_reset``
   * - TAP reset during a run or a TAP access
     - ``tap_reset_run``, ``tap_reset_handshake``, ``tap_reset_reject``,
       ``tap_tck_stopped``

Resets
~~~~~~

``reset_mid_traffic`` asserts the core reset alone while records stream and commands wait,
starts an APB read inside the reset and an APB write in the first cycle after it, checks the
reset value of every register and the idle outputs, and then runs March C-.
``reset_mid_command`` asserts it in a fuse read, in a chain shift, with a TAP access on its
way into the core and with an APB transfer waiting. ``tap_reset_run``,
``tap_reset_handshake`` and ``tap_reset_reject`` assert the TAP reset alone during a run and
at many points of a TAP access, and ``tap_tck_stopped`` powers on with TCK stopped and the
TAP held in reset. ``soft_reset`` covers the soft reset command.

Meeting points
~~~~~~~~~~~~~~

The tests of the ``dv/tests/tb_concurrent_*_tests.svh`` files drive two requests at one
register, queue or log. Where the APB port races the TAP, the test first measures on ``irq``
how many cycles each port takes from its start to the register space. It then sweeps the start
of the APB transfer over the TAP arrival, so that one round of each sweep brings both accesses
to the register space in the same cycle. The outcome of every round is checked against the
order that the specification gives. Where the specification leaves the order free, the test
checks that every request ends exactly once and that the outcome changes only once along the
sweep.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Requests that meet
     - Outcome checked
     - Test
   * - APB and TAP write, or one reads while the other writes, ``IRQ_ENABLE``
     - APB first
     - ``meet_register_write``
   * - A clear of ``IRQ_STATUS[1]`` or ``ERROR`` and a rejected access of the other port
     - APB first, the bit stays set
     - ``meet_error_clear``
   * - A clear of ``IRQ_STATUS[0]`` and a completion record
     - The bit stays set
     - ``meet_completion_clear``
   * - APB and TAP command writes at the last free entry or with room for both, a TAP
       command at a full queue, a TAP command against an APB ``CSTAT_POP`` of a full status
       FIFO, and ``CSTAT_POP`` from both ports
     - APB first, ``QUEUE_FULL``, one head per pop
     - ``meet_command_queue``
   * - Commands written as the power-on sequence starts, and soft reset after it
     - Steps hold their entries, verdicts return to not tested
     - ``meet_power_on_command``
   * - ``CLEAR_LOG`` or ``SOFT_RESET`` written during a run that logs records
     - Queued behind the run
     - ``meet_clear_queued``
   * - ``ABORT`` at every step of the power-on sequence and in its chain shifts
     - Own statuses, then ``ABORTED``
     - ``meet_abort_power_on``
   * - ``ABORT`` at every point of a ``REPAIR_APPLY`` chain shift, commands queued behind
     - Old or new repairs in every collar together
     - ``meet_abort_chain``
   * - ``ABORT`` swept one cycle at a time across the activation of a ``REPAIR_APPLY`` (merge
       clear and set) and across the record of a ``REPAIR_APPLY`` and of a ``FUSE_LOAD``
     - Status, spare outputs, ``REPAIR_LO`` and ``REPAIR_HI``, the merged image,
       ``FUSE_STATUS`` and a later fuse-only apply as the abort cycle rule gives them, and
       ``fuse_req`` low from the abort's ``pready``. The ``default`` row sweeps the
       activation only
     - ``abort_apply_sweep``
   * - ``ABORT`` swept across the end of a run, a command queued behind
     - At every point the exact status of the ABORT cycle rule, and records, FAIL, TESTED and
       verdicts equal to the model for the reads each memory made; the load behind posts
       ``ABORTED`` and is flushed or stopped with its image discarded
     - ``meet_abort_end``
   * - ``ABORT`` at every cycle of a run whose reads all fail
     - Reads in flight are logged, one record per read
     - ``meet_abort_reads``
   * - ``ABORT`` while the group holds on a full log
     - Ends within the hold timeout, every observation logged or dropped
     - ``meet_abort_hold``
   * - ``ABORT`` swept across the watchdog limit, a command queued
     - ``ABORTED`` exactly when the abort comes before the watchdog's stop cycle, ``TIMEOUT``
       from it on; the command behind always posts ``ABORTED``
     - ``meet_watchdog_abort``
   * - A command written right after ``ABORT``, over APB and racing from the TAP
     - Not flushed when the abort comes first
     - ``meet_abort_command``
   * - ``ABORT`` and a TAP reset close together, TAP and APB commands queued
     - One ``ABORTED`` per command
     - ``meet_abort_tap_reset``
   * - ``WATCHDOG`` reached in the cycle a run ends
     - The limit swept one cycle at a time, the status exact by the watchdog cycle rule (a
       record in the very cycle the count reaches the limit gives OK), the command behind runs
     - ``meet_watchdog_end``
   * - TAP reset during a rejected TAP write and during a TAP ``LOG_POP``
     - Performed once or not at all
     - ``meet_tap_reset_access``
   * - Five TMS ones after 1 to 41 ``REGACC`` bits, and an update after 50 bits
     - No access, then the last 46 bits
     - ``tap_partial_shift``
   * - APB and TAP pops while the log drains to the stream
     - Pops do nothing, the stream matches the model
     - ``meet_stream_pops``
   * - ``CTRL[0]`` set or cleared over APB as the TAP pops, stream stalled
     - APB first, every record read once
     - ``meet_stream_switch``
   * - Microcode writes during a run, and a TAP microcode write against the ``RUN`` write
     - ``LOCKED``, the run keeps its program
     - ``meet_ucode_run``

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
       Retest is off, because the specification did not yet say what a stop does to
       retests not yet sent when the test was written.

Comparator lanes
~~~~~~~~~~~~~~~~

The ``lane_`` tests load the comparator lanes as hard as the specification allows and check
every run against the model: the log as a multiset with repeat counts and retest classes,
``DROP_COUNT``, the balance of observations, the overflow flags, pass/fail flags and
verdicts. They also compare the reads at each SRAM port, retest reads included, with the
reads that the model makes, so a retest sent to a lane that passed, or one too many or too
few, is caught even when it changes no record. A cell that inverts every read (an
intermittent cell that always fires) makes a lane fail the same reads on every run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``lane_group_flood``
     - Every lane of each group of two or more memories fails the reads of the first steps
       of every up and down element together, with stuck wordlines and stuck columns on top.
       DiagRSMarch, March C- and a double-read microcode, retest 0, 1 and 7, both policies,
       the stream stalled at random or the log read only after the run. Exact match where
       nothing may drop, balance where the log overflows.
   * - ``lane_double_read_split``
     - Intermittent and deceptive read-destructive cells give double reads whose first read
       fails and second passes, and the reverse, on parallel and serial lanes, with retest
       1 to 7, so that the retests of a first read come after its second read.
   * - ``lane_retest_only_lanes``
     - Words that fail every read in one bit beside rarely failing cells, at addresses shared
       by the lanes of a group, so that several lanes hold retest-only bits at one step, and
       at addresses where only one lane fails and the others must not be retested.
   * - ``lane_last_address_retest``
     - Failing, deceptive and intermittent cells at address 0 and at the last address of
       every lane, down elements of every scheme ending with a double read, retest 1 to 7.
       On ``corner`` the 4-word memory shares its group with the 16K-word one.
   * - ``lane_wide_back_to_back``
     - The 144-bit memory alone in its group fails every bit of every read, up to eight
       reads per step across element boundaries, beside a serial memory that fails every
       read. Retest 0, 1 and 7, the stream ready, stalled at random or read at the end.
       The configurations have no 144-bit memory with a column-mux factor of 8, so the
       4-word 144-bit memory of ``mixed`` (factor 1) stands in for it.
   * - ``lane_stop_retest``
     - ``ABORT`` a few cycles after a chosen failing read, and ``WATCHDOG`` set to the time of
       a failing read, with retest 1 to 7. The records of each memory must equal the model's
       prediction for the reads it was given at its SRAM port, each failing read classified
       over the retests it received. The status must be exact for both stops, and each
       memory's verdict must be the complete run's verdict when it made every read (retests
       included) and incomplete otherwise. The test fails unless both stops cut reads short of
       their retests and some stopped run leaves a memory with every read made.
   * - ``lane_conservation``
     - Two runs into a log that is read only afterwards, so that the second merges into the
       first, with retest 0 to 7, both policies and a stalled, random or unused stream.
       ``LOG_COUNT`` after the runs must equal the records then read, ``DROP_COUNT`` must
       never fall, and the observations handed over must equal the logged records, their
       repeat counts and ``DROP_COUNT``.

Units and features
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Area
     - Tests
   * - Registers and build parameters
     - ``reg_reset``, ``reg_access``, ``reg_strobe``, ``reg_pprot``, ``reg_unmapped``,
       ``build_features``, ``log_holding_registers``, ``error_register``, unit test ``regs``
       (the C register header)
   * - TAP
     - ``tap_idcode_bypass``, ``tap_regacc``, each also on a row with its own TCK
       (``+TCK_NS``)
   * - March programs and fault models
     - ``march_c_clean``, ``march_faults``, ``ucode_orders``, ``ucode_either_orders``,
       ``pause_step_advance``, ``background_pattern``, ``intra_word_faults``
   * - Serial collar and fault location
     - ``serial_march``, ``serial_stuck_sweep``, ``serial_mid_word``, ``serial_two_faults``,
       ``serial_log_volume``, ``serial_coupling``, ``serial_intermittent``,
       ``serial_same_direction``, ``serial_column_repair``, ``serial_parallel_mix``,
       ``serial_masked_cover``
   * - Repair, eFuse image and defective spares
     - ``fuse_load``, ``apply_status``, ``autostart_merge``, ``repair_busy``,
       ``repair_abort``, ``repair_fuse_names``, ``defect_rerun``, ``defect_soft_reset``,
       ``defect_power_on``, ``defect_fuse_image``, ``poweron_confirm``,
       ``poweron_confirm_wrong``, ``poweron_serial_masked``

``serial_masked_cover`` and ``poweron_serial_masked`` use two maps of one column slice of a
serial memory of 8 bits and 8 rows, in which stuck-at-1 cells of bit 7 (and in the second map
also of bit 2) hide stuck-at-0 cells below them, so that no allocation covers the memory.
``serial_masked_cover`` gives memory 7 of ``default`` March C-, a merged apply and March C-
again until the hidden cells fail, one slice per row of the test list. Every run must give
repairable unconfirmed while the analysis covers its located failures and unrepairable once the
hidden cells fail, never repairable, and every apply must take exactly the stuck columns.
``poweron_serial_masked`` powers on with both maps on memory 8 of ``mixed``. Under DiagRSMarch
both maps must read repairable unconfirmed after step 2 and unrepairable after round 1 and at
``done``, with round 2 left out and the step records as the model predicts them.

Checks
------

Each check is one make target. CI runs the first six with ``bash .ci/run``, through their
block targets (see Check runner). The last three run outside CI, because the synthesis and
the layout take hours on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Target
     - What it runs
     - In CI
   * - ``make lint``
     - Verilator ``-Wall`` and slang on ``rl_top`` of the default, no_bira, no_serial and
       no_tap builds, each with the bound checkers. The testbench and the formal harnesses
       are not linted
     - yes
   * - ``make elab``
     - Yosys with read_slang on the same four builds, without the checkers. ``check
       -assert`` fails on an undriven, multiply driven or combinational-loop net, and any
       latch cell fails the build
     - yes
   * - ``make test``
     - Every row of the test list on its configuration and seed, 900 CPU seconds per
       test. It fails on a failing test that ``dv/tests/known_failures.txt`` does not list
       and on a configuration that does not build. It prints the worst bad-command time
       of the run
     - yes
   * - ``make coverage``
     - The line, branch and cover-point report over the coverage builds, which are every
       configuration of ``make test`` except ``many`` and ``default``
     - yes
   * - ``make formal``
     - Every task of ``formal/*.sby``
     - yes
   * - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv`` against the one test that the row names
     - yes
   * - ``make synth``
     - Full-size synthesis for ASAP7 and timing at the slow corner before placement
     - no
   * - ``make synth-pnr``
     - The same for the layout build of ``syn/rl_pnr_top.sv``
     - no
   * - ``make pnr``
     - The OpenROAD flow on the layout build, part by part, and the two netlist checks on
       its synthesized netlist: the reset from X in Icarus, and the ``march_faults`` test
       on the ``netlist`` configuration under Verilator
     - no

Check runner
~~~~~~~~~~~~

Each check target runs one block target per block of the repository. For the memory BIST
these are ``make lint-mbist``, ``elab-mbist``, ``test-mbist``, ``coverage-mbist``,
``formal-mbist`` and ``mutants-mbist``, and ``make lint`` runs every ``lint-`` target, and so
on. A block joins a check with its target in the list of that check in the ``Makefile`` and
a chain of its targets in ``.ci/run``.

``.ci/run`` installs the system packages that the checks use and runs the block targets in
chains. The targets of a chain run in turn and the chains run side by side. The memory BIST
has three chains: ``test-mbist`` and then ``coverage-mbist``, which reads the data of the
test run, ``mutants-mbist`` alone, and ``lint-mbist``, ``elab-mbist`` and ``formal-mbist`` in
turn. Each output line carries its target's name in brackets. The run ends with the wall time
and CPU seconds of each target, the CPU seconds of the package installation, the sum of the
CPU seconds of each block's targets, and the CPU seconds of the whole run with its children.
A CI machine may have only 2 cores, where the run takes about its CPU time divided by two, so
the checks are planned by these CPU seconds. Under ``make -j`` the check command also runs
its targets side by side, and coverage waits for a test run named on the same command line.

``make test`` and ``make mutants`` take every Verilator run, C++ compile job and test run
from a GNU make jobserver. Run alone, each opens its own pool of ``JOBS`` slots (the number
of cores unless you set ``JOBS``). Under ``make -j`` or ``.ci/run`` they use the caller's
pool instead, so the two can run together without loading the machine past its cores.
``.ci/run`` opens one slot per core. ``make lint`` and ``make formal`` run up to four
processes each outside the pool. The test runner starts the build of ``many`` first, because
it runs the four seeds of the repair campaign, which can run side by side, then that of
``mixed``, which runs most of the tests, and then the others by their number of tests. Within
each build the tests that run for minutes start first, so that a machine with two cores does
not end the run waiting on one of them. The mutant run starts the mutants of each test as
soon as that test has passed on the clean build.

Before a build is verilated, one step of the test runner writes the sources that the build
reads from its own folder, and ``make test`` and ``make mutants`` both call it. For a
top-level build it copies ``dv/tests`` and blanks in the copy the dispatch process of every
test that the build does not run, keeping the line numbers, so the tasks of those tests are
never compiled. The build fails if a test that it should run has no dispatch process or has
two. For the ``unit_regs`` build it runs ``dv/unit/regs/rl_regs_gen.py`` on
``sw/rl_regs.h``. ``--build-only`` builds the configurations and runs no test.

The C++ optimization level is chosen per kind of code. The generated files that hold only
test processes are compiled at ``-O0``, as Verilator's code that runs once, because those
processes spend almost all of their time suspended. The evaluation code is compiled at
``-O1``, except in the builds whose tests run for seconds only (``default``, ``noserial``, the
two fail-log unit builds and the register header unit build), which compile it at ``-O0``.
The generated files of a top-level build that are smaller than 400 KB are compiled in
groups of about that size (``GROUP_BYTES``), after the files of the test processes have been
taken apart, because starting the compiler and loading the precompiled header cost about as
much as the code of a small file. Compiled by hand one job at a time, a ``notap`` build of one
test took 118 CPU seconds with one object per file and 76 with the groups, and its test ran
equally fast. With three job slots on the shared machine, the test runner built every
configuration of the test list in 1,305 CPU seconds (156 to verilate, 1,149 to compile), where
it had taken 2,038 with one object per file on the RTL of version 1.0 (``--build-only``, not a
make target). The mutant builds keep one object per file (see below). ``-O2`` for the evaluation code
of ``mixed`` took 38% more compile time and made ``poweron_smoke`` 20% slower, and ``-O2`` for
Verilator's run-time library changed nothing measurable, so neither is used.

The C++ compiler runs through ccache. Its cache sits in the build folder (``build/sim/ccache``
and ``build/mutants/ccache``, or ``build/ci/ccache`` for the whole CI run), so it works with an
empty home folder, and a later run compiles only what has changed. The mutant run builds each
configuration that its rows name once without a mutant, with the tests that those rows name,
and checks that each of those tests passes there. Each mutant is then built with the same
sources and options except its own file, one object per generated file, so ccache serves
every object that the mutant leaves unchanged. Mutant builds turn off Verilator's DFG
optimizer (``-fno-dfg``), which numbers its temporaries across the whole design, because with
it a one-line change renumbers them in every generated file and no object is reused. A mutant
whose generated headers differ from those of the clean build gets no object from the cache,
because every object includes all of them, so its evaluation code is compiled at ``-O0``
instead of ``-O1``, which takes less CPU time. A mutant's test is stopped at its first failed
check, a line ``[cycle] ERROR:`` of a top-level test or ``ERROR cycle`` of a unit testbench,
because that check already fails the test. The simulator's output is line-buffered
(``stdbuf -oL``) so that the line reaches the log at once. ``--ids`` and ``--units`` run part
of the table.

The time limits count CPU seconds, so that a busy machine with few cores does not time out a
check that an idle one passes. A test stops at 900 CPU seconds (``--timeout`` of the test
runner), a mutant's test at 20 times the CPU seconds of its clean run and at least 600, and a
proof at 300 CPU seconds (``FORMAL_TIMEOUT``). Each of them is also stopped after four times
its limit in wall time, and a check stopped at a limit fails.

Each build prints its verilate and compile CPU seconds and each test its run CPU seconds. The
test runner ends with the CPU seconds of each build and of its test runs, and the mutant run
with those of its clean builds, clean runs, mutant builds and mutant runs.

Simulation speed
~~~~~~~~~~~~~~~~

Verilator evaluates every combinational block in every cycle, whether or not a register takes
its result. Wide searches whose result only a stage register takes are therefore functions
called inside that register's process, which Verilator runs only in the cycles that load the
stage, while synthesis builds the same logic as from a combinational block. This is done for
the combination search and the line placement of ``rl_bira_pivot``, and for the round-robin
pick, the fail event and the per-bit record of ``rl_ora_arb``. The count planes of
``rl_ora_store`` add a retest one plane at a time on whole vectors, and the row loop of the
lane queue and the entry loop of the fail log run only in cycles that write. Each change was
proved equivalent to the code before it: a Yosys miter of the two versions of the module,
proved sequentially equivalent by ABC ``dprove`` (``rl_bira_pivot`` and ``rl_ora_arb`` at the
default parameters, ``rl_ora_store`` for 144-bit, 21-bit and serial lanes, ``rl_ora_log`` at
64 and 4 entries). A mutant of each new module fails the same check.

The table gives the CPU seconds of single tests before and after these changes. They were
measured by hand, not by a make target: both versions were built with the Verilator command
and compile options of the test runner (coverage on for ``mixed``, off for ``many``) with the
same tests, and each pair ran side by side on the shared 8-core machine. The campaign rows
were measured before the campaigns included serial memories (see Campaigns).

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16

   * - Test and seed
     - Build
     - Version 1.0
     - Now
   * - ``march_faults`` 1
     - ``mixed``
     - 2.7
     - 1.7
   * - ``poweron_smoke`` 1
     - ``mixed``
     - 34.7
     - 21.0
   * - ``lane_group_flood`` 1
     - ``mixed``
     - 86.1
     - 48.9
   * - ``lane_double_read_split`` 1
     - ``mixed``
     - 100.5
     - 59.9
   * - ``serial_stuck_sweep`` 2, default program
     - ``mixed``
     - 25.3
     - 15.7
   * - ``repair_campaign`` 1, 1,260 maps, parallel memories only
     - ``many``
     - 80.9
     - 66.1
   * - ``diagnosis_campaign`` 1, parallel memories only
     - ``many``
     - 24.0
     - 20.4

A profile of ``lane_group_flood`` (perf on a build with Verilator ``--prof-cfuncs``) put about
6% of the time in the combination search of ``rl_bira_pivot`` and 7% in the fail arbiter
before the changes, and neither above 1% after them. The rest is spread over the units and
the bound checkers, with about 12% in Verilator's run-time checks of assertion control and 6%
in the log sums and duplicate-key check of ``rl_ora_log_checker``. The CRC loops of the eFuse image builder
take under 1% of a ``mixed`` test and under 0.3% of the repair campaign, so they are left as
they are.

Coverage
~~~~~~~~

The coverage builds carry Verilator line coverage and user cover points
(``--coverage-line --coverage-user``). The data of every test is merged, and
``scripts/coverage.py`` folds every instance and configuration into one count per source
point of ``rtl/``, leaving the bound checkers out. A line counts as hit when any point that
spans it was hit, and a branch arm is each ``if``, ``else`` or ``case`` arm and each side of
a conditional expression. The check fails below 90% of lines or of branches, on a cover
point of ``dv/cover`` that is never hit unless ``dv/cover/known_misses.txt`` lists it, on an
exclusion that matches no point, and on a test that left no data. Every exclusion in
``dv/cover/exclusions.txt`` carries its reason. Both lists are empty. The holes are written
to ``build/sim/coverage_report.txt``.

Note that the 64-memory builds are not instrumented, so their tests add nothing to the
coverage figures. Instrumented, they came to about 370 MB of C++ each in ``make test``,
which does not compile within the CI time.

Mutants
~~~~~~~

The mutant table holds 30 one-line RTL faults, 15 in control logic and 15 in data logic,
split over the units by their lines of logic (access 9, ora 6, sched 4, bira 4, repair 4,
seq 2, collar 1). ``python3 scripts/mutants.py draw`` drew each line once with ``shuf`` from
the eligible lines of its unit, and each mutant is the first operator of its kind, from a
fixed list of 18, that matches the line. Every row gives the old text, the new text and the
test that must catch it. The table was committed before any run, and later draws only add
rows. Two rows have left it: row 29 did not build and the line of row 28 was gone, so rows
31 and 32 were drawn in their place.

``make mutants`` first builds each configuration that the rows need and runs each named test
on the clean design, which must pass. It then applies every row to a copy of its file,
builds it and runs the row's test with a cycle limit of four times the clean cycle count,
and at least 100,000 cycles above it. A mutant is killed when its test fails, the cycle
limit included. The test is stopped at its first failed check, since that check already
fails it, and a failed assertion stops the simulation by itself. The target fails on a
survivor without a waiver, a build error, a run that ends only by the wall-clock limit, a
row whose old text has left its file, or more than two waivers. Each row stores the current
line of its drawn text. A row whose text has moved is run on the nearest line that holds it,
and ``python3 scripts/mutants.py renumber`` stores that line in the table.

Rows 6 and 11 survive and are waived as equivalent, each with its argument in its waiver field.
Row 11 sets ``pausing`` when a slot accepts a start (line 447 of ``rl_seq.sv``), and it is
proved equivalent with eqy. ``python3 scripts/mutant_equiv.py 11`` applies the row to a copy of
``rl_seq.sv`` and runs ``formal/mutant_11.eqy``, which compares the original and the mutated
slot at their ports through the flat-port wrapper ``formal/rl_seq_equiv.sv``, as one slot with
the default ``UCODE_DEPTH`` (32). ``pausing``, the slot state and the decisions taken from them
(``start_accept``, ``running``, ``cursor_ready`` and ``enter``) are left unmatched, so that the
partitions that read ``pausing`` hold the whole path from a start through ``STATE_LOAD`` to
``STATE_RUN``. The slot state and ``pausing`` start from their reset values. Every other
register is matched by name and cut into a free input that both sides share, so the proof
covers any values of those registers. Every one of the 419 partitions is proved by ``abc pdr``,
which is unbounded, so the proof has no depth. The check is run by hand, outside CI, because CI
does not install eqy. Measured by hand with that command, it took 225 CPU seconds with three
jobs. Row 6 rests on its written argument alone, and no eqy or mcy proof has been run for it.

The mutant of row 31 reorders delayed-assignment members of the generated root class, and
that of row 27 renames a trigger member, whose name is a hash of its expression. Every object
includes that class, so none of their objects comes from the compiler cache, and their
evaluation code is compiled at ``-O0`` (see Check runner). In the run with the compiler cache
given below, each of these two rows took about 70 CPU seconds, against 7 to 21 for the other
rows, and each of their tests, slower at ``-O0``, failed within 60,000 cycles.

Where the test list holds a shorter test that kills a row's mutant, the row names that test,
so that the clean run is short as well. Row 16 names ``serial_same_direction``, which in
``make mutants`` trips the serial latency assertion of the collar checker about 1,950 cycles
in and passes without the mutant in 93,000 cycles. ``serial_stuck_sweep`` with seed 3,
which it named before, takes 1.1 million cycles in ``make test``.

The last run of ``make mutants-mbist`` killed 28 rows and left rows 6 and 11 as their
waivers state. An earlier run with the compiler cache, with two job slots on a machine shared
with other builds, used 728 CPU seconds: 149 for the two clean builds, 32 for the clean runs,
530 for the mutant builds and 17 for the mutant runs.

Formal proofs
-------------

The invariants that simulation misses most easily are proved with SymbiYosys on small
instances of the units, two of them only to a bound (see Proofs and depths). Each proof
drives a unit through its own ports from a harness in ``formal/``. The harness plays the
neighbouring units with free inputs, keeps only the rules that those units guarantee by
design, and states each property as a one-expression check on registered state. The same properties are written as concurrent assertions in the bound
checkers (``rtl/checkers``), which run in every top-level test of ``make test``.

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

There are 23 tasks: 13 unbounded proofs, 4 bounded proofs and 6 cover tasks (the ``cover``
task of ``rl_sched_lane``, ``rl_ora_log``, ``rl_ora_queue``, ``rl_ora_retest``,
``rl_completion`` and ``rl_reject``).

The visit tasks of ``rl_sched_budget`` run ABC's ``dc2`` and ``scorr`` before ``bmc3``.
These merge only logic and registers that are equal in every reachable state, so the
bounded claim is that of the harness as written.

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
   * - ``rl_sched_budget`` ``visits_lane0``, ``visits_lane1``, ``visits_lane2``
     - As above, with lane 0 of depth 2, lane 1 of depth 4 and lane 2 of depth 3 in groups 0
       to 3, which gives every grouping of the three lanes. Each task checks one lane on
       the whole scheduler, so that the three together check every lane.
     - Every lane visits each of its addresses exactly once per element, across groups of
       mixed depth, slot reuse and aborts.
     - abc bmc3 after ``scorr``, bounded, depth 30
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
     - smtbmc with bitwuzla, bounded, depth 11
   * - ``rl_ora_queue`` ``prove``
     - One parallel comparator lane of width 2 with retest off, its 8 queue rows and an
       arbiter that holds up to 4 taken reads.
     - Every failing read enters the queue exactly once, none finds it full while reads
       stop within the hold latency, nothing else enters, and each leaves in order with its
       mismatch vector, address, element, operation, background and second-read flag.
     - smtbmc k-induction of depth 12, unbounded
   * - ``rl_ora_retest`` ``prove``
     - One parallel comparator lane of width 2 with retest on, a retest count of 1 or 2
       chosen by the solver and held for the trace, single and double reads, stop at any
       cycle and an arbiter that holds up to 4 taken reads.
     - Every failing read takes a queue entry once and counts each of its retest results
       in its own entry. The entry is complete exactly once, in the cycle of its last
       retest result or, after a stop, once its slot is quiet, and nothing else completes.
       Retests come only for an open read, and no new read meets an open read of its own
       side. Only complete entries are offered, in order, each with its address, element,
       operation, background, second-read flag, read vector, retest count and per-bit
       failing retest counts intact. No read finds the queue full while first reads stop
       within the hold latency.
     - smtbmc k-induction of depth 12, unbounded
   * - ``rl_completion`` ``prove``
     - Command executor with a watchdog of up to 3 cycles and run and repair sides that end
       within 3 cycles of their stop or start.
     - A running command ends within the watchdog plus the drain plus one cycle, aborted
       or not. While commands are outstanding one completes at least every 8 cycles.
       Every accepted command and power-on step posts exactly one completion record, in
       order (the confirmation steps, which wait outside the queue, included), and the
       status FIFO never overflows.
     - smtbmc with bitwuzla, k-induction of depth 12, unbounded
   * - ``rl_reject`` ``prove``
     - ``rl_access`` without the TAP, 2 memories, any APB traffic that keeps to the
       protocol.
     - Every APB transfer ends within 6 cycles of its setup phase, and a malformed command
       write ends with ``pslverr`` and is never queued. This is inside the 64-cycle bound
       of the specification.
     - smtbmc k-induction of depth 24, unbounded

The harness rules are those of the neighbouring units: configuration registers hold still
while a run is busy (the lock of the register file), a sequencer steps its positions in
order and stalls at will, reads stop two cycles after a lane raises its hold (the sequencer
operation register and the lane request register), and the arbiter takes only what a lane
offers and frees what it took. The completion proof also asserts the order of the commands
in the executor queue (sequence number, opcode and source of every waiting entry and of the
running command), because the k-induction needs these invariants to close. They are
proved together with the properties and are never assumed.

The retest proof plays the sequencer as seen from one lane. After a read, or after the
second read of a double read, nothing is sent until its results are known. A group whose
reads all passed sends its next read 3 cycles after its last compare at the earliest. A
failing group sends its first retest 4 cycles after that compare (the slot result
register, the retest counter, the sequencer operation register and the lane request
register). The retests of the first read go before those of the second, only to a read
that failed in this lane, and any of them may be delayed. A lane hold stops only the first
read of a group, never a retest or a second read. A stop drops the retests not yet sent. A
new run starts only when no read of the lane is open or in flight, and the slot is reported
quiet only after its run has ended and its last read has reached the compare. The harness
keeps its own open reads, counts and queue order as the reference and asserts the entries,
pointers and rows of the lane against them, because the k-induction needs these invariants
to close.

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
     - No failing read without a lane queue row, at most two failing reads of a lane not yet
       complete and none when the lane is idle, a read complete at its compare with retest
       off, exactly at its last retest result with retest on and never at an earlier one,
       retest results only for an open read, a retest count and a run start only on idle
       lanes, one slot per lane while its reads are in flight, conservation of failing bits
       from the comparators to the log
   * - ``rl_access_checker``
     - APB transfers end within their bound, malformed command writes are rejected and
       never queued, runs end within the watchdog and the stop time, one completion record
       per accepted command in sequence order
   * - ``rl_tap_checker``
     - Every TAP access that reaches the core is answered within 64 core cycles

Synthesis and layout
--------------------

The flow is the stock OpenROAD flow for ASAP7, driven by ``syn/config.mk`` and one SDC
(``syn/constraint.sdc``). The core clock has a 2,350 ps period (425 MHz) and TCK 10,000 ps,
every port has a minimum and a maximum delay against its own clock, and the two clocks are
asynchronous. The port delays count from the clock pin of one flop inside the block, so after
clock-tree synthesis the logic outside is taken to sit behind the same clock tree, at each
corner. Against an ideal clock edge the 50 ps minimum input delay failed hold by the whole
insertion delay of the tree (about 250 ps at the slow corner). An SRAM macro is never the
reference, because the tree reaches the macro clock pins about 20 ps after the flops and every
hold requirement on a port would move by that much. Clock-tree synthesis repairs hold to 20 ps
above zero (``HOLD_SLACK_MARGIN``), because the parasitics of global routing have taken up to
8 ps of hold slack at the fast corner after a repair to zero. Timing is checked at the slow
(WC) and fast (BC) corners.

The two clocks meet only in the TAP handshake. The request, acknowledge, ready and
reset-notice levels each pass a two-flop synchronizer, and the SDC cuts the paths into its
first flop. The payload is not synchronized. It is the address, data and write bit of an
access, from TCK to the core, and its result and error on the way back. The register file
takes the payload two core cycles after the request can first reach its synchronizer, and the
TAP takes the result two TCK cycles after the acknowledge can. Each bus therefore has a
maximum delay of one period of the clock that takes it (2,350 ps and 10,000 ps), counted
without clock latency and with no hold check, in the path groups ``tap_request`` and
``tap_result``. The SDC declares no asynchronous clock group, because OpenSTA drops every path
between such groups, max-delay paths included. Any other path between the two clocks is timed
as a synchronous path against the 50 ps between their closest edges and fails, which shows a
crossing that the SDC misses. The timing script of ``make synth`` and ``make synth-pnr``
prints the worst path of each payload group and stops if a netlist with TAP flops has none.

Synthesis uses the slang front end and keeps the unit hierarchy, so that ABC maps one unit at
a time and the statistics give cells and flops per unit. The slang front end gives every
instance a module of its own. A collar drives whole signals of its own collar interface and
chain link, but each sequencer slot (``rl_seq``) drives only its own elements of the slot
interface, and the front end ties the other elements of such an output to x when the
hierarchy is kept. That leaves several drivers on one net, so ``syn/canonicalize.tcl`` runs
``syn/drop_x_drivers.py`` on the elaborated design to remove the x drivers. Before placement,
``make synth`` leaves out every path that starts at the reset synchronizer or passes the
unit-reset or soft-reset net, because those nets reach every reset flop without a buffer tree
until placement. The layout times them. Yosys took 189 minutes for the full-size design (37 of
them suspended), because the flow's hierarchical synthesis makes a module of every instance
and ABC maps each of the 64 lanes and 64 collars on its own.

Layout build
~~~~~~~~~~~~

``syn/rl_pnr_top.sv`` wraps ``rl_top`` with three ASAP7 fakeram macros, each behind a real
collar, with one slot, a 4-entry fail log and 4 microcode elements.

.. list-table::
   :header-rows: 1
   :widths: 15 35 25 25

   * - Memory
     - Macro
     - Collar
     - Group
   * - 0
     - ``fakeram7_256x32``
     - parallel
     - 0
   * - 1
     - ``fakeram7_64x21``
     - parallel
     - 0
   * - 2
     - ``fakeram7_128x64``
     - serial
     - 1

The macros have no redundancy pins, so the spare-row and spare-column outputs stay ports.
Their simulation models are in ``syn/models``. The netlist testbench uses the models in
``dv/tb/netlist``, which keep the array in the testbench SRAM so that faults can be injected.
If you change the memory table of the wrapper, change the ``netlist`` configuration of
``dv/tb/tb_cfg_pkg.sv`` and ``syn/tb_netlist_reset.sv`` with it.

The layout build is past the 40,000-cell line for one layout run, and three memories with one
slot are already its smallest sensible size. ``make pnr`` therefore lays it out part by part
from the same config and SDC. It synthesizes the wrapper once with the unit hierarchy kept,
starts the two netlist checks in the background on that whole netlist, and cuts five parts out
of it with ``syn/pnr_cut.tcl``: the memory side (the top level with the three macros, the
collars, ``rl_sched``, ``rl_seq`` and the glue, where the four large units are removed and
their connections become part ports), ``rl_ora``, ``rl_bira``, ``rl_access`` and
``rl_repair``. Each part runs floorplan, placement, clock tree, routing and finishing, two
parts at a time (``RL_PNR_PARTS``, ``RL_PNR_JOBS`` and ``NUM_CORES`` override the choice).
Every part port carries the port delays of the SDC, and paths between parts are not timed.
``syn/pnr_summary.py`` then prints one line per part and a total: routed or not, router DRC
count, worst setup and hold slack per corner and per clock, worst setup slack of each payload
group, cell count and area. It fails on a missing report, a figure it cannot parse, an
unrouted net, a DRC violation or a negative slack, and on an ``rl_access`` part without both
payload groups at both corners.

The last ``make pnr`` run, on the current RTL, passed in one go in 100 minutes on a machine
of 8 cores and 23 GB that ran simulations beside it: 2 minutes of synthesis, then the five
parts two at a time on four cores each (memory side 44 minutes, ``rl_ora`` 45, ``rl_bira`` 44,
``rl_access`` 29, ``rl_repair`` 17). The detailed routing of the memory side took 35 minutes
and peaked at 7.4 GB, so keep ``RL_PNR_JOBS`` at two on a machine of 24 GB that runs other
work. Its figures are in the README. The payload bounds of the TCK handshake are timed in the
``rl_access`` part at both corners.

Netlist checks
~~~~~~~~~~~~~~

Both checks run on the synthesized netlist of the layout build with the ASAP7 cell models
(``*RVT*.v`` and ``empty.v`` from the platform).

.. list-table::
   :header-rows: 1
   :widths: 18 25 57

   * - Check
     - Script
     - What it does
   * - Reset from X
     - ``syn/netlist_reset.sh``
     - Icarus, every flop unknown at time 0, both resets held for 20 cycles, then every
       control output must be 0 or 1 for 200 cycles
   * - March C- with faults
     - ``syn/netlist_march.sh``
     - Verilator (``--x-initial unique``, ``+verilator+rand+reset+2``, nonblocking models of
       the library's sequential cells), the ``march_faults`` test of the testbench on
       ``tb_top`` built with ``RL_NETLIST``, every record, flag and verdict compared with the
       reference model

Logic BIST subsystem
--------------------

The logic BIST subsystem has its own testbench in ``dv/lbist``, written from the Reedling-LBIST
interface specification by verifiers who did not read the RTL. It builds and runs with no
memory BIST file.

Testbench
~~~~~~~~~

``tb_lbist_top`` instantiates ``rl_lbist_top`` with its bound checkers, a behavioural core
(``tb_lbist_core``), an APB4 driver, a TDR driver that drives the Capture-DR, Shift-DR and
Update-DR states on ``tck`` as a TAP would, a tester driver for ``scan_clk``, ``scan_en`` and
the channels, and one clock monitor per ``cut_clk``. The clocks are free-running and
unrelated: ``clk`` at 425 MHz, ``tck`` and ``scan_clk`` at 100 MHz, and the domain clocks at
their own periods, each of which a test can change, stop (high or low) and restart. The
monitor counts the pulses of every capture and every shift phase, checks that no pulse is
narrower than half the shorter period of its sources, that the two pulses of a two-pulse
capture are exactly one domain period apart, and that no pulse falls outside functional mode,
a shift or a capture.

The core has chains of unequal length, each in one domain and spread over at least three
domains. Each flop captures a random function of two or three flops of any domain, drawn
from a seed. X sources capture a value that the reference model treats as unknown and the
core draws from a fill seed, so two fills give different values. Stuck-at faults hold a
flop's captured value, and a transition fault (slow to rise or slow to fall) acts only on a
capture edge that comes one domain period after a capture edge of the same domain, so only
the two-pulse capture detects it.

The reference model ``tb_lbist_model_pkg`` holds the PRPG, the phase shifter, the decompressor
with injection, the masks, the compactor with its register stage, the MISR, the bypass paths,
the staggered capture of the core in domain order with three-valued X propagation, and a
GF(2) encoder that solves the care bits of a test cube onto the channel bits of one shift
phase by Gaussian elimination. It predicts the signature and verdict of every LBIST run, the
chain contents after every compression or bypass shift phase and ``scan_out`` after every
``scan_clk`` edge.

Configurations
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Configuration
     - Build
     - Chains, channels in and out, domains
   * - ``default``
     - default
     - 64, 4, 4, 4
   * - ``notdr``
     - without the TDR
     - 64, 4, 4, 4
   * - ``wide``
     - default
     - 8, 16, 16, 3 (design-review finding L7)
   * - ``large``
     - default
     - 130, 3, 5, 5 (more chains than MISR inputs, so chains fold onto them)

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``lbist_smoke``, ``lbist_register_reset``, ``lbist_register_access``,
       ``lbist_register_lock``
     - Register reset values, read and write, reserved bits, unmapped offsets, strobes, and
       the configuration lock during a run and a tester session
   * - ``lbist_bad_commands``
     - Every rejection code in the order of the table, over APB and the TDR, each rejected in
       its access and in the ERROR register, and the cycles from the access to the rejection
   * - ``lbist_status_pass_fail``, ``lbist_status_clear``
     - Completion statuses, the interrupt, CLEAR_STATUS and W1C against a completion
   * - ``lbist_abort_shift``, ``lbist_abort_capture``, ``lbist_abort_last_cycle``,
       ``lbist_abort_sweep``, ``lbist_abort_switch``
     - ABORT in a shift, in a capture, in the cycle the run would post, swept through a run,
       and during a clock switch: one ABORTED, one interrupt, within the bound
   * - ``lbist_core_reset``, ``lbist_tdr_reset``, ``lbist_tdr_reset_handshake``,
       ``lbist_tdr_protocol``
     - Each reset alone in mid-traffic with an access in the first cycle after it ends; a TDR
       reset in every phase of the handshake (the access done once or not at all); short and
       long shifts and updates while not ready
   * - ``lbist_domain_stop``, ``lbist_tester_domain_stop``, ``lbist_slow_domain``,
       ``lbist_slow_entry``
     - A domain clock stopped in mid-capture (TIMEOUT naming it) and restarted (no late
       pulse, the next run passes), in LBIST and in a tester session; a domain at 1/16 of
       ``clk``; a slow domain at test-mode entry
   * - ``lbist_autostart_pass``, ``lbist_autostart_fail``, ``lbist_autostart_first_cycle``,
       ``lbist_autostart_error``, ``lbist_poweron_scan_stopped``
     - The power-on program with the model's signature and a wrong one, accesses in the
       first cycle, a power-on configuration that fails a check, and power-up from a random
       state with ``scan_clk`` held low
   * - ``lbist_reset_tester_scan_low``, ``lbist_reset_tester_scan_high``
     - A core reset in a compression session with ``scan_clk`` stopped low and stopped high
   * - ``lbist_scan_en_drop_compression``, ``lbist_scan_en_drop_bypass``
     - ``scan_en`` low for one ``scan_clk`` cycle: TESTER_PROTOCOL, no shift pulse during the
       capture, EXIT ends with ERROR
   * - ``lbist_exit_in_capture``, ``lbist_switch_timeout``, ``lbist_watchdog``
     - EXIT during a tester capture, a clock switch with ``scan_clk`` stopped, and the
       watchdog
   * - ``lbist_model_check``
     - The model's PRPG and MISR steps against values computed from the specification's
       equations
   * - ``lbist_run_basic``, ``lbist_run_faults``, ``lbist_stop_pattern``
     - Fault-free and faulty LBIST runs (stuck-at and transition, one and two pulses, every
       divider, unequal chain lengths) and stop patterns: pass or fail and the MISR equal to
       the model's
   * - ``lbist_campaign``
     - Many LBIST runs across faults, dividers, pulse counts and chain geometries, each
       compared with the model
   * - ``lbist_x_mask``
     - Chains with X sources masked, the model's signature under two random X fills
   * - ``lbist_transition_pulses``
     - Transition faults detected with two pulses and not with one, as the model predicts
   * - ``compression_random``, ``compression_encoded``
     - Compression shift phases from random channel data and from encoded cubes, with
       per-pattern masks: every chain load and ``scan_out`` after every edge against the
       model, and the encoder's rate over random cubes with 2% care bits
   * - ``bypass_data``
     - Data through the bypass paths, unused outputs low

The OCC has a unit testbench of its own (``dv/lbist/unit/occ``), with expected values from
the OCC rules of the specification: pulse counts, the handshake, stopped and restarted
clocks and reset with the clock stopped.

Checks
~~~~~~

The logic BIST subsystem has its own targets, which ``make lint``, ``make elab``,
``make test`` and ``make mutants`` run beside those of the memory BIST: ``lint-lbist``,
``elab-lbist``, ``test-lbist`` and ``mutants-lbist``. Coverage and proofs of the subsystem
are not run yet. ``make synth-lbist`` synthesizes its default build and runs outside CI.
Its SDC (``syn/lbist_constraint.sdc``) bounds the TDR payload as the memory BIST SDC bounds
the TAP payload (path groups ``tdr_request`` and ``tdr_result``). The chain ports,
``cut_scan_enable`` and ``test_mode`` carry port delays on ``scan_clk`` beside those on
``clk``, so that the compression and bypass paths are timed. Its timing script prints the
worst of these paths and fails on a negative setup slack.

Lint and elaboration read three builds, each with top ``rl_lbist_top`` and the checkers of
``rtl/rl_lbist_checkers.f``. Verilator runs with ``-Wall`` and the waivers of
``lint/lbist_waivers.vlt``, each of which gives its reason.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Build
     - File list
     - Parameters
   * - ``lbist_default``
     - ``rtl/rl_lbist_default.f``
     - defaults
   * - ``lbist_no_tdr``
     - ``rtl/rl_lbist_no_tdr.f``
     - defaults, without the TDR
   * - ``lbist_wide``
     - ``rtl/rl_lbist_default.f``
     - ``NUM_CHAIN`` 8, ``NUM_SCAN_IN`` 16, ``NUM_SCAN_OUT`` 16, ``NUM_DOMAIN`` 3, which
       leaves bypass outputs without a path

The elaboration fails on any latch, combinational loop, undriven or multiply driven net, as
for the memory BIST, with one exclusion. The clock-gate wrapper ``rl_clock_gate`` holds the
one intended latch, which keeps the enable steady while the gated clock is high. A latch is
left out only when it drives the wrapper's ``enable_latch`` wire and comes from the wrapper's
own source file. A latch added elsewhere, a latch named ``enable_latch`` in another module
and a second latch inside the wrapper were each tried in a scratch copy, and each failed the
check.

``make test-lbist`` runs ``dv/lbist/run/run_lbist.py`` on ``dv/lbist/run/test_list.txt``.
Its known failures are listed in ``dv/lbist/run/known_failures.txt``.

The subsystem's 30 mutant rows are rows 33 to 62 of the mutant table, drawn once with
``python3 scripts/mutants.py draw --block lbist --seed reedling-lbist-1`` over its units by
lines of logic, 15 in control and 15 in data logic. Each row names a test of the logic BIST
test list. The rows of a unit join ``make mutants-lbist`` when the unit's own tests pass.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 38

   * - Unit
     - Files
     - Rows
     - In ``make mutants-lbist``
   * - ``lbist_access``
     - ``rl_lbist_apb``, ``rl_lbist_regs``, ``rl_lbist_tdr``, ``rl_lbist_access``
     - 33 to 45
     - yes
   * - ``lbist_ctrl``
     - ``rl_lbist_ctrl``, ``rl_lbist_capture``, ``rl_lbist_watchdog``,
       ``rl_lbist_codec_clock``
     - 46 to 57
     - not yet, because row 53 survives (see Known issues)
   * - ``lbist_prpg``
     - ``rl_lbist_prpg``
     - 58, 59
     - yes
   * - ``lbist_compact``
     - ``rl_lbist_compact``
     - 60
     - yes
   * - ``lbist_occ``
     - ``rl_lbist_occ``
     - 61, 62
     - not yet, because row 61 survives (see Known issues)

Every row, in CI or not, was also run by hand with
``python3 scripts/mutants.py run --block lbist``. Rows 40 and 44 survive and are waived as
equivalent at the ports, with the reason in their waiver field. Rows 53 and 61 survive as
well (see Known issues), and every other row is killed. The testbench's cycle watchdog is
set by ``+max_cycles`` to four times the clean run's cycle count, and at least 100,000
cycles above it.

What was run and what was not
-----------------------------

The README gives, under Measured results, the last figure of each target with the target
that measured it. Where a target was missed, Known issues gives its best figure.

In CI
~~~~~

``.ci/run`` runs ``make lint``, ``make elab``, ``make test``, ``make coverage``,
``make formal`` and ``make mutants`` through their block targets (see Check runner), for the
memory BIST and for the logic BIST subsystem. Their figures come from the last whole
``.ci/run`` of the current RTL and tests on a clean clone with an empty home folder, on eight
cores, which passed (see Check times in the README). After the commit it ran on, only
documents changed, one condition of the model was rewritten in an equivalent form (the
serial, power-on and defective-spare tests were run again after it and passed) and the
masked serial tests took a shared helper in place of their own copy (both tests were run
again after it and passed). The last
runs on two cores were made on an earlier state of the tests. The logic BIST subsystem has no
coverage or formal target yet.

By hand only
~~~~~~~~~~~~

These checks run outside CI, because they take hours or a machine of their own:

* ``make synth`` at full size, last run on the current RTL (96 minutes in Yosys, at low
  priority beside a layout run). Its timing
  is before placement and at the slow corner only.
* ``make synth-lbist``, once on the current logic BIST RTL, with the clocks declared at the
  ports only (no generated clocks at the codec clock mux and the ``cut_clk`` outputs).
* ``make synth-pnr``, on the layout build.
* ``make pnr``, which also runs the two netlist checks on the synthesized netlist of the
  layout build: the reset from X in Icarus, and ``march_faults`` on the ``netlist``
  configuration under Verilator. Its run on the current RTL routed all five parts with no
  DRC violation and no negative slack at either corner, and both netlist checks passed.

A few figures of Known issues and of this page come from runs that no target makes: the
comparison of the nonblocking flop models with the library models in Icarus, the profiles of
``serial_stuck_sweep`` and ``lane_group_flood``, the CPU time of tests built without
coverage, the CPU time of single tests before and after the simulation-speed changes, the
equivalence proofs of those changes, the CPU time of the campaign lines before and after
the serial memories joined them, and the dense serial probe of Serial repair target missed.

Not run
~~~~~~~

The following is not run by any target or by hand:

* ``.ci/run`` on a machine that has only 2 cores. The 2-core figure comes from a run pinned to
  two cores of an 8-core machine whose other six cores were busy.
* For the logic BIST subsystem: coverage, proofs, timing with generated clocks at both
  corners, ``make pnr`` and the netlist checks.
* Placement, routing and any timing after placement of the full-size design, and its
  timing at the fast corner. Only the layout build is laid out, part by part, and paths
  between its parts are not timed.
* Top-level RTL simulation with ``NUM_SLOT``, ``FIFO_DEPTH`` or ``UCODE_DEPTH`` below its
  default. These sizes are reached only by the netlist test of ``make pnr`` (1 slot, 4 log
  entries, 4 elements), by the fail-log unit testbench at 4 entries and by the formal
  harnesses.
* Lint and elaboration of the layout build. ``make lint`` and ``make elab`` read the four
  shipped builds at their default sizes, and the layout build is read only by synthesis.
* Line and branch coverage of the ``many`` and ``default`` builds (see Coverage).
* Simulation of the full-size netlist. Both netlist checks run on the layout build only.
* Proofs at full size. Every proof runs at the small size that its table row gives, and two
  of the properties are proved only to a bound.
* An equivalence proof of mutant row 6 (row 11 has one, run by hand).
* A mutant against any test other than the one its row names.
