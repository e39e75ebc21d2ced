# Reedling-MBIST

Reedling-MBIST is a memory built-in self-test, diagnosis and repair controller for up to 64
embedded SRAMs, written in SystemVerilog. It runs march programs of up to 32 elements on groups
of memories in lockstep, with double reads for deceptive read-destructive faults, logs every
failing cell in a deduplicating fail log, analyses redundancy over two spare rows and two spare
columns per memory, and applies soft repairs from an eFuse image and from its own analysis.

Version 1.0. Every feature of the specification is in the RTL and wired into the top, and
the layout build passes `make pnr` part by part. The open items are listed under Known
issues.

```
 APB4 ──┐                                              ┌── fail-record stream
 TAP ───┤ rl_access ── commands, configuration ─ rl_sched (groups, tokens,
        │  registers, TAP DR + handshake,          lane routing, address
        │  command queue, microcode,               counters, masking)
        │  status, log readout        │                 │ one op per lane
        │      │ microcode            │                 │
        │      └────── rl_seq x NUM_SLOT (march engines)
        │                                               │
        │                               rl_collar x NUM_MEM ── SRAM x NUM_MEM
        │                                     │ read data, 2 register stages
        │                               rl_ora (compare lanes, serial location,
        │                                     │  retest classes, lane queues,
        │                                     │  dedup fail FIFO)
 eFuse ─┴─ rl_repair ── repair chain ──▶ collars     │ fail events
              │  merge ◀── allocations ── rl_bira ◀──┘
```

## Features

- APB4 slave and IEEE 1149.1 TAP with a register-access data register, one register space.
- Command validation at write time, a 4-deep command queue, one completion record per accepted
  command, abort, run watchdog and a configuration lock while commands are pending.
- March programs from microcode (32 elements of up to 8 operations: r0, r1, w0, w1, dr0, dr1,
  pause) or from the built-in March C- and DiagRSMarch with double reads.
- Up, down and either orders, fast-column, fast-row and address-complement schemes, solid,
  checkerboard, row stripe, column stripe and bit-index backgrounds on physical parity.
- Up to 8 groups at once under a power-token budget, with shallower and narrower memories of a
  group masked so that every memory sees each of its addresses exactly once per element.
- Parallel and bidirectional serial collars, read data pipelined in two stages.
- Serial fault location: the built-in programs alternate the shift direction on serial
  groups, and a failing serial read is located from a pass opposite to the last write, so a
  stuck cell is logged and repaired at its own bit. Reads that cannot be located are logged
  as suspect, kept from the analysis, and make the verdict repairable unconfirmed.
- Retest of failing reads with stable, intermittent and retest-only classes.
- A 64-entry fail log that merges identical failures, counts every dropped observation, drains
  to a record stream or through per-source holding registers, and can hold the groups when full.
- Built-in redundancy analysis (online must-repair, pivoting at group end), per-memory verdicts.
- Defective-spare flags kept until core reset and never allocated again, carried in the eFuse
  image (version 2) so that the next power-on avoids those spares too.
- eFuse image load with CRC-32 (versions 1 and 2), merge with new repairs, soft-repair chain
  shift and verify, and a power-on sequence started by `autostart` that reruns the groups of
  unconfirmed serial repairs and merges again, in up to two rounds.
- Build parameters remove rl_bira, the serial collar or the TAP.

The documents are in `doc/`: the Reedling-MBIST interface specification (ports, registers,
commands, fail records and every rule that the tests check), Verification (test plan,
configurations, what each check runs, coverage, mutants, formal proofs and what is not run),
Design review and Known issues. Software sees the block through the register header in
`sw/`.

## Build parameters

`rl_top` takes the parameters below. Their ranges and the fields of the memory table are
given under Build parameters in the interface specification.

| parameter | default | sets |
| --- | --- | --- |
| `NUM_MEM` | 64 | number of memories |
| `MEM_TABLE` | `DEFAULT_MEM_TABLE` of `rl_pkg` | per memory: depth, width, column-mux factor, collar mode, token weight and group |
| `NUM_SLOT` | 8 | groups that can run at once |
| `FIFO_DEPTH` | 64 | fail-log entries |
| `UCODE_DEPTH` | 32 | microcode elements |
| `HAS_BIRA`, `HAS_SERIAL`, `HAS_TAP` | 1 | whether rl_bira, the serial collar and the TAP are built |

Four builds are shipped, each with its own file list in `rtl/`. The three reduced builds set
a define that clears one of the feature parameters.

| build | file list | define |
| --- | --- | --- |
| default, every feature | `rl_default.f` | none |
| without rl_bira | `rl_no_bira.f` | `RL_NO_BIRA` |
| without the serial collar | `rl_no_serial.f` | `RL_NO_SERIAL` |
| without the TAP | `rl_no_tap.f` | `RL_NO_TAP` |

## Folders

| folder | content |
| --- | --- |
| `rtl/` | RTL by unit, file lists per build and the bound checkers (`rl_checkers.f`) |
| `dv/` | testbench (`tb/`), reference model and behavioural SRAMs (`model/`), tests and test list (`tests/`), unit testbenches (`unit/`), cover points (`cover/`), mutant table (`mutants/`), runner (`run/`) |
| `formal/` | SymbiYosys harnesses |
| `lint/` | Verilator waivers |
| `scripts/` | lint, elaboration, formal, coverage and mutant scripts |
| `syn/` | synthesis and layout scripts, constraints, layout wrapper and macro models |
| `doc/` | interface specification, verification, review table, known issues |
| `sw/` | C register header, checked against the RTL by the `regs` unit test of `make test` |
| `.ci/` | CI entry point |

## Running the checks

The checks need Verilator 5, slang, Yosys with read_slang, SymbiYosys with yices and ABC,
and ccache. CI runs `bash .ci/run`, which installs the system packages it uses and then runs
the targets of the check command, printing the time and CPU seconds of each, and fails if
any target fails:

```
make lint elab test coverage formal mutants
```

CI runs the targets as three chains side by side: `make test` and then `make coverage`,
which reads the data of the test run, `make mutants` alone, and `make lint`, `make elab` and
`make formal` in turn. Each output line carries its target's name in brackets. Under
`make -j` the same command also runs its targets side by side, and coverage waits for test.

`make test` and `make mutants` take every Verilator run, C++ compile job and test run from a
GNU make jobserver. Run alone, each opens its own pool of `JOBS` slots (the number of cores
unless you set `JOBS`). Under `make -j` or `.ci/run` they use the caller's pool instead, so
the two can run together without loading the machine past its cores. `.ci/run` opens one
slot per core. `make lint` and `make formal` run up to four processes each outside the pool.
The test runner starts the build of `many` first, because it runs the repair campaign (four
seeds of 1,260 maps or more, which can run side by side), then that of `mixed`, which runs
most of the tests, and then the others by their number of tests. The mutant run starts the
mutants of each test as soon as that test has passed on the clean build.

A testbench build compiles only the tests that run on it. Verilator inlines each test task
into the process that dispatches it, and these processes make up most of the C++ of a build.
The test runner therefore copies `dv/tests` into the build folder and blanks in the copy the
dispatch process of every test that the build does not run, keeping the line numbers, so the
tasks of those tests are never compiled. A test that runs on a build without its dispatch
process fails as an unknown test, and the build fails if a test it should run has no
dispatch process or has two. `--build-only` builds the configurations and runs no test.

The C++ optimization level is chosen per kind of code. The generated files that hold only
test processes are compiled at `-O0`, as Verilator's code that runs once, because those
processes spend almost all of their time suspended (about 1% of a run in a profile taken by
hand). The evaluation code is compiled at `-O1`, except in the builds whose tests run for
seconds only (`default`, `noserial`, the two fail-log unit builds and the register header
unit build), which compile it at `-O0`. The top-level builds keep one object per generated
file. Within each build the tests that run for minutes
start first, so that a machine with two cores does not end the run waiting on one of them.

The C++ compiler runs through ccache. Its cache sits in the build folder (`build/sim/ccache`
and `build/mutants/ccache`, or `build/ci/ccache` for the whole CI run), so it works with an
empty home folder, and a later run compiles only what has changed. The mutant run builds each
configuration that its rows name once without a mutant, with the tests that those rows name,
and checks that each of those tests passes there. Each mutant is then built with the same
sources and options except its own file, one object per generated file, so ccache serves
every object that the mutant leaves unchanged. Mutant builds turn off Verilator's DFG
optimizer (`-fno-dfg`), which numbers its temporaries across the whole design, because with
it a one-line change renumbers them in every generated file and no object is reused.
A mutant whose generated headers differ from those of the clean build gets no object from
the cache, because every object includes all of them, so its evaluation code is compiled at
`-O0` instead of `-O1`, which takes less CPU time (see Mutants in the Verification page).
A mutant's test is stopped at its first failed check, a line `[cycle] ERROR:` of a top-level
test or `ERROR cycle` of a unit testbench, because that check already fails the test. The
simulator's output is line-buffered (`stdbuf -oL`) so that the line reaches the log at once.
`--ids` and `--units` run part of the table.

The time limits count CPU seconds, so that a busy machine with few cores does not time out a
check that an idle one passes. A test stops at 900 CPU seconds (`--timeout` of the test
runner), a mutant's test at 20 times the CPU seconds of its clean run and at least 600, and a
proof at 300 CPU seconds (`FORMAL_TIMEOUT`). Each of them is also stopped after four times
its limit in wall time, and a check stopped at a limit fails.

Each build prints its verilate and compile CPU seconds and each test its run CPU seconds. The
test runner ends with the CPU seconds of each build and of its test runs, the mutant run with
those of its clean builds, clean runs, mutant builds and mutant runs, and `.ci/run` with the
wall time and CPU seconds of each target and the CPU seconds of the whole run, children
included.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, checkers included. Waivers are in `lint/verilator_waivers.vlt`, each with its reason |
| `make elab` | Yosys reads every shipped build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | builds each testbench configuration, with the tests that run on it, and each unit testbench with Verilator and runs `dv/tests/test_list.txt`; ends with `N passed, N failed`. The C++ of every build is compiled in groups that share `JOBS` job slots with the running tests. All builds but the two 64-memory ones carry line, branch and cover-point coverage |
| `make coverage` | line and branch coverage of `rtl/` (checkers left out) over the coverage builds, and every cover point of `dv/cover/` by name; fails below 90% of lines or of branches or on a missed cover point. It reuses the data of the last `make test` when no source has changed since, and runs the suite otherwise. Exclusions are in `dv/cover/exclusions.txt`, each with its reason |
| `make formal` | SymbiYosys proofs at small sizes, up to four at a time; one line per proof with its result, engine and depth, and a failure on any proof that fails, errors, times out or stays undecided |
| `make mutants` | builds each deliberate test bug of `dv/mutants/mutants.tsv` from a copy of its file, runs the row's test on it and prints one line per row; fails on a survivor without a waiver, a build error, a gone row or a test that fails without the mutant |
| `make synth` | full-size synthesis for ASAP7 with the unit hierarchy kept, cells and flops per unit, slow-corner timing with OpenSTA |
| `make synth-pnr` | the same for the layout build of `syn/rl_pnr_top.sv` |
| `make pnr` | OpenROAD flow on the layout build, the two netlist checks, and the routed summary |

### Check times

A CI machine may have only 2 cores, and there the time of `.ci/run` is its CPU time divided
by two, so the checks are planned by the CPU seconds that `.ci/run` prints. A run on 2 cores
must stay under about 12,000 CPU seconds to end within 100 minutes.

One whole `.ci/run` of the current RTL and scripts on a clean clone, with an empty home folder
and nothing else running on 8 cores, passed in 2,086 s and 15,493 CPU s, package installation
included. Its targets took:

| target | wall s | CPU s |
| --- | --- | --- |
| `make lint` | 87 | 219 |
| `make elab` | 400 | 376 |
| `make test` | 2,072 | 11,698 |
| `make coverage` | 6 | 5 |
| `make formal` | 275 | 566 |
| `make mutants` | 1,251 | 2,621 |

Of the 11,653 CPU s that the test runner counts in `make test`, 417 went to Verilator, 4,158
to the C++ compile and 7,079 to the tests, 5,302 of them the 139 tests of the `mixed` build
and 787 the four seeds of the repair campaign on `many` (190 to 205 CPU s each). The longest
test is `poweron_abort_decide` on `mixed` (335 s). A run on 2 cores has not been measured
(see Known issues).

## Measured results

The figures of `make test`, `make coverage`, `make formal`, `make mutants`, `make lint` and
`make elab` come from the one passing `.ci/run` of the current RTL and scripts under Check
times. Those of `make synth`, `make synth-pnr` and `make pnr` come from their last runs,
made by hand outside CI. Targets not yet met are listed under Known issues with their best
figures.

| item | target | result | measured by |
| --- | --- | --- | --- |
| test suite | every test passes | 193 of 193 | `make test` |
| bad commands | error status within 64 cycles | APB worst case 4 cycles; TAP worst case 3 cycles from the command's arrival at the core side of the TCK handshake to its error status | `make test` (`cmd_malformed`, `tap_reject_time`) |
| test time | model count plus at most 2 cycles per element boundary per group | every measured group equals the model count exactly, 0 cycles at each boundary | `make test` (`test_time`) |
| diagnosis | at least 98% of at least 2,000 single and double fault injections match the model | 2,016 of 2,016 match (100%) over 15 fault types | `make test` (`diagnosis_campaign`) |
| repair, through the top level | 0 false repairable, at least 97% of repairable maps repaired | 5,132 maps over four seeds, 3,193 repairable by exhaustive search, 3,193 repaired (pass March C- again after the merged apply), 0 false repairable | `make test` (`repair_campaign`, seeds 1 to 4) |
| repair, analysis alone | 0 false repairable, at least 97% of repairable maps repaired | seed 1: 5,002 maps, 2,485 repairable, 2,485 repaired, 0 false repairable; seed 2: 5,003 maps, 2,491 repairable, 2,491 repaired, 0 false repairable (defective-spare flags in about a quarter of the maps) | `make test` (unit test `bira`) |
| serial fault location | a stuck cell at every bit of 8- and 16-bit serial memories logged at its own bit | passed under March C- and DiagRSMarch, stuck-at-0 and stuck-at-1, with the repair by one spare column and the passing rerun | `make test` (`serial_stuck_sweep`, `serial_column_repair`) |
| line and branch coverage | 90% each | 96.1% of lines (2,688 of 2,796), 94.2% of branches (1,106 of 1,174) of `rtl/`, no exclusions (builds other than the 64-memory ones) | `make coverage` |
| cover points | every point hit | 91 of 91 | `make coverage` |
| formal | every proof decides | 23 of 23 tasks passed: 13 unbounded proofs, 4 bounded proofs (depth 11, and depth 30 for each of the three scheduler lanes) and 6 cover tasks, 482 CPU s in all, the longest task 73 CPU s | `make formal` |
| mutants | every one of 30 killed, at most two waived | 28 of 30 killed, 2 waived as equivalent (rows 6 and 11, reset values that are never read) | `make mutants` |
| register header | `sw/rl_regs.h` agrees with the RTL | 2,956 of 2,956 checks pass: every header macro against the package and the register behaviour of `rl_access` (default build, and 8 memories without rl_bira and the TAP) | `make test` (unit test `regs`) |
| lint | clean on every build | clean on default, no_bira, no_serial, no_tap | `make lint` |
| elaboration | no latch, loop or bad net | clean on every build | `make elab` |
| CI time | 30 minutes on 8 cores, under 100 minutes on 2 cores | not met: 2,086 s (34.8 minutes) and 15,493 CPU s on 8 cores with nothing else running (see Check times). On 2 cores not measured; at 15,493 CPU s it would take at least 7,747 s (129 minutes) | `.ci/run` (`make lint elab test coverage formal mutants`) |
| full-size synthesis | within the block budget of about 110,000 flops and 400,000 cells, no negative setup slack at 425 MHz, slow corner | cells not met: 1,032,052 cells and 111,473 flops on the current RTL (per unit under Full-size synthesis). Timing met: +287.1 ps worst setup slack and 0 ps total negative slack at the slow corner before placement, worst path between two CRC registers of the eFuse image builder, with the paths of the unbuffered reset nets left to the layout (see Known issues) | `make synth` |
| collar size | about 2,000 cells for a 144-bit parallel collar | 144-bit parallel collars 2,186 to 2,227 cells and 425 flops, 64-bit serial collars 2,099 to 2,123 cells and 214 flops, the 64 collars 104,870 cells and 14,712 flops (about 11,000 cells per collar before, when each collar saw the whole 64-memory interface), from the per-instance statistics of the 64-memory run | `make synth` |
| comparator lane flops | lanes of the default table within the block budget of about 110,000 flops | 144-bit lane 1,478 flop bits (4,926 before), 72-bit 902, 39-bit 638, 32-bit 582, 21-bit 494, serial lane 443. The 64 lanes of the default table hold 43,384 flops in 362,507 cells (125,513 flops before) | `make synth` |
| layout build size | under 40,000 cells for one layout run | 68,405 cells and 9,099 flops (`rl_ora` 17,329, `rl_bira` 16,938, `rl_access` 12,677, `rl_repair` 8,852, `rl_sched` 5,265, collars 4,906, `rl_seq` 2,428), +461.4 ps worst setup slack at the slow corner before placement, so it is laid out part by part (memory side, `rl_ora`, `rl_bira`, `rl_access`, `rl_repair`) | `make synth-pnr` |
| layout | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, 425 MHz and 100 MHz | met on the current RTL, part by part: in each of the five parts every net is routed, with 0 router DRC violations and positive setup and hold slack at both corners. Worst setup slack (WC) and hold slack (BC): memory side (14,759 cells and 3 macros) core clock +882.9 and +14.8 ps, TCK +5,940.0 and +20.6 ps; `rl_ora` (16,269 cells) +812.1 and +19.3 ps; `rl_bira` (15,825 cells) +607.2 and +19.5 ps; `rl_access` (13,165 cells) core clock +634.5 and +14.6 ps, TCK +2,861.7 and +38.0 ps; `rl_repair` (8,946 cells) +211.2 and +16.6 ps. Paths between parts are not timed | `make pnr` |
| netlist reset | every control output known after reset from X | passed (Icarus) on the 68,405-cell netlist that `make pnr` cut into parts | `make pnr` (`syn/netlist_reset.sh`) |
| netlist March C- | the netlist test matches the model | passed on the same netlist: March C- 10 records for 10 observations, DiagRSMarch 96 for 96, no difference | `make pnr` (`syn/netlist_march.sh`) |

## Synthesis and layout

The flow is the stock OpenROAD flow for ASAP7, driven by `syn/config.mk` and one SDC
(`syn/constraint.sdc`). The core clock has a 2,350 ps period (425 MHz) and TCK 10,000 ps,
every port has a minimum and a maximum delay against its own clock, and the two clocks are
asynchronous. The port delays count from the clock pin of one flop inside the block, so
after clock-tree synthesis the logic outside is taken to sit behind the same clock tree, at
each corner. Against an ideal clock edge the 50 ps minimum input delay failed hold by the
whole insertion delay of the tree (about 250 ps at the slow corner). An SRAM macro is never
the reference, because the tree reaches the macro clock pins about 20 ps after the flops and
every hold requirement on a port would move by that much. Clock-tree synthesis repairs hold
to 20 ps above zero (`HOLD_SLACK_MARGIN`), because the parasitics of global routing have
taken up to 8 ps of hold slack at the fast corner after a repair to zero. Timing is checked
at the slow (WC) and fast (BC) corners. Synthesis uses the slang front end and keeps the
unit hierarchy, so that ABC maps one unit at a time and the statistics give cells and flops
per unit. The slang front end gives every instance a module of its own. A collar drives
whole signals of its own collar interface and chain link, but each sequencer slot (`rl_seq`)
drives only its own elements of the slot interface, and the front end ties the other
elements of such an output to x when the hierarchy is kept. That leaves several drivers on
one net, so `syn/canonicalize.tcl` runs `syn/drop_x_drivers.py` on the elaborated design to
remove the x drivers. Before placement, `make synth` leaves out every path that starts at
the reset synchronizer or passes the unit-reset or soft-reset net, because those nets reach
every reset flop without a buffer tree until placement. The layout times them.

### Full-size synthesis

`make synth` of the default 64-memory build gives, per unit:

| unit | cells | flops | area um^2 |
| --- | --- | --- | --- |
| `rl_ora` | 485,046 | 50,993 | 59,258.0 |
| `rl_bira` | 170,433 | 23,124 | 22,480.8 |
| `rl_repair` | 125,481 | 8,893 | 14,206.6 |
| collars (64) | 104,870 | 14,712 | 13,168.8 |
| `rl_sched` | 73,872 | 7,497 | 9,533.0 |
| `rl_seq` | 41,956 | 2,688 | 4,519.0 |
| `rl_access` | 30,388 | 3,564 | 3,774.5 |
| total | 1,032,052 | 111,473 | 126,941.7 |

OpenSTA at the slow corner, before placement and with the reset paths left to the layout,
gives +287.1 ps worst setup slack and 0 ps total negative slack at 425 MHz. The worst paths
run between the CRC registers of the eFuse image builder (`u_repair/u_image`).

A 144-bit comparator lane is about 13,200 cells and 1,478 flops, and the fail arbiter
(`rl_ora_arb`) 98,039 cells and 2,417 flops. Yosys took 189 minutes (37 of them suspended), because the flow's
hierarchical synthesis makes a module of every instance and ABC maps each of the 64 lanes
and 64 collars on its own.

### Layout build

`syn/rl_pnr_top.sv` wraps `rl_top` with three ASAP7 fakeram macros, each behind a real collar,
with one slot, a 4-entry fail log and 4 microcode elements.

| memory | macro | collar | group |
| --- | --- | --- | --- |
| 0 | `fakeram7_256x32` | parallel | 0 |
| 1 | `fakeram7_64x21` | parallel | 0 |
| 2 | `fakeram7_128x64` | serial | 1 |

The macros have no redundancy pins, so the spare-row and spare-column outputs stay ports.
Their simulation models are in `syn/models`. The netlist testbench uses the models in
`dv/tb/netlist`, which keep the array in the testbench SRAM so that faults can be injected.
If you change the memory table of the wrapper, change the `netlist` configuration of
`dv/tb/tb_cfg_pkg.sv` and `syn/tb_netlist_reset.sv` with it.

The layout build synthesizes to 68,405 cells and 9,099 flops (`make synth-pnr`), past the
40,000-cell line for one layout run, and three memories with one slot are already its
smallest sensible size. `make pnr` therefore lays it out part by part from the same config
and SDC. It synthesizes the wrapper once with the unit hierarchy kept, starts the two
netlist checks in the background on that whole netlist, and cuts five parts out of it with
`syn/pnr_cut.tcl`: the memory side (the top level with the three macros, the collars,
`rl_sched`, `rl_seq` and the glue, where the four large units are removed and their
connections become part ports), `rl_ora`, `rl_bira`, `rl_access` and `rl_repair`. Each part
runs floorplan, placement, clock tree, routing and finishing, two parts at a time
(`RL_PNR_PARTS`, `RL_PNR_JOBS` and `NUM_CORES` override the choice). Every part port carries
the port delays of the SDC, and paths between parts are not timed. `syn/pnr_summary.py` then
prints one line per part and a total: routed or not, router DRC count, worst setup and hold
slack per corner and per clock, cell count and area. It fails on a missing report, a figure
it cannot parse, an unrouted net, a DRC violation or a negative slack.

The last `make pnr` run on the current RTL was made in two goes from the same netlist, config
and SDC. The first synthesized the wrapper, cut the five parts, passed both netlist checks and
took the memory side and `rl_ora` through global routing, two parts at a time on two cores
each, and was stopped in their detailed routing. The second resumed those two parts at
detailed routing on three cores each, then laid out `rl_access` and `rl_repair` on four cores
each and `rl_bira` on six, never more than two parts at a time, and `syn/pnr_summary.py`
passed all five. The detailed routing of the memory side took 41 minutes and peaked at
7.6 GB, so keep `RL_PNR_JOBS` at two on a machine of 24 GB that runs other work.

### Netlist checks

Both checks run on the synthesized netlist of the layout build with the ASAP7 cell models
(`*RVT*.v` and `empty.v` from the platform).

| check | script | what it does |
| --- | --- | --- |
| reset from X | `syn/netlist_reset.sh` | Icarus, every flop unknown at time 0, both resets held for 20 cycles, then every control output must be 0 or 1 for 200 cycles |
| March C- with faults | `syn/netlist_march.sh` | Verilator (`--x-initial unique`, `+verilator+rand+reset+2`, nonblocking models of the library's sequential cells), the `march_faults` test of the testbench on `tb_top` built with `RL_NETLIST`, every record, flag and verdict compared with the reference model |

## Known issues

Known issues, with the best figure of every missed target, are listed in the Known issues page of `doc/`.
